Bracken-RSP code coverage
=========================

Line and branch coverage of the RTL is measured in Verilator, because the
simulator counts none. Every top-level case and every unit test runs its own
make recipe unchanged, with Verilator standing in for the simulator. Only the
design sources ``rtl/brk_*.v`` are counted. Testbenches, checkers and the
bound assertions are compiled but left out of the figures.

Running coverage
----------------

Run the whole flow with::

   make coverage

It builds each testbench once with ``--coverage-line --coverage-user``, runs
every test, merges the data per build and prints a table per file and the
totals, then the hits of every cover point. It fails when any of these holds:

* the small build, the large build or both builds merged are below 90% of
  their lines or of their branches,
* a cover point of the test plan or a cover property of a checker has no hit
  over all runs,
* a build or a run fails, or a data file or log holds a line it cannot parse,
* an exclusion no longer matches anything.

The report ends with one ``cov_report: FAIL`` line for each unmet part, or
with ``cov_report: PASS``. A run of a test that ``doc/known_issues.rst`` lists
as a failing test still adds its data, and its failure is printed but does not
fail the flow, as in ``make test``. You can print the figures again from the
data of the last run with ``make coverage-report`` and list the tests it runs
with ``make coverage-list``.

``make check`` gives the results of ``make test`` and ``make coverage`` in
one pass, and ``.ci/run`` uses it. Every registered test runs its recipe
once with the simulator. For a test that coverage takes, the Verilator model
runs right after the simulator on copies of the folders that the plusargs
name (``+case=DIR``, ``+vectors=DIR``), taken before the simulator starts and
kept beside the data until the run passes. The plant, the model and the
checks after the simulation therefore run once per test. The test passes or
fails on the simulator alone. The Verilator run writes its output to
``<test>-<n>.log`` beside its data file and its result to
``<test>-<n>.status``, and the report fails the flow when a test has no
passing coverage run, unless the test is listed as a failing test. A test
and its coverage run share the test runner's limit of 1800 s.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``COV_DIR``
     - ``build/coverage``
     - Models (``obj``), data (``data``), logs (``logs``), case folders
       (``work``) and the report (``report``)
   * - ``COV_JOBS``
     - ``nproc``
     - Tests run at the same time by ``make coverage``. Under ``make -jN`` the
       runs take the slots of that make instead.
   * - ``COV_TIMEOUT``
     - 1500
     - Seconds one test may take before it counts as failed

``dv/cov/cov_sim.py`` takes the simulator's arguments, builds the model for
each distinct set of sources and defines under a lock, and runs it with the
test's plusargs and seed. It leaves out the simulator's own options that
``SIM_COVERAGE_SKIP`` in ``tools/tools.mk`` names. Every model compiles the
same Verilator runtime with the same settings, so the first build compiles it
into ``obj/runtime-<key>/`` and later builds copy the objects in. The runs
start with the longest test first (``dv/run_times.tsv``). The report in
``report/small_missed.txt``, ``large_missed.txt`` and ``both_missed.txt``
lists every missed line and branch arm with its source text.

Cover points
------------

``dv/cov/cover_points.txt`` lists the cover points of the test plan. A
testbench point is a name that ``tb_rsp`` counts and prints as ``tb: cover
<name> <count>`` at the end of a run. The report sums these lines over the
logs that the Verilator runs write beside their data files, so a point that
is never printed counts as zero. A property point is the label of a cover
property in a bound checker, counted from the user points of the coverage
data. Every cover property found in the data must be hit as well, whether
it is listed or not.

Line and branch points
----------------------

A line is a source line inside a statement block. A branch is an arm of an
``if``, an arm of a ``?:`` or a ``case`` item. A point counts as covered when
any instance in any run reaches it. The build figures include the unit tests
that read that build's file list and those that read none (``mem``,
``mem_macros`` and ``fft_sdf_*``).

Note that Verilator starts every register at zero, so the random start state
of the simulator runs is not repeated. ``top-small-static-x`` is skipped for
the same reason, because without X it repeats ``top-small-static``.

Results
-------

The figures below were measured by ``make coverage`` within ``.ci/run`` on a
clone of commit ``aa09643``, whose RTL is that of this release. All 147
coverage runs passed, and the report passed: both builds and their merge meet
the goal, and every cover point of the test plan and every cover property
was hit.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Branches
   * - Small
     - 2501 of 2504 (99.9%)
     - 2148 of 2166 (99.2%)
   * - Large
     - 2891 of 2943 (98.2%)
     - 2578 of 2636 (97.8%)
   * - Both builds merged
     - 3168 of 3220 (98.4%)
     - 2861 of 2916 (98.1%)

Every file is at 100% except these:

.. list-table::
   :header-rows: 1

   * - File
     - Small lines, branches
     - Large lines, branches
     - What is missed
   * - ``brk_rom_corr.v``
     - not in the build
     - 62.9%, 61.7%
     - The TX1 correction of most of the 128 centroid values. The runs
       return only the centroids of their own scenes.
   * - ``brk_regs.v``
     - 97.8%, 92.8%
     - 97.8%, 92.8%
     - Reads of ``BUILD``, ``VERSION`` and ``HOP`` and a few byte-strobe
       arms. The register tests of ``dv/unit/regs`` do not run in Verilator,
       and the top-level testbench reads only some registers.
   * - ``brk_bf_mac.v``
     - 100%, 66.7%
     - 100%, 100%
     - The saturation arms of the rounded beamformer sum. No small-build run
       drives a sum out of range.
   * - ``brk_ingest_desc.v``
     - 100%, 97.7%
     - 100%, 100%
     - The TX1 arm of the channel-vector group select, which the small
       build's single TX never takes
   * - ``brk_ingest_timeline.v``
     - 100%, 92.2%
     - 100%, 96.9%
     - A re-anchoring run that reaches its saturated length of 15 strobes,
       both in the timeline and in the load arms formed a cycle ahead, and in
       the small build the NUM_TX arms of the load arms, which have no
       exclusion yet

The bound checkers hit their cover properties: a stalled record
(``c_evt_stall``), a stalled column (``c_spec_stall``), a rising ``irq``
(``c_irq``) and a slot that waits for room in the clutter filter
(``c_desc_room_wait``).

Coverage cases
--------------

These cases in ``dv/tests/cases/`` close the timeline and register gaps.
They run with ``make test-top-cov-small-timeline`` and the like, and take
part in ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - What it reaches
   * - ``top-cov-small-timeline``
     - 4
     - A hop's first strobe at the opening of its window with a new clutter
       shift loaded in the same cycle, a re-anchoring strobe in the cycle in
       which a window closes that moves on to the next hop, field values
       above and below their limits, ``GAP_LIMIT``, and ``ERR_STATUS`` and
       ``IRQ_STATUS`` cleared during the run
   * - ``top-cov-large-timeline``
     - 4
     - The same window-closing re-anchor with the wrong TX (REANCHOR gap and
       acceptance two slots on) and with the right TX, a re-anchor that
       matches its slot, clamped fields and manual slots, and the W1C writes
   * - ``top-cov-small-reanchor-load``
     - 4
     - A re-anchor that accepts the first slot of hop 2 while ``SLOT_CFG1``
       was rewritten in hop 1
   * - ``top-cov-large-reanchor-load``
     - 4
     - A re-anchor that accepts the first slot of hop 1 in the large build

In the last two the re-anchoring resolves the first slot of a hop before its
window opens, so the hop's set loads in the cycle of the re-anchoring strobe
(``doc/interface.rst``, Shadow and active sets).

Exclusions
----------

``dv/cov/exclusions.txt`` holds one line per exclusion with its reason. An
entry names a file, a kind (``line``, ``branch`` or ``both``, optionally an
arm and a build) and a text that picks the source lines, either a fragment
of the line or a range ``first .. last``. The rule ``@twiddle`` picks the
twiddle entries that no step reads. The excluded points fall into these
groups:

.. list-table::
   :header-rows: 1

   * - Group
     - Files
     - Reason
   * - Constant functions
     - ``brk_ram_1p.v``, ``brk_ram_1r1w.v``, ``brk_fft_sdf.v``,
       ``brk_regs.v``
     - Evaluated while parameters are elaborated, never called in simulation
   * - Unread twiddles
     - ``brk_rom_twiddle.v``
     - A radix-2^2 step of size M reads only T_M(n3 (k1 + 2 k2)) with n3
       below M/4, so 518 of the 1,039 entries and the defaults are never
       read
   * - Table defaults
     - ``brk_rom_window.v``, ``brk_rom_hann.v``, ``brk_rom_steer.v``,
       ``brk_rom_corr.v``
     - Every address is listed
   * - State defaults
     - ``brk_event_state.v``, ``brk_stft.v``, ``brk_track.v``
     - No transition produces the unused encodings
   * - Unreachable saturations
     - ``brk_feat.v``
     - The arithmetic keeps the spread and the returned centroid inside
       their ranges
   * - Arms fixed by NUM_TX
     - ``brk_bf.v``, ``brk_ingest_desc.v``, ``brk_ingest_timeline.v``
     - Excluded only in the build that cannot take them

Verilator limitations
---------------------

Verilator 5.052 keeps the first of two non-blocking assignments to one
variable in one time step when the first comes before a timing control and
the second after it in a later task call. An APB task that drops ``psel`` at
the end of one access, followed by a call that raises it again in the same
step, therefore leaves ``psel`` low. The top-level testbench leaves one idle
cycle after each untimed access for this reason, which only moves the
accesses before cycle 0. The register test (``test-regs``) times its
accesses to the cycle and keeps the pattern, so it is left out of the
coverage runs (``COV_SKIP`` in ``dv/cov/cov.mk``). The register file is
measured through the top-level cases.
