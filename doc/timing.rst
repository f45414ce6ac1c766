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
     - 206,712
     - 250,446
   * - Registers
     - 51,267
     - 60,320
   * - Area in um^2, macros included
     - 40,913
     - 62,007
   * - Macros
     - 25 (6 x 256x64 and 4 x 256x34 RAM, 14 x 128x64 and 1 x 64x64
       register files)
     - 63 (14 x 256x64 and 16 x 256x34 RAM, 32 x 128x64 and 1 x 64x64
       register files)
   * - Shortest period by the layout estimate
     - 977 ps
     - 998 ps
   * - Worst setup slack at 1,666 ps
     - +331 ps
     - +279 ps
   * - Measured by
     - ``make synth-small``
     - ``make synth-large``

Both builds were synthesized by ``make synth-small`` and ``make synth-large``
on commit ``ce6e285``, with the output loads of the constraints, on a shared
eight-core machine. The chirp latency is 1,062 cycles in the small build and
2,093 in the large one (K_CLUT of 38 and 45), as printed by ``make
test-top-small-static`` and ``make test-top-large-eight-slots`` within
``.ci/run`` on commits ``ce6e285`` and ``aa09643``.

Worst paths
-----------

The worst paths start at the port budgets of the inputs. In the small build
the worst endpoints are bits of the active set of ``brk_regs``, reached from
``s_apb_paddr`` through the write decode of the shadow set, which the active
set follows while a start is pending. In the large build they are the hold
register and the age registers of the ingest timeline, reached from
``adc_tx_index``.

A write of 0 to ``CTRL.ENABLE`` in the start cycle cancels the run start, and
a start that waits for ``BUSY`` takes effect in the cycle in which the busy
flags fall, so ``run_start`` stays a combinational output of ``brk_regs``. Its
decode is registered in the setup phase of the APB transfer, and the busy
flags leave every unit from registers, so ``run_start`` is one AND-OR of
registers, ``psel``, ``penable`` and the OR of the busy flags. Each unit loads
only its APB-visible state from ``run_start`` in the start cycle and clears the
rest from a registered copy one cycle later (``doc/design.rst``, Timing between
units). The signals that still cross a unit in the same cycle as their cause
are ``cfg_load`` (from the strobe ports and registers of ``brk_ingest``),
``sample_started`` of ``brk_bf`` (one AND-OR with ``swap_ack``), the slot
states of ``brk_event`` (the renewal mask on the track table, registered by
the read of ``brk_regs``) and ``run_start`` with the status read of
``brk_regs``.

The ring read port of ``brk_stft`` is loaded from the next state of its read
sequencer, so the address reaches the eight ring macros of ``brk_bf`` straight
from a register. The background addresses of ``brk_clutter`` are kept in
registers apart from the pipeline tags that hold the same values, because
synthesis would otherwise join them and load the tag registers with the macro
pins. Neither choice moves a cycle at the ports.

Paths across units
------------------

Synthesis of a build optimizes the flattened design across the ports of its
units, while each unit is laid out on its own netlist against 400 ps port
budgets. The figures above therefore do not hold for the paths that cross a
unit boundary in the layout, above all ``run_start`` from the APB ports and
from ``pipeline_busy`` through ``brk_regs`` into every unit. Those paths are
timed on the routed units by ``make pnr-join`` (``doc/layout.rst``, Joined
timing).

Registers by unit
-----------------

Each unit was synthesized apart by ``make pnr-unit`` in the layout runs of
``doc/layout.rst`` (Results), with the submodules of its pieces kept, and
``tools/unit_table.py`` printed the table below from those logs, as ``make
synth-units`` does. A unit built apart is not optimized across its ports,
and a kept submodule not across its own, so the sums differ a little from the
figures of the whole build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers, small
     - Cells, small
     - Registers, large
     - Cells, large
   * - ``brk_regs``
     - 820
     - 3,963
     - 1,015
     - 4,896
   * - ``brk_ingest``
     - 2,103
     - 11,831
     - 2,438
     - 12,878
   * - ``brk_rfft``
     - 8,512
     - 30,147
     - 9,976
     - 36,200
   * - ``brk_clutter``
     - 3,044
     - 12,820
     - 3,082
     - 13,629
   * - ``brk_track``
     - 19,727
     - 68,381
     - 22,815
     - 83,195
   * - ``brk_bf``
     - 2,193
     - 13,593
     - 3,160
     - 21,862
   * - ``brk_stft``
     - 10,059
     - 36,749
     - 10,279
     - 37,424
   * - ``brk_feat``
     - 3,261
     - 14,540
     - 4,000
     - 17,967
   * - ``brk_event``
     - 1,811
     - 5,923
     - 3,875
     - 13,888
   * - Sum
     - 51,530
     - 197,947
     - 60,640
     - 241,939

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
