Timing closure
==============

``brk_rsp`` runs on the single clock ``clk`` at 600 MHz. Synthesis maps each
build to the ASAP7 RVT cells at the slow corner and to the RAM macros, and
times it against ``syn/constraints.sdc``: a period of 1,666 ps, 40 ps of
clock uncertainty and 400 ps budgets on every data port.

Running synthesis
-----------------

Run ``make synth-small`` or ``make synth-large``. The netlist and the log go
to ``build/synth/<build>/``. The log ends with the worst setup slack, the
total negative slack, the ten worst endpoints and the full report of the
three worst paths, followed by the area, the memories and the cell usage.

Synthesis runs with the speed goal. With the balanced goal it gives back for
area every picosecond that its layout estimate spares, and the plain timing
report of that netlist, which leaves nets of high fan-out unbuffered, then
shows paths of up to -280 ps in the small build. The speed goal keeps the
plain report positive at about 5% more area.

Two slack figures are given:

* The layout estimate (the summary note of the run) counts the wires, the
  clock tree and the buffers that layout adds on nets of high fan-out.
* The worst setup slack is the timing of the netlist as written, with ideal
  clocks.

Synthesis does not time hold. Hold is repaired and timed in each unit's
layout (``make pnr``, ``doc/layout.rst``).

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - Cells, macros included
     - 206,473
     - 244,729
   * - Registers
     - 51,090
     - 60,075
   * - Area in um^2, macros included
     - 40,836
     - 61,432
   * - Macros
     - 25 (6 x 256x64 and 4 x 256x34 RAM, 14 x 128x64 and 1 x 64x64
       register files)
     - 63 (14 x 256x64 and 16 x 256x34 RAM, 32 x 128x64 and 1 x 64x64
       register files)
   * - Shortest period by the layout estimate
     - 970 ps
     - 1,065 ps
   * - Worst setup slack at 1,666 ps
     - +364 ps
     - +166 ps
   * - Measured by
     - ``make synth-small``
     - ``make synth-large``

The chirp latency is 1,062 cycles in the small build and 2,093 in the large
one (K_CLUT of 38 and 45), as printed by ``make test-top-small-static`` and
``make test-top-large-eight-slots``.

Worst paths
-----------

The worst paths start at the port budgets. A write of 0 to ``CTRL.ENABLE``
in the start cycle cancels the run start, so the address and write decode of
``brk_regs`` gates ``run_start`` in the same cycle, and ``run_start`` loads
the start state of every unit. On the RTL of commit ``d4d0f8e``, before the
clutter stores moved to one-port RAM and before the run-start change below,
the worst endpoint of both builds was the timeline age of ``brk_ingest`` on
that path (+89 ps in the small build, +252 ps in the large one), and in the
large build the hop-end capture from ``adc_tx_index`` into the per-hop
settings of ``brk_track`` followed at +252 ps.

A start that waits for ``BUSY`` takes effect in the cycle in which
``pipeline_busy`` falls, so the OR of the units' busy flags reaches
``run_start`` in that cycle as well, next to the write of 0 that can cancel
it. It also reaches the RUNNING and START_PENDING bits of ``s_apb_prdata``
and the load enable of the active set. The selection of ``CTRL`` for a write
is registered in the setup phase, which takes the address compare off
``run_start``. The Results table was measured with this change, on the
RTL of this release. Both builds were also synthesized from the tree just
before the change, as below.
With the change, the worst endpoint of the small build is the active set of
``brk_regs``, reached from the APB address through the shadow write, and that
of the large build is the phase of ``brk_track``, reached from ``s_apb_psel``
through ``run_start``. ``make synth-unit UNIT=brk_regs BUILD=small`` gives
``run_start`` as the worst endpoint of the unit at +705 ps, with the port
budgets standing in for the units on ``pipeline_busy``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Small, before
     - Small, with it
     - Large, before
     - Large, with it
   * - Shortest period by the layout estimate
     - 991 ps
     - 970 ps
     - 1,089 ps
     - 1,065 ps
   * - Worst setup slack at 1,666 ps
     - +316 ps
     - +364 ps
     - +91 ps
     - +166 ps
   * - Measured by
     - ``make synth-small``
     - ``make synth-small``
     - ``make synth-large``
     - ``make synth-large``

The ring read port of ``brk_stft`` is loaded from the next state of its read
sequencer, so the address reaches the eight ring macros of ``brk_bf`` straight
from a register, and that path is no longer among the worst. The background
addresses of ``brk_clutter`` are kept in registers apart from the pipeline
tags that hold the same values, because synthesis would otherwise join them
and load the tag registers with the macro pins. Neither change moves a cycle
at the ports.

Paths across units
------------------

Synthesis of a build optimizes the flattened design across the ports of its
units, while each unit is laid out on its own netlist against 400 ps port
budgets. The figures above therefore do not hold for the paths that cross a
unit boundary in the layout, above all the run start from the APB ports and
from ``pipeline_busy`` through ``brk_regs`` and ``brk_ingest`` into
``brk_track``. Those paths are timed on the routed units by ``make pnr-join``
(``doc/layout.rst``, Joined timing).

Registers by unit
-----------------

Each unit was synthesized apart with ``make synth-units BUILD=small`` and
``make synth-units BUILD=large``, which run ``make synth-unit`` for every unit
and print the table below (``build/synth/units-<build>.txt``). The
``brk_stft`` row was measured again with ``make synth-unit UNIT=brk_stft`` in
both builds after the RAM wrappers were made to read zeros past their last
row, the only change since that run, which alters no other unit's netlist.
The ``brk_clutter`` row was measured with ``make synth-unit UNIT=brk_clutter``
in both builds, as ``make pnr-unit`` runs it, after its stores moved to
one-port RAM. A unit built apart is not optimized across
its ports, so the sums are a little above the figures of the whole build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers, small
     - Cells, small
     - Registers, large
     - Cells, large
   * - ``brk_regs``
     - 816
     - 4,330
     - 1,012
     - 5,358
   * - ``brk_ingest``
     - 1,801
     - 9,776
     - 2,035
     - 10,932
   * - ``brk_rfft``
     - 8,513
     - 46,061
     - 9,974
     - 54,590
   * - ``brk_clutter``
     - 3,043
     - 14,964
     - 3,081
     - 15,537
   * - ``brk_track``
     - 19,686
     - 81,455
     - 22,716
     - 94,597
   * - ``brk_bf``
     - 2,191
     - 14,237
     - 3,158
     - 22,673
   * - ``brk_stft``
     - 10,054
     - 51,828
     - 10,274
     - 52,112
   * - ``brk_feat``
     - 3,260
     - 15,171
     - 3,999
     - 18,489
   * - ``brk_event``
     - 1,951
     - 6,031
     - 4,057
     - 14,150
   * - Sum
     - 50,909
     - 241,512
     - 59,897
     - 286,704

Every array of 4,096 bits or more that works as a buffer sits in the macros:
the chirp, separation, background, channel-vector, hop-power, ring, column and
spectrogram buffers, the delay of the column engine's window products, the FFT delay lines of 128 words and more, and the record
FIFO of ``brk_event``. The FFT delay lines of fewer than 128 words hold 9,370
registers in the small build and 9,624 in the large one. Many of the other
registers are pipeline stages, above all the split adders and products of the
tracker's CFAR and angle units and the twiddle multipliers of both FFT cores.
The largest arrays that stay in flops are listed below, with the bits of the
small build and, in parentheses, of the large build.

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Reason it stays in flops
   * - FFT delay line of 64 words in ``brk_rfft`` and in ``brk_stft``
       (``brk_fft_bf``), one per core
     - 2,304 and 2,176 (2,432 and 2,176)
     - Under 4,096 bits. The lines of 32 words and less hold 2,508 bits in
       ``brk_rfft`` and 2,382 in ``brk_stft`` (2,634 and 2,382).
   * - CFAR window of ``brk_track_cfar``
     - 2,520 (2,520)
     - Under 4,096 bits. It also shifts every step while six taps at offsets
       set by the guard and training lengths are read in the same cycle,
       which a macro cannot serve.
   * - Channel vectors of the detections in ``brk_track_angle``
     - 1,536 (3,072)
     - Under 4,096 bits
   * - Beam powers of the last two detections in ``brk_track_angle``
     - 768 (1,536)
     - Under 4,096 bits. The second-angle pass reads three of them in one
       cycle.
   * - Staged records of ``brk_event``
     - 652 (2,608)
     - Under 4,096 bits

Paths across unit boundaries
----------------------------

Each unit is laid out apart, with 400 ps of input and output delay on its
ports. That budget does not hold for a path that runs through logic in two or
three units in one cycle, so such paths are timed on a synthesis that keeps
the nine units as instances, with no optimization across their ports. Run
``make synth-unit UNIT=brk_rsp BUILD=small`` (or ``large``) with
``SYNTH_KEEP`` set to the nine unit names, and time the netlist again with
the same libraries and constraints. A path is counted as crossing when its
cells lie in more than one unit.

The hop events leave ``brk_ingest`` from registers, one cycle after the hop
end or the start. A hop end comes from the ADC ports through the timeline,
and a start from the busy flags of every unit through ``brk_regs``, so
before this change both reached the registers of ``brk_track``,
``brk_feat``, ``brk_stft`` and ``brk_event`` in the same cycle. The tracker
now takes ``run_start`` itself and the registered hop end on ``hop_end_*``,
and in the event cycle it takes its phase as already past Idle, so
``cv_hold``, ``busy`` and the swap handshake keep their cycles. The event
unit no longer registers the event itself. The feature and STFT units
capture their per-hop fields one cycle later, long before a column uses
them. No cycle changes at the ports.

.. list-table::
   :header-rows: 1

   * - Build
     - Worst crossing path before
     - Worst crossing path after
   * - Small
     - -324 ps, ``brk_track`` phase through ``busy``, ``pipeline_busy``,
       ``run_start`` and the hop event back to the ``brk_track`` phase
     - -406 ps, ``s_apb_penable`` through ``run_start`` to the hop-event
       set register of ``brk_ingest``
   * - Large
     - -261 ps, ``s_apb_penable`` through ``run_start`` and the hop event to
       the ``cfg_reg`` of ``brk_track``
     - -167 ps, the CFAR of ``brk_track`` through ``busy``,
       ``pipeline_busy`` and ``run_start`` to the hop-event set register of
       ``brk_ingest``

No crossing path ends in ``brk_feat``, ``brk_stft`` or ``brk_event`` among
the 6,000 worst endpoints of either netlist after the change, and none ends
in ``brk_track`` in the large build. The target of 150 ps of positive slack
on every crossing path is not met (``doc/known_issues.rst``). What remains is
``run_start`` itself. Its driver in ``brk_regs`` carries 151 loads without a
buffer in the small netlist, because that synthesis places no cell between
the kept units. The timeline paths of ``brk_ingest`` from ``run_start``,
whose logic this change leaves as it was, came out at -33 ps in one small
synthesis and at -393 ps in the next, with that buffering.

Pipelined paths
---------------

The units below were pipelined for the clock. Their unit tests and the
top-level tests compare them bit-exact with the model.

.. list-table::
   :header-rows: 1

   * - Unit
     - Change
     - Latency
   * - ``brk_fft_twiddle``
     - Each data piece is multiplied by both bytes of the coefficient, and
       the sums over pieces and over products take a cycle each
     - 5 cycles in place of 3 per twiddle step
   * - ``brk_ingest_readout``
     - The window product is formed from two byte products
     - Read-out start delay 9 cycles in place of 8
   * - ``brk_clutter_power``
     - Each 12 x 12 product is formed from two 12 x 6 products
     - Hop-power write one cycle later
   * - ``brk_track_angle``, ``brk_track_square``
     - Beam products and square pieces are formed from two half products,
       the wide sums are added 16 bits a cycle, and the first-channel
       select comes after the accumulator adder
     - 10 cycles more per hop
   * - ``brk_track_cfar``
     - The 24-bit pieces are multiplied in 12-bit halves one cycle early
     - None
   * - ``brk_stft_product``, ``brk_stft_scale``
     - The window product is formed from three byte products joined over two
       cycles, and the shift by the column exponent takes a whole-byte and a
       bit stage
     - Included in the column schedule of ``doc/stft.rst``
   * - ``brk_feat_moments``
     - Both moment products are formed from two halves of Q(v)
     - Feature sets one cycle later
   * - ``brk_ingest``, ``brk_track``, ``brk_event``
     - The hop-end event is registered where it leaves ``brk_ingest``.
       ``brk_track`` takes its phase from the event in the event cycle, and
       ``brk_event`` loads its deadline one less
     - None at the ports
   * - ``brk_ingest_acq``
     - The first-sample select comes after the lane-sum adder
     - None
