Bracken-RSP top-level verification
==================================

The top-level tests drive ``brk_rsp`` with synthetic radar data and compare
everything the block produces with the bit-exact model. Each test is a
scenario file in ``dv/tests/cases/``. Its make target runs four steps in a
case folder ``build/cases/<name>/``:

#. The plant (``dv/plant/make_case.py``) turns the scenario into the ADC
   stimulus ``adc.txt``, the register writes ``apb.txt`` and the settings
   ``case.txt``.
#. The model (``dv/model/run_model.py``) reads those files and writes the
   expected outputs ``exp_*.txt``.
#. The simulator runs the testbench ``tb_rsp`` on the build named by the
   scenario. The testbench compares every output with the model as it
   arrives, writes what it saw to ``act_*.txt`` and ends with PASS or FAIL.
#. The accuracy check (``dv/model/check_accuracy.py``) holds the streamed
   columns to the accuracy targets. It runs whenever the model expects
   columns.

Run one test with ``make test-top-small-walk`` and every registered test with
``make test``. ``SEED`` selects both the simulator seed and the random start
state of the DUT's registers (``make test-top-small-walk SEED=7``).


Plant
-----

The front end synthesizes real 12-bit beat signals on four RX lanes from
point scatterers. A wall-mounted sensor sits 2.0 m above the floor and looks
along +y. The ramp sweeps 4 GHz from 60 GHz at 20 Msps, so range bin k lies at
k x 3.75 cm. RX lane l is at l half wavelengths along x, and TX1 moves the
virtual array by four elements. A scatterer at range R and direction cosine u
adds a cosine of the beat frequency with carrier phase 4 pi R / lambda plus
pi u per element, and an amplitude set by its reflectivity over R squared.
TX leakage is a strong fixed return at 5 cm. Receiver noise, a DC offset per
lane and the ADC gain are applied before rounding and clipping to -2048 and
2047.

Ramp k is taken at physical time k x 100 us in the large build (TX0 then TX1)
and k x 200 us in the small build. The cycle timing of the file is separate:
strobe k is placed at ``first_strobe`` + k x ``spacing`` and its samples
follow at ``interval`` cycles. The RTL tests use one sample set per cycle and
a spacing of 2,400 cycles (small) or 3,000 cycles (large) with a tolerance of
16.

The body model places twelve points (head, chest, abdomen, pelvis, arms,
hands, knees and feet) with their own reflectivities. Activities are timed in
seconds and may start before time 0, so a run of a few hops can begin in the
middle of a motion. The activities are ``walk``, ``sit``, ``bed`` (lie on a
bed), ``stand``, ``bend``, ``fall`` (forward, back, left or right, tipping
about the feet with an angle that grows with time squared), ``slump`` and
``floor``. A fall moves the body down and away from the sensor, so its
velocity is negative. The rooms ``bathroom`` and ``bedroom`` add walls and
furniture as static scatterers.

The chest and abdomen breathe along the torso normal, which is perpendicular
to the line from the pelvis to the head and turns with every pose. A standing
or sitting body breathes forward along its heading, a body lying on a bed or
on the floor breathes upward, and a body that has fallen sideways lies on its
side and breathes along its heading. Each body draws its rate (10 to 24
breaths per minute), its peak-to-peak depth (2 to 8 mm) and its phase from a
random stream of its own, spawned from the scenario seed, so a scenario
always repeats and adding a body or a timing fault leaves the other bodies'
breathing unchanged. A body can set ``breath_rate`` (per minute),
``breathing`` (depth in metres, 0 for none) and ``breath_phase`` (degrees)
itself. With ``"breath_axis": "heading"`` the chest and abdomen move along the
heading in every pose, as in the earlier body model. Every body of the cases
and of the full-length runs written for that model sets 15 breaths per
minute, 8 mm, phase 0 and the heading axis, or keeps its breathing of 0, so
their stimulus is the same as before. A new case leaves these keys out and
takes the drawn breathing.
``make test-plant-breathing`` checks the direction in eight poses and
activities and with the heading axis, the drawn rate and depth against the
motion of the chest points, the ranges over 400 draws and the independence of
the streams.

Scenario file
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``build``, ``seed``, ``hops``
     - Build, random seed, hops of stimulus and of expected output
   * - ``spacing``, ``interval``, ``tol``, ``first_strobe``, ``jitter``
     - Cycle timing of the strobes and samples; jitter moves each strobe by up
       to that many cycles
   * - ``scene``
     - ``room``, ``bodies``, ``targets`` (fixed reflectors with an optional
       vibration), ``gain``, ``adc_gain``, ``noise``, ``leak``
   * - ``auto_slots``
     - Manual slots placed on a body's chest at time 0 (range start, span,
       angle bin)
   * - ``registers``
     - Writes by name with a value or a field dictionary, at ``pre`` (before
       the run), a cycle, ``{"hop", "ramp", "offset"}`` (from a strobe) or
       ``{"load": h}`` (the cycle that opens the window of hop h's first slot)
   * - ``faults``
     - ``missing``, ``early`` (by cycles), ``wrong_tx``, ``cut_short`` (keep
       samples), ``stop`` (the front end stops in a ramp for a number of
       ramps), ``restart`` (the ramp sequence restarts shifted by cycles),
       ``stray`` (sample sets outside any ramp), ``absent`` (no strobe and no
       sample sets for a ramp, and with ``every`` for the same ramp of each
       later period), ``strobe`` (a strobe with a TX index and no sample sets,
       in a given cycle)
   * - ``reset``
     - A position as in ``registers`` where ``rst_n`` is pulled low for eight
       cycles. With ``"restart": true`` the plant repeats the writes made
       before the run from 16 cycles after the reset and then sets
       ``CTRL.ENABLE``.
   * - ``flags``
     - Testbench options copied into ``case.txt``: ``evt_backpressure``,
       ``spec_backpressure``, ``evt_stall_until``, ``spec_stall_until``,
       ``adc_idle x``, and ``paced`` for the model's read-out timing below
       the minimum spacing (``doc/model.rst``). A value ``{"reset": n}`` stands for the cycle n after
       the reset. ``evt_stalls`` and ``spec_stalls`` list stall windows of a
       sink as pairs of positions (first cycle, cycle after the last), each
       as in ``registers``.
   * - ``extra_ramps``
     - Ramps added to (or removed from) the end of the stimulus
   * - ``spacing_changes``
     - A list of ``{"ramp", "spacing"}``: from that ramp on, strobes follow
       each other at the new spacing (the case writes ``RAMP_SPACING`` to
       match)
   * - ``reads``
     - Register reads placed from a run's start cycle (``start``), the
       access phase of its stop (``stop``) or the fall of ``BUSY`` after it
       (``fall``), each with a run index and an offset. An entry with
       ``from`` and ``to`` gives back-to-back reads every two cycles. The
       model works out the cycles and the values.

The plant always writes ``RAMP_SPACING``, ``RAMP_TOL`` and ``IRQ_ENABLE``
before the run, and clears ``CTRL.ENABLE`` half a ramp spacing after the last
ramp. The stop freezes the error counters, so the final status reads have a
defined value, and it lies clear of both the last chirp's read-out and the
closing of the next slot's window.


Testbench
---------

``dv/tb/tb_rsp.sv`` takes the build parameters from the file list, so
``-f rtl/brk_small.f`` or ``-f rtl/brk_large.f`` selects the build. It reads
the case folder given by ``+case=DIR``.

Cycle 0 is the second cycle after the access phase of the ``STATUS`` read
that first returns RUNNING. Before it, the testbench resets the block, reads
``ID``, applies the writes at cycle -1 in file order and writes
``CTRL.ENABLE``. A timed write of cycle c has its setup phase in c - 1 and its
access phase in c, and must see ``pready`` high and ``pslverr`` low. Between
sample sets ``adc_data`` carries random values, or X with ``adc_idle x``.

By default every access drives all four strobes high. With
``+read_pwdata_change=N`` every read holds ``s_apb_pstrb`` low and drives
``s_apb_pwdata`` with one value in its setup phase and a different one in its
access phase, drawn from a generator of its own seeded with N, so the other
random streams of the testbench do not move. ``make
test-top-small-enable-read-pwdata`` and ``make
test-top-large-start-read-out-read-pwdata`` run the cases ``small_enable`` and
``large_start_read_out`` this way, seeded with ``SEED``.

The sinks are always ready unless the case asks for random backpressure (50%
ready), a stall until a cycle or stall windows. Outside its stall windows a
sink is always ready, or ready at random with random backpressure.

Scoreboards
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Observed on
     - Compared with
   * - Records
     - ``m_axis_evt``, four beats
     - ``exp_records.txt``
   * - Columns
     - ``m_axis_spec``, 130 beats
     - ``exp_columns.txt``
   * - Ring samples
     - ``obs_ring_*``, grouped by slow-time sample
     - ``exp_ring.txt``
   * - Channel vectors
     - ``obs_cv_*``, closed by each complete chirp's ``chirp_done``
     - ``exp_cv.txt``
   * - Hop power
     - ``obs_hp_*``, the bank of the hop 64 cycles after its last complete
       chirp
     - ``exp_hp.txt``
   * - Chirp descriptors
     - ``chirp_done_*``
     - ``exp_chirps.txt`` (the sample-gap flag on a sample's last ramp only)
   * - Final status
     - APB reads of ``ERR_STATUS``, ``ERR_COUNT``, ``IRQ_STATUS``
     - ``exp_status.txt``, and ``irq`` against the status and enables
   * - Timed reads
     - APB reads with their setup phase in the cycles of ``exp_reads.txt``
     - ``exp_reads.txt``, with a mask on the bits the specification leaves
       open

A line that differs prints its first differing fields. The testbench also
checks that every complete chirp has written exactly its 4B channel-vector
words since the complete chirp before it and that no word follows the last
chirp, so a gap writes none, that ``chirp_done`` follows the last ``obs_cv``
write by one cycle, and that the first and last flags of each descriptor
agree with its sample and TX. A gap's ``chirp_done`` closes no channel
vectors, because its turn can fall in the first cycles of the next chirp's
writes.

In ``act_chirps.txt`` the last field is the last-sample cycle implied by the
first chirp's latency, and in ``act_timing.txt`` it is the cycle of each
hop's first record beat minus L_DEC. Both equal the model's values when the
latencies hold.

Latency monitors
~~~~~~~~~~~~~~~~

The chirp latency runs from each complete chirp's last sample set (from
``exp_chirps.txt``) to its last ``obs_cv`` write. It must equal the first
chirp's value on every chirp and lie inside 4N to 4N + 100 and under the
target (1,500 cycles small, 2,600 large). The decision latency runs from
T_end(h) (``exp_timing.txt``) to the first presented beat of hop h's first
record. When ``tvalid`` was low in the cycle before, the beat must appear at
exactly T_end(h) + L_DEC. Otherwise it must not appear earlier. For a hop
that the model expects to be released late, its line in ``exp_timing.txt``
carries the release cycle, which then takes the place of T_end(h) + L_DEC.
The records of a hop that the model keeps must then follow each other with
``tvalid`` high. A record starts a new hop when its hop number changes or its
slot does not follow the slot before, because a run started again repeats
hop numbers.

Checkers
~~~~~~~~

``dv/tb/brk_rsp_sva.sv`` is bound into ``brk_rsp``. It asserts that
``tvalid``, ``pready`` and ``irq`` are low in every cycle with ``rst_n`` low,
that control outputs are never unknown outside reset, that every APB access
phase has ``pready``, that a stalled beat holds ``tvalid``, ``tdata`` and
``tlast``, and that ``tlast`` marks beat 3 of a record and beat 129 of a
column. The ring checker requires every slot to be written once per
slow-time sample and each sample's ring index to follow the last one. A ring
index of 0 is also accepted, because a new run starts its rings again.

``rtl/brk_rsp_checker.sv`` is bound into ``brk_rsp`` with the other checkers
of ``rtl/brk_checkers.f``. It follows each channel-vector group from the
admission of a chirp through its writes to the beamformer's sample and, at a
hop end with a tracker run, to the tracker's reads. It asserts that a group
is never written before the last read of the sample it held, and that every
beamformer and tracker read finds the sample its reader works on. It also
counts the work left at a stop (resolved slots, slow-time samples and hops up
to the last record beat of their release) and the fixed tail of each unit
after its last event. It asserts that ``STATUS.BUSY`` is low once nothing is
left, that it never rises while the run is stopped and that a run starts with
nothing left, which carries the rule of Busy after a stop in
``doc/interface.rst``.

The cycle watchdog stops a test that runs past ``budget`` in ``case.txt``
(the end of the stimulus plus twice L_DEC, the stream drain and 20,000
cycles). Missing expected items at the end are errors.


Tests
-----

The small build comes first, with one manual slot at a register-set range
and angle. Falls run with short stillness timers and thresholds set for the
plant: ``CLUTTER`` 5, ``MOTION`` on 0x7000 and off 0x6E00, ``STILL`` enter
0x6C00 and exit 0x7000, ``STILL_HOPS`` 2 and ``FALL_SWING`` 15. A column is
valid once the ring holds 128 samples, from hop 7, so tests that need
features run at least 9 hops.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-static``
     - 9
     - 370,625
     - A vibrating reflector in a manual slot, every output
   * - ``top-small-walk``
     - 9
     - 370,625
     - A walking person in a manual slot, every output
   * - ``top-small-fall-forward``
     - 16
     - 639,425
     - A forward fall: candidate at hop 8, alarm at hop 14
   * - ``top-small-fall-side``
     - 18
     - 716,225
     - A sideways fall at angle bin -1: alarm at hop 16
   * - ``top-small-sit``, ``top-small-bend``
     - 12
     - 485,825
     - Motion without a candidate, so no alarm
   * - ``top-small-slump``
     - 16
     - 639,425
     - A slow slump whose swing stays below FALL_SWING
   * - ``top-small-close-fall``
     - 16
     - 639,425
     - A fall close to the sensor with clipped lanes (CLIP, clip flags)
   * - ``top-small-faults``
     - 4
     - 178,619
     - Missing, early and wrong-TX strobes, a cut-short ramp, a front end
       that stops in a ramp, stray samples, strobe jitter
   * - ``top-small-reanchor``
     - 4
     - 179,525
     - A ramp sequence restarted 900 cycles late, re-anchored after three
       strobes
   * - ``top-small-thresholds``
     - 11
     - 447,425
     - FLOOR, MOTION and CLUTTER rewritten mid-hop, FLOOR, BAND and CLUTTER
       written in load cycles
   * - ``top-small-slot-move``
     - 11
     - 447,425
     - Slot 0 moved and slot 1 made manual in the middle of the column
       window, so their rings restart with no stale samples
   * - ``top-small-backpressure``
     - 4
     - 181,745
     - Random backpressure on both sinks with two live slots, X on idle ADC
       lanes
   * - ``top-small-stall``
     - 5
     - 217,025
     - Both sinks stalled to cycle 170,000, so whole columns drop (SPEC_DROP)
   * - ``top-small-enable``
     - 4
     - 178,625
     - CTRL.ENABLE cleared during an acquisition and set again 1,000 cycles
       later
   * - ``top-small-reset``
     - 3
     - 140,225
     - Reset during an acquisition, then an ``ID`` read whose setup phase is
       the first cycle after reset
   * - ``top-small-fall-entering``
     - 12
     - 485,825
     - A fall that starts at hop 10, so the full columns of hops 10 and 11
       hold its energy in their newest 16 and 32 samples, under the taper
       of the window. Registered in ``dv/tb/accuracy.mk``.
   * - ``top-large-eight-slots``
     - 9
     - 897,477
     - Three occupants and eight manual slots, constant decision latency with
       every slot live
   * - ``top-large-pair-gap``
     - 3
     - 321,477
     - Missing TX1 and TX0 strobes (PAIR_GAP), a cut-short ramp and a wrong
       TX index in the large build

Cover points
~~~~~~~~~~~~

The testbench prints a count for each cover point at the end of a run. The
bound checker adds cover properties for a stalled record, a stalled column
and a rising ``irq``, and the ingest checker one for a slot that waits for
room in the clutter filter.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - Chirp causes 0 to 3
     - ``top-small-faults``, ``top-small-reanchor``, ``top-large-pair-gap``
   * - Chirp cause 5 (a REANCHOR gap, large build only)
     - ``top-cov-large-timeline``
   * - Sample gap
     - ``top-small-faults``, ``top-large-pair-gap``
   * - Clipped chirp and record clip flags
     - ``top-small-close-fall``
   * - Event states 0 to 4, candidate and alarm entered
     - ``top-small-fall-forward``, ``top-small-fall-side``
   * - Valid column, below floor
     - Every test of 9 hops or more, ``top-small-thresholds``
   * - Record and column stalled
     - ``top-small-backpressure``, ``top-small-stall``
   * - Rising ``irq``
     - Every top-level test that releases a hop, because the plant sets
       ``IRQ_ENABLE`` to 0xF
   * - A slot that waits for room in the clutter filter (``c_desc_room_wait``)
     - ``ingest_small``, ``ingest_large``

Chirp cause 4 (OVERRUN) and the released-late flag need a ramp spacing below
the minimum. They are reached by the paced corner cases
(``top-small-overrun``, ``top-large-overrun``, ``top-small-late``,
``top-large-late``).

Coverage build
~~~~~~~~~~~~~~

``make tb-coverage-small`` (or ``-large``) builds the testbench with Verilator
line, branch and user coverage into ``build/coverage/``. The binary takes the
same ``+case=DIR`` argument. It is not part of ``make test``.


Tracker and large-build tests
-----------------------------

These tests run the tracker on walking, falling and crossing occupants and
compare every record, column and ring sample with the model, as the other
top-level tests do. They are registered in ``dv/tb/tracker.mk``. Every
scenario but the shadowed-slot and last-gap cases sets ``TRACK_EN`` with
``MAX_DET`` 8 and its own ``BIRTH``, ``DEATH``, ``DEFAULT_SPAN`` and ``GATE``, so births and
deaths show in the records as changes of the live flag and the generation.
The shadowed-slot cases set ``TRACK_EN`` only and leave every other tracker
register at its reset value. ``DETECT`` stays at its reset value. Because the
range window is applied after the mean is removed, a strong moving occupant
leaves a small, changing residue at range bin 0, and the reset ``MIN_RANGE``
of 4 keeps CFAR off it.

The cases in the second group below also run case checks on the streamed
records (``dv/model/checks/review.py``). A crossing check places each body of
the scene at the time each hop's table is formed and needs one live tracked
slot generation on each body at every hop of its window, on two different
slots. A slot is on a body when its centre bin lies within two bins of the
body's range extent (head to feet, which spans about 15 bins for a sensor
above the occupant) and its angle within one bin of the chest's angle bin.
The check also fails unless the chests pass each other in range within the
window, by at least the closing the case asks for.

A shadowed-slot check (``retracked``) follows a weaker occupant that passes
through a stronger one's range bin at the same angle. The two have met when
their range bins come within 2 bins, and the weaker one has left when it is
13 bins away again, one more than the reset range gate, because a detection
inside a gate never claims a slot. Within 32 hops (0.1 s) of leaving, one
live tracked slot generation must reach the weaker occupant's range bins, with
its angle within one bin, and stay on it to the last hop. A body is placed by
its torso (head to pelvis) and a reflector of the scene by its one point.

A tracked check (``tracked``) needs one live tracked slot generation on a
named body from a hop no later than the given number of hops after the first
record to the last hop, with the crossing check's tolerances.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - What it checks
   * - ``top-trk-small-two``
     - 14
     - Two walkers born with BIRTH 2 at hop 2. One stops without breathing,
       fades with ``CLUTTER`` 4 and dies at hop 8. The freed slot is born
       again at hop 9 on a peak of the other walker's legs (bin 55), outside
       that walker's range gate.
   * - ``top-trk-small-rebirth``
     - 23
     - A slot with valid columns dies at hop 15 and is born again at hop 16
       in the middle of its column window. Its columns stay invalid to the
       end of the run, because the new generation never fills its ring.
   * - ``top-trk-small-reuse``
     - 23
     - As above with BIRTH 1, so the slot dies and is claimed again in one
       tracker run (hop 15). Its generation must advance, so the new
       occupant starts with an empty ring, history and event state, and its
       first valid column comes at hop 22.
   * - ``top-large-trk-occupants``
     - 11
     - Four walkers, one of which stops and dies at hop 7. Five slots are
       born at hop 2 and one at hop 3, two of them on the first walker's
       legs, and the later one dies at hop 9.
   * - ``top-large-trk-cross``
     - 12
     - Two occupants at angle bins 3 and -3 walking toward each other in
       range share range bin 84 from hop 1. The range peak gives two
       detections, so each occupant keeps its own track from hop 2.
   * - ``top-large-fall-held``
     - 20
     - A forward fall followed by four tracked slots on parts of the body
       from hop 1 and a fifth from hop 3. Three become candidates at hop 9
       and are held, and two of them reach the alarm at hops 18 and 19.
   * - ``top-large-trk-eight-live``
     - 9
     - Six vibrating reflectors and two walkers keep all eight slots live
       from hop 1. Slot 7 dies on a reflector and is claimed by the second
       walker in the same tracker run (hop 4). The decision latency is
       checked on every hop.
   * - ``top-large-trk-tx1``
     - 11
     - A reflector approaching at 1.5 m/s in a manual and a tracked slot, so
       the TX1 correction uses a centroid of about 14 bins from hop 8.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - What it checks
   * - ``top-trk-small-cross``
     - 34
     - Two walkers at 2.5 m/s on radial paths at angle bins 1 and -1, whose
       chests cross at range bin 64 at hop 17. The crossing check covers
       hops 4 to 33 (12 bins of closing). ``FALL_SWING`` is 127, so no slot
       is held.
   * - ``top-trk-small-cross-breathing``
     - 34
     - The same walkers with drawn breathing instead of the earlier fixed
       breathing. It fails its crossing check (see the known issues).
   * - ``top-large-trk-cross-long``
     - 30
     - The same at 3.0 m/s at angle bins 2 and -2, crossing at range bin 69
       at hop 16. The check covers hops 4 to 29 (12.4 bins of closing).
   * - ``top-large-trk-cross-unequal``
     - 30
     - As above with the inbound walker 20% more reflective, checked over
       hops 6 to 29 (11.4 bins).
   * - ``top-trk-small-min-range``
     - 14
     - A walker of reflectivity 2 at range bin 36. The check finds a CFAR
       peak below ``MIN_RANGE`` in every hop when ``MIN_RANGE`` is left out,
       and no tracked slot centred below it, with a tracked slot live in at
       least ten hops.
   * - ``top-trk-small-shadow``
     - 124
     - A reflector of reflectivity 3 vibrating at range bin 66.7 and a
       reflector of reflectivity 1 approaching at 4 m/s, both in angle bin 0.
       The weaker reflector is tracked from hop 3, meets the stronger one at
       hop 38 and leaves it at hop 84, so the check needs it tracked again
       by hop 116. Its slot stops at range start 67 at hop 31, is shadowed on
       every later run and is free at hop 95 after 64 shadowed runs. It is
       then born again on the weaker reflector and follows it from hop 97.
   * - ``top-large-trk-shadow``
     - 124
     - The same in the large build, with slots 2 to 7 manual, so that only
       two slots are tracked as in the small build. Slot 1 stops, is freed
       and follows the weaker reflector again at the same hops.
   * - ``top-trk-small-last-gap``
     - 14
     - One walker at range bin 44.8 with ``MAX_DET`` 2, ``BIRTH`` 2 and
       ``DEATH`` 8, ramps 1,970 cycles apart and no ramp in slot 15 of any
       hop, so every hop ends on a gap and every full column holds 8 gap
       samples, below ``GAP_LIMIT``. The tracked check needs a slot on the
       walker by hop 4. Slots 0 and 1 are live on it from hop 2 to the end.
   * - ``top-large-trk-last-gap``
     - 12
     - The same in the large build at range bin 47.3, with ramps 2,811
       cycles apart and no ramp in slot 31, so the tracker reads TX0 of
       sample 15 and TX1 of sample 14. Slots 0 and 1 are live on the walker
       from hop 2 to the end.
   * - ``top-large-trk-last-gap-hold``
     - 6
     - The same at 1,300 cycles, below the minimum spacing, so that many
       ramps are OVERRUN gaps and the first chirp of hops 1 to 5 waits 441
       cycles for the channel-vector hold of the hop before. The admissions,
       channel vectors and records are compared with the paced model.

The checked cases took 48 to 85 s (small build) and 154 to 260 s (large
build) each when run three at a time on the shared machine. The shadowed-slot
cases took 125 s (small build) and 406 s (large build), run beside one other
job. ``top-large-trk-cross-unequal`` passes its crossing check, with slot 1 on
the outbound walker and slots 0 and 2 on the inbound walker at every hop of
its window. No slot of it is shadowed for more than 3 runs, so the bound on
shadowed runs does not act there.

Corner cases
~~~~~~~~~~~~

These tests take the corner cases of the requirements to the top level in
the build that lacked them, and compare every output with the model. They are
registered in ``dv/tb/top_corners.mk``. Every case writes the registers its
outcome depends on, so it does not rest on reset values. The large-build
cases run at a ramp spacing of 2,800 cycles where the table gives no other
figure (see the minimum spacing below).
Cases with a check column also run ``dv/model/checks/review.py`` on what the
DUT streamed, except ``top-large-cv-overrun-cut``, whose check
(``dv/model/checks/overrun_cut.py``) runs on the model's chirps before the
simulation.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
     - Case checks
   * - ``top-large-strobe-faults``
     - 4
     - 391,983
     - Early strobes on TX1 and TX0 (300 and 900 cycles), one early by 12
       cycles that is accepted, missing TX1 and TX0 strobes, strobe jitter.
       Each dropped chirp is a gap in its own slow-time sample and the later
       chirps keep their positions.
     - Zero gap samples at the five positions, gap counts 3 and 5
   * - ``top-large-slot-move``
     - 12
     - 1,108,777
     - Slot 0 moved, slot 5 made manual and moved, and slot 1 moved, each in
       the middle of the column window, so their rings restart with no stale
       samples
     -
   * - ``top-large-close-fall``
     - 18
     - 1,646,377
     - A forward fall close to the sensor with clipped lanes (CLIP, clip
       flags): candidate at hop 8, alarm at hop 17
     -
   * - ``top-large-thresholds``
     - 12
     - 1,108,777
     - Writes in the middle of hops and in load cycles to every unit:
       ``CFAR`` and ``TRACK`` (tracker), ``CLUTTER`` (clutter filter),
       ``FLOOR`` and ``BAND`` (features), ``MOTION`` (events), ``GAP_LIMIT``
       with two gap samples in the window, and ``SLOT_CFG0`` (manual slot).
       Each applies from the next hop, or from the hop after for a write in
       a load cycle.
     -
   * - ``top-small-thresholds-units``
     - 12
     - 393,905
     - The same writes in the small build at its minimum spacing of 1,920
     -
   * - ``top-large-held-fade``
     - 24
     - 2,183,977
     - A forward fall with ``CLUTTER`` 4, tracked slot 1 a candidate at hop
       9. The body lies still and the clutter filter absorbs it, so CFAR no
       longer finds it from hop 16. The held slot survives ``DEATH`` 2
       through a stillness check of ``STILL_HOPS`` 7 and reaches the alarm
       at hop 23.
     - Candidate at hop 9, one generation over hops 9 to 23, no CFAR peak
       of any rank in the range gate of slot 1 over hops 16 to 22 (from
       ``act_hp.txt``), alarm at hop 23
   * - ``top-r2-large-angle-change``
     - 12
     - 1,108,777
     - ``top-r2-angle-change`` in the large build: a still target between
       angle bins 0 and 1 and a slot whose angle alternates every hop, so
       the steering phase must not step
     - The ring phase step at each change within 20 degrees of the float64
       value
   * - ``top-large-reset``
     - 7
     - 869,327
     - At a spacing of 3,700 cycles, so that the chirp path is idle between
       a chirp's beamforming and the next chirp's last sample: both sinks
       stalled from the start, a reset in the decision of hop 2 with records
       and columns in the FIFOs and hop 3's first chirp in acquisition, an ``ID`` read whose setup phase is the first cycle after
       reset, the settings written again and a new run of four hops. Nothing
       of the first run may leave the sinks after the reset.
     -
   * - ``top-large-min-spacing``
     - 3
     - 206,113
     - The large build at 1,792 cycles with ``TRACK_EN`` clear, below its
       minimum spacing. Each TX0 chirp waits for the channel-vector release
       of the sample before it, the backlog grows and four TX0 strobes find
       both banks busy (hop 0 sample 11, hop 1 sample 7, hop 2 samples 3
       and 15).
     -
   * - ``top-large-at-min-spacing``
     - 6
     - 563,708
     - The large build at its minimum spacing of 2,761 cycles with
       ``TRACK_EN`` set, ``MAX_DET`` 8, eight peaks kept in every hop and
       all eight slots live from hop 1: constant chirp latency and no
       OVERRUN. The model runs unpaced here, so every chirp is held to the
       first chirp's latency.
     -
   * - ``top-large-below-min-spacing``
     - 6
     - 563,517
     - The same case at 2,760 cycles. The TX0 chirp of sample 0 of hops 1
       to 5 waits one cycle for the release that follows the tracker's angle
       reads of the hop before.
     -
   * - ``top-small-overrun``
     - 8
     - 241,925
     - A spacing of 1,000 cycles for hops 0 to 3, then 2,400. Each chirp
       waits for the release of the sample before it, until a strobe of hop
       0 (sample 10) finds both banks busy. Hops 0 to 3 end with eight
       OVERRUN gaps (sticky bit, ERROR interrupt, a gap in its own slow-time
       sample) and are released late. Every chirp and hop at 2,400 is clean.
     -
   * - ``top-large-overrun``
     - 5
     - 446,377
     - A spacing of 1,700 cycles in hop 2 and 2,800 around it, with two
       OVERRUN gaps in hop 2 (TX0 of samples 5 and 11) and clean hops 3
       and 4
     -
   * - ``top-large-cv-overrun-cut``
     - 7
     - 553,577
     - A spacing of 1,100 cycles in hop 2 and 1,150 in hop 4, 2,800
       elsewhere, ``RAMP_TOL`` 37, ``TRACK_EN`` set and all eight slots
       live from hop 1. In hop 2 samples 2, 8, 10, 13 and 15 and hop 4
       samples 2 and 11, the TX0 strobe finds both banks busy and the TX1
       ramp sends 300 sample sets and is cut short by the next strobe, which
       comes 37 cycles early. Each such sample lies between live samples,
       so the TX0 chirp of the sample after it must wait for the release of
       the live sample before it.
     - On the model's chirps: the OVERRUN and CUT_SHORT gaps of each
       sample, two complete chirps on either side, and the next TX0 chirp
       admitted no earlier than the earliest release of the sample before
       the gap
   * - ``top-small-late``
     - 6
     - 234,625
     - A spacing of 1,100 cycles in hop 2, so the chirps of the hop fall
       behind, its records are released 324 cycles late with the late flag
       and LATE is set, but no bank overruns
     -
   * - ``top-large-late``
     - 6
     - 482,066
     - ``RAMP_SPACING`` 2,400 with ``RAMP_TOL`` 600, and the front end
       sending ramps 12 of hop 2 to 0 of hop 3 at 1,800 cycles, each strobe
       accepted early. Hop 2 is released 118 cycles late.
     -

The overrun, late and below-minimum cases run the model paced
(``doc/model.rst``), so it predicts the admission of every chirp to read-out,
each OVERRUN and each release from the specification's timing rules below the
minimum spacing, and the testbench checks each of them to the cycle. Every
ring sample is expected from its own chirp's channel vectors.

The channel-vector term T_CV sets the large build's minimum spacing (Timing
in ``doc/interface.rst``). The two cases around 2,761 cycles bracket it: at
the minimum no chirp waits, and one cycle below it the first chirp of every
hop does.

Timeline cases
~~~~~~~~~~~~~~

These tests take five timeline rules to the top level: a TX sequence that
restarts on the ramp grid, the widest ramp spacing, windows held back so that
the beamformer's queue never overflows, a strobe in the only cycle of a held
window that opens late, and slots held until the clutter filter has room for
their descriptors. ``dv/tests/make_timeline_cases.py``
writes their case files, and ``dv/tb/timeline.mk`` registers them. Every
output is compared with the model, and the cases below the minimum spacing
run it paced.

The three stop cases set ``busy_bound`` in ``case.txt``. After the closing
stop, the testbench reads ``STATUS`` every three cycles until BUSY reads low,
which must happen within the bound, and then writes ``CTRL.ENABLE``. RUNNING
must read high within 64 cycles of that write, and a second write stops the
new run. The specification gives no BUSY figure below the minimum spacing,
so the bound is twice the worst case at the minimum spacing (L_DEC + 4S - 1)
plus nine beamformer passes: 6,732 cycles in the small build and 21,084 in
the large build. In ``top-large-desc-queue-stop`` each of the nine slow-time
samples that can wait at the stop (eight slots holding a descriptor, eight
waiting for issue, the acquiring slot and an open window) can take the
read-out of both chirps, the chirp path and a beamformer pass before it frees
the next sample's group, 3,718 cycles, so the bound is twice the worst case
at the minimum spacing plus nine of these: 77,226 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-large-tx-restart``
     - 10
     - 978,055
     - Reset values but one manual slot, ``RAMP_SPACING`` 2,961 (the
       minimum plus 200) and ``RAMP_TOL`` 64. After two hops of ramps, slot
       64 gets no ramp and the front end restarts at TX0 on the same grid,
       so every later strobe has the other TX index. Slots 65 to 67 are
       WRONG_TX gaps whose strobes form a run of three, slot 68 accepts the
       third, and every later ramp is accepted one slot after its grid
       position. The columns of hops 7 to 9 are full and valid with the
       two gap samples in their window.
   * - ``top-small-long-spacing``
     - 1
     - 1,076,805
     - ``RAMP_SPACING`` 0xFFFFF and ``RAMP_TOL`` 2. One anchoring ramp in
       cycle a, then a strobe in cycle a + 0x100005, three cycles after slot
       1's window closes. Slot 1 is MISSING with its bit set in a + 0x100003,
       the late strobe is EARLY and its sample sets are STRAY.
   * - ``top-small-bf-overflow``, ``top-large-bf-overflow``
     - 9
     - 222,995 and 590,019
     - Every slot manual, ``RAMP_SPACING`` 60 and ``RAMP_TOL`` 2. One
       anchoring ramp, cut short by slot 1's window, then three hops of ramp
       slots without a strobe, so the windows wait for the beamformer and
       close as MISSING gaps. ``RAMP_SPACING`` is then written to the minimum
       plus 100 with ``RAMP_TOL`` 64 and ``REANCHOR`` 2, and six hops of
       ramps follow. The timeline re-anchors, every later hop is released,
       and ``LAST_HOP`` and ``SLOT_STATE`` are read at the end.
   * - ``top-small-bf-overflow-stop``, ``top-large-bf-overflow-stop``
     - 9 and 6
     - 31,968 and 40,464
     - The same gaps, with the run stopped 6,000 cycles after the anchor.
       BUSY falls within the bound and a new start raises RUNNING.
   * - ``top-small-late-window``, ``top-large-late-window``
     - 2 and 1
     - 29,504 and 40,700
     - The same gaps, with single ramps moved onto the opening cycles of held
       windows that open after E(k) + TOL, taken from the paced model.
       Strobes with the slot's TX index (six small, five large) are accepted
       and cut short by the next window. Strobes with the other TX index (one
       small, three large) make WRONG_TX gaps. In the large build three of
       these strobes fall in TX1 windows that open two cycles after a gap. A
       strobe in the cycle before an opening and one in the cycle after it
       are EARLY.
   * - ``top-large-desc-queue``
     - 3
     - 87,804
     - Reset values but every slot manual (range start 10 s, span 8, angle
       0), ``RAMP_SPACING`` 556 and ``RAMP_TOL`` 4, every ramp on the grid.
       Chirps wait for their read-out and the OVERRUN gaps queue behind
       them, so the clutter filter's eight descriptors fill and slots 13, 43
       and 73 wait for room, which holds the windows. The run stops after
       the last sample set of hop 2.
   * - ``top-large-desc-queue-chirp``
     - 3
     - 86,284
     - The same at ``RAMP_SPACING`` 540, where the chirps of slots 30 and 68
       also wait 43 cycles for room and their admissions are checked to the
       cycle.
   * - ``top-large-desc-queue-stop``
     - 4
     - 120,978
     - Every slot manual, gaps every 60 cycles for one hop, then
       ``RAMP_SPACING`` 556, ``RAMP_TOL`` 4 and ``REANCHOR`` 2 with ramps at
       556. The timeline re-anchors on them, and the run stops while slot
       71 waits for room. BUSY falls within the bound and a new start raises
       RUNNING.

Stress cases
~~~~~~~~~~~~

These tests meet several specified mechanisms at once, on draws from fixed
seeds. ``dv/tests/make_stress_cases.py`` writes their case files, and
running it again writes the same files. ``dv/tb/stress.mk`` registers them.
Every output is compared with the model, as in the other top-level tests.
Some seeds were taken after others had been tried: for the stall and run
cases one where the model could decide every item, for the large write case
one where both changed copies of the model below differ, and for the small
mixed case one with more drops. Run one at a time on the shared machine,
each took 13 to 48 s.

The stall cases draw up to eight stall windows for each sink, of random
length at random positions, with one of them long enough to overflow its
FIFO. Between the windows the sinks are ready at random. The model decides
every drop as ``doc/model.rst`` describes. Every delivered record and column
must match, and ``ERR_STATUS`` and ``ERR_COUNT`` must show exactly the
modelled drops. A partial item would shift every later column and record.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stress-stall``
     - 24
     - 949,745
     - Two walkers in manual slots, six record and eight column stalls. Both
       records of hop 8 are dropped (EVT_DROP count 2), and the columns of
       slot 1 of hop 2, both of hop 3 and slot 1 of hop 9 (SPEC_DROP count
       4).
   * - ``top-large-stress-stall``
     - 12
     - 1,121,257
     - Three occupants and eight manual slots, four record and six column
       stalls. The eight records of hop 4 are dropped (EVT_DROP count 8),
       and the columns of slot 7 of hop 1, all of hop 2 and slot 7 of hop 7
       (SPEC_DROP count 10).

The stall-edge cases place the stall windows beat by beat against the entry
cycles that ``doc/interface.rst`` gives (FIFOs and drops), with the sinks
ready in every cycle outside the windows. ``dv/tests/make_stress_cases.py``
works out each entry cycle from T_end(h) at the minimum-spacing formulas and
places every ready burst with the same FIFO rule as the model
(``dv/model/fifo.py``), and it stops if an edge misses its aim. Both sinks are
stalled until each FIFO holds no room for another item. Then seven hops each
test one edge on the first record and the first column of the hop:

#. a window that ends with the FIFO one item from full, so the item fills it
   exactly,
#. the same window ending one cycle later, so one beat too many is held and
   the item drops,
#. a window that starts with the FIFO one item from full, so the item fills it
   exactly,
#. the same window starting one cycle earlier, so the item drops,
#. with one beat more than an item's room held, a window that ends one cycle
   before the entry cycle (kept), in the entry cycle (dropped, because the
   beat taken in the entry cycle makes no room) and one cycle after it
   (dropped).

The reset cases take one beat of the first record and ten of the first
column and then stall both sinks through a reset in hop 4 (small build) or
hop 3 (large build). The column FIFO of both builds and the record FIFO of
the large build are full before the reset and drop their later items. The
``ID`` read in the first cycle after the reset and the new run follow, with
the sinks still stalled until more new items than would fit beside the old
ones. The cases are paced, and every kept and dropped item and both drop
counts are compared with the model. Run two at a time on the shared machine,
each took 36 to 77 s.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stall-edges``
     - 16
     - 639,425
     - Two walkers in manual slots, edges on hops 8 to 14. Records dropped:
       slot 1 of hop 8, slot 0 of hop 9, slot 1 of hop 10, both of hop 11,
       slot 1 of hop 12, slot 0 of hops 13 and 14 (EVT_DROP count 8).
       Columns dropped: 13 while the FIFO fills, then the same pattern on
       hops 8 to 14 (SPEC_DROP count 21)
   * - ``top-large-stall-edges``
     - 10
     - 929,577
     - Three occupants and eight manual slots, edges on hops 2 to 8. Of the
       80 records 50 are dropped, 7 or 8 a hop from hop 2 on (EVT_DROP count
       50), and of the 80 columns 51, one while the FIFO fills and then 7 or
       8 a hop (SPEC_DROP count 51)
   * - ``top-small-stall-reset``
     - 10
     - 409,025
     - Four hops before the reset, eight records held and lost, four columns
       held and lost and four dropped. After it, ten records kept and three
       of ten columns dropped (SPEC_DROP count 3)
   * - ``top-large-stall-reset``
     - 6
     - 754,395
     - Three hops before the reset, 16 records and 15 columns held and lost,
       8 records and 9 columns dropped. After it, 16 records kept (the FIFO
       held 63 old beats at the reset) and 15 columns, one dropped
       (SPEC_DROP count 1)

The write cases set ``TRACK_EN`` and rewrite the shadowed registers at
random cycles: ``CLUTTER``, ``FLOOR``, ``MOTION``, ``STILL``, ``BAND``,
``FALL``, ``STILL_HOPS``, ``GAP_LIMIT``, ``TRACK``, ``CFAR``, ``GATE``,
``DETECT`` and the ``SLOT_CFG`` of manual and tracked slots. Now and then a
value lies outside its field's range, so it is stored clamped. Around the
load cycle of most hops come one to three more writes, mostly to manual
slots, whose range start shows in the slot's record. A write one cycle
before the load cycle joins that load, and a write in it or after it joins
the next one. A copy of the model that takes a write in the load cycle into
that load, or leaves out a write one cycle before it, expects other records
and ring samples in both cases (9 and 6 records of the small case, 11 and 6
of the large case).

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stress-writes``
     - 20
     - 793,025
     - A walker in manual slot 1 and a fall with tracked slot 0, three
       writes in every hop from 1 to 18 and 20 around load cycles. Slot 1 is
       moved eight times, left free twice and made manual again, and slot 0
       turns manual at hop 11, so the generations advance and the rings
       start again.
   * - ``top-large-stress-writes``
     - 12
     - 1,108,777
     - Three occupants and a fall, manual slots 4 to 7 and tracked slots 0
       to 3, four writes in every hop from 1 to 10 and 7 around load cycles

The strobe cases run the tracker (``TRACK_EN``, ``BIRTH`` 2, ``DEATH`` 3) on
walkers and a fall while strobe faults are drawn on random ramps of every
hop but the first, the last and the hop of the restart: missing, early by 1
to 15 cycles (accepted), early by 40 to 1,200 cycles, wrong TX, cut short, a
front end that stops for one to three ramps, and stray sample sets after a
ramp. Strobe jitter is up to 6 cycles. One hop ends with a missing ramp, so
the tracker skips it, and in a later hop the ramp sequence restarts 300 to
1,400 cycles late and re-anchors after ``REANCHOR`` (2 to 4) stray strobes.
``GAP_LIMIT`` is 24. Every ring sample, gap flag, descriptor, record and
column is compared with the model, and so are the error counters.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stress-strobes``
     - 12
     - 484,684
     - Two walkers and a fall, three faults in every hop from 1 to 10 but
       hop 9, hop 3 ending in a gap, a restart at ramp 150 (hop 9) shifted
       by 1,261 cycles
   * - ``top-large-stress-strobes``
     - 10
     - 925,244
     - Three occupants and a fall, four faults in every hop from 1 to 7 (17
       PAIR_GAP samples), hop 2 ending in a gap, a restart at ramp 276 (hop
       8) shifted by 1,262 cycles. A TX1 ramp cut short by the next strobe
       (ramp 203) must not delay the next TX0 chirp.

The mixed cases put the three draws above into one run: register writes at
random cycles and around load cycles, strobe faults with a restart, and
stall windows on both sinks.

The run cases clear ``CTRL.ENABLE`` in a random ramp, at random half of the
time inside an acquisition, and set it again 2 to 32 ramp spacings later,
several times, with the tracker on a fall and walkers and stall windows
across the stops. Records and columns of a stopped run stay in their FIFOs
and must leave before those of the next run, and each new run must start
with every generation advanced and its rings empty.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stress-mixed``
     - 24
     - 948,344
     - 68 timed writes (24 around load cycles), 44 faults, six stall windows
       on each sink: records of hop 18 and four columns dropped
   * - ``top-large-stress-mixed``
     - 12
     - 1,116,784
     - 49 timed writes (19 around load cycles), 20 faults (17 PAIR_GAP
       samples), four stall windows on each sink: the records of hop 2 and
       the columns of hop 4 dropped
   * - ``top-small-stress-runs``
     - 24
     - 949,745
     - Four stops and starts (three in an acquisition), five runs of 1 to 8
       hops, two columns dropped. The fourth run ends after hop 0, so the
       fifth repeats its hop number.
   * - ``top-large-stress-runs``
     - 14
     - 1,300,457
     - Three stops and starts, each in an acquisition, four runs of 1 to 3
       hops, one column dropped

The timeline cases draw strobe faults as the strobe cases do and rewrite
``RAMP_TOL`` (7 to the largest legal value) and ``REANCHOR`` (1 to 5, where
1 is stored as 2) twice in every hop at random cycles. Whether an early
strobe is accepted or stray, when a window closes on a missing strobe and
when the restarted sequence re-anchors then depend on the value in force.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stress-timeline``
     - 12
     - 484,021
     - 29 faults and 20 writes, ``RAMP_TOL`` from 16 to 921
   * - ``top-large-stress-timeline``
     - 10
     - 924,851
     - 23 faults and 16 writes, ``RAMP_TOL`` from 14 to 152

The coincidence cases run without strobe jitter and put a strobe and a
sample set into one cycle on random ramps: a stray strobe on the last sample
set of the ramp before (which that sample set completes first), a stray
strobe one to four sample sets earlier (which cuts that ramp short), stray
sample sets up to the cycle of an accepted strobe (counted as STRAY, never
part of the new ramp) and a sample set with the strobe that follows a
missing one. A copy of the model that takes the strobe before the sample set
expects other descriptors, channel vectors, ring samples and error counts in
both cases (14 and 11 descriptors).

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stress-coincide``
     - 10
     - 409,025
     - Two walkers in manual slots over hops 1 to 8: four strobes on a last
       sample set, seven a few sets earlier, six stray groups (three of them
       on a strobe) and seven missing strobes with a sample set on the next
       one
   * - ``top-large-stress-coincide``
     - 6
     - 571,177
     - Three occupants and eight manual slots over hops 1 to 4: six strobes
       on a last sample set, two a few sets earlier, four stray groups on a
       strobe and four missing strobes with a sample set on the next one

The status cases draw strobe faults as the timeline cases do, without the
restart, and add two bursts of 80,000 stray sample sets, each enough to
saturate the STRAY counter at 65,535. Between the bursts every
``ERR_STATUS`` bit is cleared. In ramps with no fault next to them, and
never in the first three ramps of a hop where the records are released,
``ERR_STATUS`` and ``IRQ_STATUS`` are cleared with random bit masks and
``IRQ_ENABLE`` is rewritten. Each such write lies at least 2,300 cycles from
every error and interrupt event of the model, so it does not rest on the
cycle in which a bit is set. The final status must show the counts since
each counter's last clear, STRAY held at 65,535 (a counter that wraps reads
another value), and ``irq`` must follow the final status and enables.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stress-status``
     - 14
     - 562,626
     - 23 faults and 36 status writes (16 ``ERR_STATUS``, 12 ``IRQ_STATUS``,
       8 ``IRQ_ENABLE``)
   * - ``top-large-stress-status``
     - 10
     - 929,572
     - 22 faults and 25 status writes (10 ``ERR_STATUS``, 7 ``IRQ_STATUS``,
       8 ``IRQ_ENABLE``)

The alarm cases follow a forward fall in manual slot 0 with the fall
thresholds of the tests above, while ``TRACK_EN`` stays set and every other
slot, ``TRACK``, ``CFAR``, ``GATE``, ``DETECT``, ``BAND`` and ``GAP_LIMIT``
are rewritten at random cycles and around load cycles. None of these changes
slot 0's column or events, so its candidate and alarm must come at the same
hops as without the writes (a model run without them gives the same event
states), with the CANDIDATE and ALARM interrupts, while the other slots
move, die and are born with new generations.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-stress-alarm``
     - 16
     - 639,425
     - A walker beside the fall, 47 timed writes (19 around load cycles).
       Candidate at hop 8, alarm at hop 12, and eight generations of slot 1.
   * - ``top-large-stress-alarm``
     - 18
     - 1,646,377
     - Two other occupants, 72 timed writes (24 around load cycles).
       Candidate at hop 8, alarm at hop 15, and 5 to 10 generations of each
       of slots 1 to 7.

Deliberate test bug
~~~~~~~~~~~~~~~~~~~

The table lists a deliberate test bug. It is applied to a copy of the RTL in
the build folder and never to ``rtl/``.

.. list-table::
   :header-rows: 1

   * - Bug
     - Applied as
     - Caught by
   * - The TX1 correction always uses velocity bin 0
     - ``brk_rom_corr`` renamed in the copy and wrapped by a module that
       ties its ``velocity`` input to 0
     - ``top-large-trk-tx1``: ring samples differ from hop 8, when the first
       centroid is returned

Full-length runs
~~~~~~~~~~~~~~~~

The RTL tests squeeze a fall into a few hops and use a stillness timer of two
hops. ``dv/model/full_length.py`` runs forward and sideways falls and a
crossing of two walkers at their real length through the model only, with the
real ``STILL_HOPS`` of 3,125, its own ``CAND_TIMEOUT`` of 625 and ``FLOOR`` of
0x6000 and the thresholds set for the plant, ``MAX_DET`` at 8 and ``DETECT``
at its reset value. A fall is a second of walking, a one-second fall and ten
seconds lying still (about 3,900 hops), and the crossing lasts 3 s. The script
follows the model's hop loop with its own units, with ideal timing and no
gaps, and synthesizes each hop's ramps in one array step. It prints, for each
build and scenario, whether an alarm was raised and when.

The crossing is a pass or fail check, on the same placement of the bodies as
the crossing check of the RTL cases. Each walker's first slot generations
are those on its body at the first hop on which it is followed. At least one
of them must stay live to the end, the two walkers must start on different
slots, and at the end that generation must lie on its own walker unless its
slot is held. The script also lists the hops at which that track is off its
walker and not held. It ends with ``full-length: PASS`` or
``full-length: FAIL`` and a matching exit status.

Run it with ``make model-full-length`` or, for one case,
``python3 dv/model/full_length.py --build small --scenario crossing``. It is
not part of ``make test`` because it takes far longer than two minutes.

With the bound on shadowed runs the crossing passes in both builds. In the
small build both walkers keep their first tracks (2 births, no deaths), and
the outbound walker's slot is off it and not held at 43 hops, between hops
443 and 480 and from 640 to 655, the inbound walker's at 24 hops between
hops 457 and 488. In the large build there were 11 births and 4 deaths, none
of them of a walker's first track, and neither first track left its walker.
The model before the bound gave the same births, deaths and hops in both
crossings, so no slot reached the bound there. The forward fall alarmed at
hop 3,577 in the small build (first candidate at hop 407) and at hop 3,573 in
the large build (first candidate at hop 406). The sideways fall alarmed at
hop 3,699 in the small build (first candidate at hop 525) and at hop 3,696 in
the large build (first candidate at hop 512). The runs took 105 and 456 s for
the crossings, 328 and 377 s for the small-build falls and 729 and 440 s for
the large-build falls, one build and scenario at a time beside one other job
on the shared machine, 2,436 s in all.

Detection figures
~~~~~~~~~~~~~~~~~

The detection target is measured on two scenario sets that
``dv/detect/make_sets.py`` draws from fixed seeds: a tuning set, on which the
reset values of the thresholds and timers were chosen, and an evaluation set,
which was run once after those values were frozen and was not used for any
choice. Each set covers both builds, with at least a third of its scenarios
in each, and every class below.

.. list-table::
   :header-rows: 1

   * - Class
     - Scenario
     - Counts as
   * - Fall forward
     - A short walk, then a fall along the heading
     - Fall
   * - Fall sideways
     - A short walk, then a fall to the left or right
     - Fall
   * - Fall beside walker
     - A fall forward or sideways while a second occupant walks
     - Fall
   * - Walk
     - A walk with one turn, then standing
     - Non-fall
   * - Sit down
     - A short walk, then sitting down
     - Non-fall
   * - Lie on bed
     - A short walk, sitting down, then lying down at bed height
     - Non-fall
   * - Bend to floor
     - A short walk, a crouch with the hands at the floor and standing up
     - Non-fall
   * - Slow slump
     - A short walk, then a slump to the floor over 4 to 8 s
     - Non-fall
   * - Crossing
     - Two occupants on opposite headings whose paths meet, then standing
     - Non-fall

Each scenario draws its room size, furniture, positions, heading, walking
speed, fall duration and body size (0.85 to 1.12 times the standard body).
Rooms of the small build are 2.2 to 4.3 m deep and those of the large build
4.0 to 9.1 m deep, within the 4.8 m and 9.6 m ranges. A placement is kept only
if every body point stays inside the room, inside the range and within about
37 degrees of boresight for the whole scenario. Every scenario lasts until
1 s after the full stillness time of 3,125 hops that follows its last
activity. The body model adds a ``crouch`` target for ``bend``, a ``size``
factor per body and rooms given by width, depth and furniture.

``make detect`` runs the evaluation set and ``make detect-tune`` the tuning
set, each scenario in its own process (``DETECT_JOBS``, all cores by
default). ``dv/detect/scenario.py`` runs the model's units hop by hop as
``dv/model/full_length.py`` does, at the real hop timing and with ideal
ramps, and writes only the enables (``TRACK_EN``) over the reset values. It
saves time in three ways that leave the model's results unchanged:

* Slots that are not live skip beamforming and columns. Their results are
  never read, because a slot that turns live starts a new generation.
* The CFAR runs on arrays. Before each run it is compared with the model's
  CFAR on random profiles.
* A run stops once its outcome is fixed, at the faller's alarm or when no
  slot is in CANDIDATE or STILL_CHECK and fewer hops remain than an alarm
  needs.

The candidates and alarms of the runner matched those of
``dv/model/full_length.py`` on the same ADC codes over 700 hops of a small
fall and 500 hops of a large one. The plant of the runner synthesizes a chunk
of hops in one array step, in single precision, with each range rate taken
from consecutive ramps. It draws the same noise as ``dv/plant/make_case.py``
and its ADC codes differ from it by at most one code, which
``make test-plant-breathing`` checks over 48 small and 64 large ramps of a
bedroom with a standing body and a body breathing on the floor.

A fall counts as alarmed when an alarm is raised in a slot that lies on the
faller (within 12 bins of the faller's points in range, weighing one angle bin
as two range bins, and nearer the faller than any other occupant). Every other
alarm is a false alarm, also in a fall scenario, and the false alarms are
counted per 50 non-fall scenarios. A scenario that crashes fails the run.
The report prints each miss and false alarm with its scenario, seed and the
state trace of every slot that was live, and the figures per build and class.

The reset values have been chosen twice, each time on the tuning set only, and
the evaluation set was run once after each choice. The first attempt took its
values from a tuning run on the tracker before its smallest-of CFAR, peak
width, second angle and gated births, which gave the energy levels of noise,
breathing, walking and falls and the swing of each class.

The second attempt started from a full tuning run (``make detect-tune``) on
the present tracker at the first attempt's values. It alarmed 11 of 11 falls
with no false alarm in the small build, and 8 of 9 falls with 9 false alarms
in 18 non-fall activities in the large build. ``dv/detect/sweep.py`` replays
the event rules on the features that a tuning run records, and takes a slot
still in STILL_CHECK where a run stopped early to alarm if its stillness can
still complete. It does not replay the tracker, so its figures only guide a
full run. From the traces and the replay, ``FLOOR`` was raised to
``MOTION_ON`` and ``CAND_TIMEOUT`` cut from 625 to 150 hops (the reasons are
under Registers in ``doc/interface.rst``). A run of the whole tuning set at
these values gave 11 of 11 falls and no false alarm in the small build, and 8
of 9 falls and 4 false alarms in the large build, all four in one fast walk.
That run ended each scenario 2.5 s after its last activity and counted a slot
still in STILL_CHECK as alarmed if its stillness could still complete
(``dv/detect/run_detect.py tune --cut 2.5`` now does the same), and it ran on
the model before its present envelope rule. A ``CAND_TIMEOUT`` of 100 hops
removed two more false alarms in the replay, but the slots that alarmed on
falls took up to 107 hops from CANDIDATE to STILL_CHECK, so 150 was kept.

Five top-level tests run scenarios of the evaluation set on the RTL,
bit-exact against the model (``dv/detect/make_top_cases.py`` writes their
case files). Each starts 45 ms before the end of the scenario's main
activity, with ``TRACK_EN`` set, ``STILL_HOPS`` at 2 and every other register
at reset.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Scenario
   * - ``top-detect-small-fall``
     - 24
     - ``eval-small-fall-forward-00``
   * - ``top-detect-small-sit``
     - 24
     - ``eval-small-sit-down-00``
   * - ``top-detect-large-fall``
     - 24
     - ``eval-large-fall-sideways-00``
   * - ``top-detect-large-bend``
     - 24
     - ``eval-large-bend-to-floor-00``
   * - ``top-detect-small-enables``
     - 16
     - ``eval-small-fall-beside-walker-00`` (a fall and a walker) with only
       ``TRACK_EN`` written, at the reset ramp spacing of 120,000 cycles and
       one sample set every 30 cycles

``top-detect-small-enables`` simulates about 31 million cycles and took 7
minutes 50 seconds on the shared machine.

Figures
^^^^^^^

``make detect`` with three processes (31 minutes on the shared machine,
beside the layouts) gave the figures below over all 146 scenarios, on the
present plant, whose bodies breathe along the torso normal with a rate and
depth drawn per body, and with the reset values of the second attempt. Every
register but ``TRACK_EN`` was at reset. This was the first run of the
evaluation set since the plant's breathing changed, and no choice was made
from it. False alarms are counted as alarms, so one scenario can add several,
and an alarm in a fall scenario on a slot that does not lie on the faller is
a false alarm.

.. list-table::
   :header-rows: 1

   * - Class
     - Small build
     - Large build
   * - Fall forward
     - 9 of 9 alarmed, 0 false alarms
     - 6 of 6 alarmed, 0 false alarms
   * - Fall sideways
     - 9 of 9 alarmed, 0 false alarms
     - 5 of 6 alarmed, 0 false alarms
   * - Fall beside walker
     - 6 of 8 alarmed, 1 false alarm
     - 6 of 6 alarmed, 0 false alarms
   * - Walk
     - 10 runs, 0 false alarms
     - 7 runs, 2 false alarms
   * - Sit down
     - 10 runs, 0 false alarms
     - 7 runs, 0 false alarms
   * - Lie on bed
     - 10 runs, 3 false alarms
     - 7 runs, 4 false alarms
   * - Bend to floor
     - 10 runs, 0 false alarms
     - 7 runs, 0 false alarms
   * - Slow slump
     - 10 runs, 0 false alarms
     - 7 runs, 2 false alarms
   * - Crossing
     - 10 runs, 0 false alarms
     - 7 runs, 0 false alarms

In the small build 24 of 26 falls were alarmed (92.3%).
``eval-small-fall-beside-walker-04`` raised no alarm, and
``eval-small-fall-beside-walker-02`` alarmed on a slot that does not lie on
the faller. The 4 false alarms in 60 non-fall activities (3.3 per 50) came
from ``eval-small-lie-on-bed-02`` (1), ``eval-small-lie-on-bed-06`` (2) and
that fall scenario (1). In the large build 17 of 18 falls were alarmed
(94.4%, ``eval-large-fall-sideways-01`` was missed), with 8 false alarms in
42 non-fall activities (9.5 per 50) from ``eval-large-walk-03`` (2),
``eval-large-lie-on-bed-02`` (4) and ``eval-large-slow-slump-02`` (2). On the
plant's earlier breathing along the heading, the same reset values had given
26 of 26 and 17 of 18 falls with 1.7 and 10.7 false alarms per 50. The
false-alarm target is missed in both builds (``doc/known_issues.rst``).


Registers, reset and run control
--------------------------------

These tests take what software sees at the registers from the specification
alone. ``dv/unit/regs/tb_regs_spec.sv`` drives ``brk_rsp`` through its ports
only, with the bound checkers, random ``pprot`` on every access and random
byte strobes where stated. It holds its own copy of the register table
(offsets, access types, reset values per build and every field limit), typed
from the specification and not read from the header or the model. Each part
is a make target per build (``make test-regs-spec-map-small``) and starts
with its own reset, during which the ADC lanes toggle and ``pready``, ``irq``
and both ``tvalid`` must stay low. A write of ``CLUTTER`` begun in the reset
is held in its access phase through the release, as an APB4 master keeps a
transfer it has begun, and must complete in the first cycle after the reset
with ``pslverr`` high. The next access follows it at once. The runs use a
ramp spacing of 2,000 cycles (small build) or 3,000 (large build), a
tolerance of 16 and slot 0 manual, and the watchdog stops a part at 800,000
cycles (2,000,000 for ``busy``). Each part took 1 to 15 s, run one at a time
on the shared machine, and the five parts below that end the table 9 to 25 s,
run two at a time.

The ``w1c``, ``irq``, ``anchored``, ``busy`` and ``busy-start`` parts place
each cause at the ports in a known cycle and work out the set cycle U, the
fall of ``BUSY`` and the ``irq`` cycles from the rules of ``doc/interface.rst``
(Status bits and counters, Status and errors, Busy after a stop). The
testbench takes ``K_CLUT`` (38 small, 45 large) from the specification.

.. list-table::
   :header-rows: 1

   * - Part
     - What it checks
   * - ``map``
     - A write in the first cycle after reset, every register's reset value,
       address bits 1:0 ignored, writes to read-only registers (no error, no
       change), W1C writes before any status bit is set, 20 writes with byte
       strobes to every RW register, every code of every clamped field
       (``ANGLE`` at the build's own limits), a clamped field written by
       another byte lane, and every unmapped word address (the slot registers
       of slots S to 63 included) read and written with ``pslverr`` and zero
       data and no change to any register
   * - ``status``
     - A ``CTRL`` write without byte 0 starts no run. A clipped chirp sets
       CLIP but not ``IRQ_STATUS.ERROR``, a stray sample set sets STRAY,
       ERROR and its count. W1C with no strobes, without byte 0 and with
       zeros clears nothing, a clear by byte lane clears the bits and counts
       of that byte only, and ``IRQ_STATUS.ERROR`` stays set after
       ``ERR_STATUS`` is cleared. ``irq`` changes two cycles after the access
       phase of an ``IRQ_ENABLE`` write or an ``IRQ_STATUS`` clear, stays low
       while only other bits are enabled, and is not cleared by a W1C of
       other bits or without byte 0
   * - ``slots``
     - ``SLOT_STATE`` of every slot after three run starts, with the manual
       settings changed between them and every generation advanced by one
       per start. Writing ``CTRL.ENABLE`` again while running starts nothing
       and leaves the generations
   * - ``sticky``
     - With both sinks stalled and ``REANCHOR`` 2, a clipped ramp, a
       missing ramp, a ramp with the wrong TX, a ramp cut short by an early
       strobe, a stray sample set and two stray strobes that re-anchor,
       then 10 hops (small build) or 4 hops (large build) of missing ramps
       that fill both FIFOs. Every error bit but OVERRUN and LATE is set,
       each count other than MISSING's is exact (drops from ``LAST_HOP``
       and the FIFO sizes), and a W1C of one bit clears that bit and its
       count alone, for each of the 12 error bits and 4 interrupt bits.
       HOP_DONE reaches ``irq`` through its own enable only.
   * - ``meet``
     - The N-th sample set of a ramp in the cycle of the next ramp's strobe
       completes the ramp (no CUT_SHORT), and a sample set in the cycle of a
       strobe with no acquisition in progress counts as STRAY once, while
       the strobe is accepted
   * - ``cancel``
     - Two runs find the cycle in which a waiting start takes effect
       (``STATUS`` polled at both parities). A third, identical run clears
       ``CTRL.ENABLE`` with its access phase in that cycle: no run starts
       and the slot generations do not advance
   * - ``start``
     - ``CTRL.ENABLE`` cleared and set again after a complete chirp: the
       start waits with ``START_PENDING`` while ``BUSY`` is high, never shows
       ``START_PENDING`` without ``BUSY``, and then starts unanchored at hop
       0 (``STATUS`` polled at both parities). A third round cancels the
       waiting start, and no run starts after ``BUSY`` falls
   * - ``stop-before``, ``stop-at``, ``stop-after``
     - ``CTRL.ENABLE`` cleared with the access phase one cycle before, in or
       one cycle after the cycle of the hop's last sample set (T_end). Before
       it, the last ramp is dropped and no record leaves. In and after it,
       the S records of the hop are presented from exactly T_end + L_DEC,
       ``HOP_DONE`` is set, ``LAST_HOP`` is 0 and ``BUSY`` falls
   * - ``reset``
     - A sample set in every cycle while anchored: the STRAY count saturates
       at 65535 and stays there, and a clear under traffic leaves the bit
       set and a count of 1 to 8. Then a reset while the ADC lanes run, a
       record sink has taken one beat of a record and a column sink with
       random backpressure is part way through a column. The first access
       after it reads a STRAY count of 0, no beat leaves either stream for
       3 L_DEC cycles, and every register reads its reset value, so the
       ``CLUTTER`` write held through the reset has no effect
   * - ``reset-short``
     - The same with the reset held for one cycle and no access in it, so
       the first access has its setup phase in the first cycle after the
       reset
   * - ``reset-held``
     - With the block idle, a transfer whose setup phase is in cycle c, a
       reset from c + 1 to c + 4 with the access phase held, and the release
       in c + 5: reads of ``ID``, of ``CLUTTER`` (never written) and of the
       unmapped word 0xFFC, and writes of 77,777 to ``RAMP_SPACING`` and of
       1 to ``CTRL``. Each completes in c + 5 with ``pslverr`` high and read
       data 0, and the access that follows at once returns the normal
       result. ``RAMP_SPACING`` and ``CTRL`` keep their reset values and no
       run starts. The same again with the setup phase also in reset, then
       every register against its reset value and a normal run start
   * - ``w1c``
     - For STRAY (a sample set), EARLY (a stray strobe), WRONG_TX (a strobe
       in a window with the other TX), MISSING (a slot left out, set in
       E + TOL + 2) and CLIP (a clipped ramp, set two cycles after its last
       sample set), an error of the class and then a second one whose set
       cycle U follows from the ports. A W1C of the class's bit with its
       access phase in U - 1 and in U leaves the bit set and the count at
       1, and one in U + 1 clears both. Stray sample sets and stray strobes
       in two consecutive cycles count 2 each. A read with its setup phase
       in U returns the count and the bit from before the error, and one in
       U + 1 returns them after it.
   * - ``irq``
     - With ERROR enabled, ``irq`` rises in U + 2 after a stray sample set.
       A W1C of ``IRQ_STATUS.ERROR`` in U - 1 drops ``irq`` for the one cycle
       U + 1, one in U keeps it high, and one in U + 1 drops it in U + 3 for
       good. An ``IRQ_ENABLE`` write in U - 1 or U raises ``irq`` in U + 2,
       and one in U + 1 in U + 3. Every cycle from U - 1 to U + 4 is checked.
       HOP_DONE of hop 0 meets a W1C in its set cycle T_end + L_DEC - 2 and
       stays set, and ``irq`` rises with the first record beat.
   * - ``anchored``
     - ANCHORED is low in a read whose setup phase is the cycle of the
       anchoring strobe and high from the next cycle, in the first run and
       in a run started again. ``HOP`` reads 1 in hop 1 and 2 in hop 2, and
       ``LAST_HOP`` 1 after the release of hop 1. From the first read after
       a stop, while the block is busy, with a start pending and after the
       start, ANCHORED and ``HOP`` read 0 and ``LAST_HOP`` keeps 1
   * - ``busy``
     - ``BUSY`` read with its setup phase in the cycle before its fall F, in
       F and after F, for a stop in an acquisition (F = w + 2), after the
       first complete slow-time sample (F from the chirp and beamformer
       times of Below the minimum spacing, 1,169 cycles after its last
       sample set in the small build and 2,696 in the large build) and in
       the cycle of a hop end (F = T_end + L_DEC + 4S - 1, 2,439 and 5,151
       cycles after T_end). A stop in the cycle after the hop end is read in
       F - 1 and F + 1 only. The bound checker of ``brk_rsp`` runs along.
   * - ``busy-start``
     - After a stop in the cycle of a hop end and a start written two cycles
       later, a ``STATUS`` read with its access phase in F - 1 returns
       START_PENDING and one in F returns RUNNING
   * - ``read-data``
     - Reads whose ``pwdata`` changes between the setup and access phases
       (``pstrb`` 0 in both), which APB4 allows because a read gives
       ``pwdata`` no value. Every register is read this way at reset and
       after random writes, and must return the value of the testbench's
       table with ``pslverr`` low, while ``CTRL`` reads with ``pwdata`` bit 0
       set start no run and all-ones data clears no W1C bit. The same reads
       poll ``STATUS`` through a start that waits for the fall of ``BUSY``
       and a stop, and a ``STATUS`` read held through a reset must complete
       with ``pslverr`` high and data 0, before an ``ID`` read whose setup
       phase is the first cycle after a reset

``make test-regs-header`` runs ``dv/unit/regs/check_header.py``, which reads
the tables of ``doc/interface.rst`` (builds, registers, error bits, record and
column layout) and compiles a small program against ``sw/brk_rsp_regs.h`` to
compare every offset, reset value, field shift, mask, width and clamp limit
that the header defines. A value the header lacks fails the check.

The top-level cases below compare every output with the model. The two
slot-state cases are registered in ``dv/tb/slot_state.mk`` and the others in
``dv/tb/top_regs.mk``. A case whose ``flags`` set ``final_slot_state`` also
reads ``SLOT_STATE`` of every slot, ``LAST_HOP`` and ``ALARM_SLOTS`` after the
final status.
The testbench expects each slot's live, manual and held flags, event state,
generation, range start, angle and span from the model's last record of that
slot, with held set in CANDIDATE, STILL_CHECK and ALARM, and ``LAST_HOP``
from the hop of the model's last record.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
     - Case checks
   * - ``top-small-reset-traffic``
     - 6
     - 260,945
     - Both sinks stalled from the start and then under random
       backpressure, a reset in the decision of hop 1 with the records and
       columns of hops 0 and 1 in the FIFOs and the first chirp of hop 2 in
       acquisition, an ``ID`` read whose setup phase is the first cycle after
       it, the settings written again and a new run of four hops. Nothing of
       the first run may leave the sinks after the reset.
     -
   * - ``top-large-enable``
     - 4
     - 447,477
     - ``CTRL.ENABLE`` cleared during the acquisition of hop 1 ramp 8 and
       set again 3,400 cycles later, once the block is idle, in the large
       build. The new run anchors on the next TX0 strobe and runs three
       hops.
     -
   * - ``top-small-fall-status``
     - 16
     - 639,425
     - ``top-small-fall-forward`` with slot 1 also manual, ending with slot 0
       in ALARM, read through ``SLOT_STATE`` and ``ALARM_SLOTS``
     -
   * - ``top-large-fall-status``
     - 20
     - 1,953,477
     - ``top-large-fall-held`` without its case checks, ending with tracked
       slots in CANDIDATE and ALARM and three slots free, read through
       ``SLOT_STATE`` and ``ALARM_SLOTS``
     -
   * - ``top-small-slot-state-swap``
     - 12 and 19
     - 485,825 and 754,625
     - Two cases, each with ``SLOT_STATE[0]`` and ``ALARM_SLOTS`` read every
       150 cycles against the model (see the model's Slot register reads).
       In the first, slot 0 is manual on a walker and reaches MOTION
       (``MOTION_ON`` and ``MOTION_OFF`` 0x6000), and ``SLOT_CFG0`` is written
       with MANUAL clear during hop 8, so the swap of hop 10 frees the slot
       with a new generation. In the second, slot 0 is manual on the
       faller of ``top-small-fall-status`` and in ALARM when MANUAL is
       cleared during hop 15, so the swap of hop 17 frees it. From each swap
       the slot must read MONITOR with HELD and its ``ALARM_SLOTS`` bit
       clear.
     -
   * - ``top-large-slot-state-swap``
     - 12 and 21
     - 1,185,477 and 2,049,477
     - The same in the large build. The faller reaches ALARM with
       ``STILL_HOPS`` at 1, MANUAL is cleared during hop 17 and the swap of
       hop 19 frees the slot.
     -
   * - ``top-small-load-edges``
     - 6
     - 253,925
     - A ramp sequence restarted 900 cycles late, so the third stray strobe
       re-anchors on the first slot of hop 2 before its window opens and
       loads the active set. ``SLOT_CFG1`` is written two cycles before that
       strobe (joins hop 2) and ``CLUTTER`` in its cycle (joins hop 3).
       ``SLOT_CFG1`` is written again in the cycle that opens hop 3's first
       window (joins hop 4) and ``CLUTTER`` one cycle before hop 4's (joins
       hop 4). Moving either ``CLUTTER`` write by one cycle changes the
       model's channel vectors.
     - Range start of slot 1 is 20 in hops 1 and 2, 40 in hops 3 and 4, and
       60 in hop 5
   * - ``top-large-load-edges``
     - 6
     - 604,377
     - The same writes in the large build with ``REANCHOR`` 2, where the
       re-anchoring strobe has TX 1, so the first slot of hop 2 becomes a
       REANCHOR gap and the next slot takes the strobe
     - As above

Each run of ``dv/unit/regs/tb_apb_rule.sv`` changes one thing between the
setup and access phases of a single transfer (the data or strobes of a write,
the address of a read, or the direction), and its target for each build
(``make test-regs-apb-rule-write-data-small``, with ``write-strobe``,
``read-address`` or ``direction`` in place of ``write-data``) passes only when
the simulation fails with that fault's checker message and no other failure in
the log. The control runs ``make test-regs-apb-rule-legal-small`` and
``-large`` drive legal transfers only, among them reads whose write data
changes between the phases, and pass only when no checker fails.

Start cases
~~~~~~~~~~~

These cases start runs in the cycle in which ``BUSY`` falls after a stop and
read ``STATUS`` and the slot registers at the cycles that Run control, Busy
after a stop, Access timing and Anchoring in ``doc/interface.rst`` fix.
``dv/tests/make_start_cases.py`` writes them, and ``dv/tb/start.mk``
registers them. They run the model paced, so it times the fall of ``BUSY``
and the start (``doc/model.rst``), and each case lists the start cycles that
it worked out from the specification's formulas (``starts`` in ``case.txt``).
The model fails the case when its own start cycles differ. A stop in the
cycle of a hop-end event gives a fall L_DEC + 4S - 1 cycles later. A stop 100
cycles after a chirp's last sample set t0, in its read-out, gives a fall in
t0 + 4N + K_CLUT + S (8C + 8) + 27 (1,169 cycles) in the small build, where
the chirp completes its slow-time sample, and in t0 + 4N + K_CLUT + 11
(2,104 cycles) in the large build, where it is a TX0 chirp. A start written
two cycles after the stop waits for the fall. Every read checks all four
bits of ``STATUS`` except ``BUSY`` while a run is under way, which the
specification times only within three cycles. Every other output is
compared with the model, as in the other top-level tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Hops
     - Budget (cycles)
     - What it checks
   * - ``top-small-start-track``, ``top-large-start-track``
     - 1 in each of 3 runs
     - 146,371 and 337,259
     - ``TRACK_EN`` set and one hop per run, stopped in the cycle of its
       hop-end event. After the first stop, back-to-back ``STATUS`` reads
       from the third cycle after it: ``BUSY`` high in every read set up before
       its fall and low in the read set up in the fall and after it. After
       the second and third stops, a start written while busy. Reads up to
       the one whose access phase is the fall return ``START_PENDING`` and
       ``BUSY`` high, and that read returns ``RUNNING`` (second stop). In
       the third the last read is one cycle earlier and still returns
       ``START_PENDING``. Every slot's ``SLOT_STATE`` from the cycle after
       each start, a different slot first each time.
   * - ``top-small-start-read-out``, ``top-large-start-read-out``
     - 0, 3 runs of 2 to 5 ramps
     - 42,277 and 74,711
     - Two runs stopped in the read-out of a chirp and started again while
       busy, read as above with the access phase in the fall and one cycle
       before it. A TX0 strobe in each start cycle is ignored and the ramp
       in the next cycle anchors: ``ANCHORED`` is low in the read set up in
       the cycle of that ramp's strobe and high in the reads set up one and
       two cycles later, and every chirp, channel vector and ring sample of
       the new run follows that ramp.
   * - ``top-small-start-held``, ``top-large-start-held``
     - 32 in 3 runs and 12
     - 105,633 and 167,759
     - Gap hops every 60 cycles after one anchoring ramp, with thresholds
       that drive every valid column through MOTION, CANDIDATE, STILL_CHECK
       and ALARM. Slots made manual in hop 0 or hop 1 of a run are live from
       hop 2 or hop 3 and lag the others. Each run stops in a hop end with slots in ALARM and
       CANDIDATE, STILL_CHECK and MOTION, ALARM and CANDIDATE (small) or
       ALARM, STILL_CHECK and CANDIDATE (large), and a start written while
       busy follows. ``SLOT_STATE`` and ``ALARM_SLOTS`` show the held states
       up to the start cycle, and from the cycle after it the table rebuilt
       from the manual settings with every generation advanced, MONITOR and
       ``HELD`` low. The slot read in the cycle after the start was in
       ALARM, STILL_CHECK and CANDIDATE in the three small runs and in
       ALARM in the large one.

Other tests check neighbouring rules to the cycle.
``test-regs-spec-busy-start-small`` and ``-large`` read a start written
after a stop in the hop end of a hop without a tracker run, with the access
phase in the fall and one cycle before it. ``test-regs-spec-busy-small`` and
``-large`` read ``BUSY`` set up one cycle before its fall, in it and after it
for the same stop, in a single read each. ``test-top-small-load-edges`` and
``test-top-large-load-edges`` write ``CLUTTER`` in the cycle of a
re-anchoring strobe that resolves the first slot of a hop, and the write
joins the next load.


Continuous integration
----------------------

``.ci/run`` is the check that CI runs in a fresh clone. It installs SciPy,
checks that every tool is present and then runs every phase in one make call
with one job slot per core that ``nproc`` reports::

   make -k -j$(nproc) mutants formal check lint elab

.. list-table::
   :header-rows: 1

   * - Target
     - What runs
   * - ``mutants``
     - The drawn mutants, each in its own copy of the tree, and the TX1
       correction test bug (``dv/mutants/README.rst``)
   * - ``formal``
     - Every proof task as its own make target (``doc/formal.rst``)
   * - ``check``
     - Every registered test, and the Verilator coverage run of each test
       that coverage takes, then the coverage report (``doc/coverage.rst``)
   * - ``lint``, ``elab``
     - Lint of both builds and the design-rule read of the whole design

The phases share the slots of that make. ``dv/run_tests.py`` and
``dv/mutants/mutants.py`` take a token from the job server of make for every
job they start beyond their own slot, and the proof tasks and the runs of
``make coverage`` are targets of sub-makes that use the same server. No phase
waits for another, and no more jobs run at once than make has slots. With
``-k`` every phase runs to its end when another fails, and ``.ci/run`` then
fails. The same targets run alone with ``make -jN``, or without ``-j`` with
one job per core for the tests and mutants and one at a time for the proofs.

Within a phase the longest jobs start first, so that no long job is left for
the end. ``dv/run_times.tsv`` holds the CPU seconds of each test and mutant
from an earlier run, and ``make run-times`` writes those of the last run into
it (``build/logs/times.tsv`` and ``build/mutants/*/cpu.txt``). A top-level
test without an entry is estimated from the length of its case, and any other
job without one starts after the measured jobs. The order changes no result.

Time
~~~~

Reading and checking ``tb_rsp`` without running it takes the simulator 0.2 s,
and ``top-small-static`` took as long with the simulator's cache folder as
without it. A test's time is its simulation, so a shared compile would save
nothing. The work that CI repeated lay elsewhere:

* Each coverage run repeated its test's plant, model and checks. ``make
  check`` runs them once and gives the coverage model copies of the same case
  folders.
* Each of the 25 coverage models compiled the same Verilator runtime, which
  took 26.5 of the 45 CPU seconds that the build of ``tb_stft`` needed. It is
  now compiled once.
* The mutants and the proof tasks ran one after another, and the coverage
  runs waited for the end of the tests. They now run side by side.

The items below were timed on the shared machine, one or two jobs at a time,
while other work loaded it. The figures are CPU seconds (user and system time
of a job and every process it waited for, as the runners and
``/usr/bin/time`` report them), because the wall time of a loaded machine
says little. Each figure names the target that measured it.

.. list-table::
   :header-rows: 1

   * - Item
     - CPU seconds
     - Measured by
   * - Nine tests (``top-small-static``, ``top-large-pair-gap``,
       ``top-small-faults``, ``feat_code``, ``stft_small``, ``fft_sdf_128``,
       ``mem``, ``bf_small``, ``regs-header``) with the coverage runs of the
       eight that coverage takes, as before
     - 620 (73 for the tests, 547 for the coverage)
     - ``make test`` and ``make coverage`` on the committed tree before these
       changes
   * - The same, in one pass
     - 473
     - ``make -j2 check``
   * - Fourteen top-level tests, in the simulator alone
     - 20 to 184 each, 672 in all
     - ``make test-<name>``, one or two at a time
   * - Twenty-four tests of every kind with their coverage runs, including
       the builds of 12 models
     - 1,478
     - ``make -j2 check``
   * - Sixteen more top-level tests with their coverage runs, including the
       builds of both ``tb_rsp`` models
     - 2,190, of which ``top-detect-small-enables`` took 1,285 (991 in
       Verilator)
     - ``make -j2 check``
   * - Every proof task
     - 252 (the ``bf`` cover task 172 s of wall time)
     - ``make -j2 formal``
   * - Mutants M03, M09, M12, M21, M29, M31 and M33
     - 2, 2, 64, 247, 4, 236 and 1,294
     - ``python3 dv/mutants/mutants.py run --only ...``
   * - TX1 correction test bug
     - 37
     - ``make mutants-tx1-correction-off``
   * - Lint and the design-rule read
     - 14
     - ``make lint elab``

``make check`` gave the same coverage as ``make test`` and ``make coverage``
on the nine tests: the same per-file table, the same missed lines and branch
arms and the same counts of the checkers' cover properties. The mutants above
were killed or proved equivalent as before.

From these figures the whole run takes about 162 CPU minutes. The top-level
tests were scaled from the 14 measured in the simulator by the length of each
case. The coverage run of a top-level test was taken as 0.9 times its test in
the simulator (0.85 over six measured cases), except for the measured
``top-detect-small-enables``, a unit test with its coverage run and model
build as 45 CPU seconds (the measured ones took 18 to 149), and each mutant
without a figure as 6 CPU seconds, the test of a killed mutant and the lint
of its copy. Spread over 8 cores this is about 20 minutes. The same figures
give about 186 CPU minutes for the flow before these changes, which ran its
phases one after another and took 40 minutes.

Two jobs run longer than the rest and set a lower bound that no number of
cores removes. ``top-detect-small-enables`` with its coverage run took 21
minutes of wall time, because Verilator needs 18 minutes for its 31 million
cycles where the simulator needs about 3. The equivalence proof of M33 runs
seven proofs one after another (17 minutes). Both start at once, since the
times table puts them first. The estimated wall time of ``.ci/run`` on 8
cores is therefore about 22 minutes. On 2 cores the whole run would take
about 81 minutes.

A complete ``.ci/run`` in a fresh clone of commit ``aa09643`` with an empty
``HOME``, alone on the 8-core machine, took 1,107 s (18.5 minutes) from the
start of its make call to its end (``== all phases took``). In it 211 of the
212 tests passed and the one listed failing test failed as listed, the 34
mutants and the TX1 correction test bug were killed or proved equivalent,
every proof task passed, and all 147 coverage runs and the coverage report
passed. The 2-core
figure above is an estimate only.
