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

Synthesis does not time hold. Hold is timed after placement (``make pnr``),
which is not yet run, so no hold figure is given here.

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - Cells, macros included
     - 196,751
     - 242,615
   * - Registers
     - 51,095
     - 60,718
   * - Area in um^2, macros included
     - 38,701
     - 62,188
   * - Macros
     - 28 (2 x 256x64 RAM, 26 x 128x64 register files)
     - 86 (4 x 256x64 RAM, 82 x 128x64 register files)
   * - Shortest period by the layout estimate
     - 1,043 ps
     - 1,063 ps
   * - Worst setup slack at 1,666 ps
     - +325 ps
     - +2 ps
   * - Measured by
     - ``make synth-small``
     - ``make synth-large``

The large build's worst path runs from the column engine's sample counter to
the read address of the eight ring macros, a net that the plain report leaves
unbuffered. It meets the clock by 2 ps there.

The chirp latency is 1,062 cycles in the small build and 2,093 in the large
one (K_CLUT of 38 and 45), as printed by ``make test-top-small-static`` and
``make test-top-large-eight-slots``.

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
   * - ``brk_stft_scale``
     - The window product is formed from two byte products
     - Columns one cycle later
   * - ``brk_feat_moments``
     - Both moment products are formed from two halves of Q(v)
     - Feature sets one cycle later
   * - ``brk_event``
     - The hop-end event is registered, and the deadline loads one less
     - None at the ports
   * - ``brk_ingest_acq``
     - The first-sample select comes after the lane-sum adder
     - None
