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

Two slack figures are given, and you should read both:

* The layout estimate (the summary note of the run) counts the buffers that
  layout adds on nets of high fan-out.
* The worst setup slack is the timing of the netlist as written, with ideal
  clocks and wire loads from the fan-out alone. No net is buffered there, so
  a register that drives some 50 multiplier rows adds several hundred
  picoseconds to its paths.

A build closes timing when both figures are zero or positive. Synthesis does
not time hold, so no hold figure is given here.

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - Cells, macros included
     - 178,800
     - 221,217
   * - Registers
     - 51,095
     - 60,718
   * - Area in um^2, macros included
     - 36,972
     - 59,939
   * - Macros
     - 28 (2 x 256x64, 26 x 128x64 register files)
     - 86 (4 x 256x64, 82 x 128x64 register files)
   * - Slack by the layout estimate
     - -7 ps
     - +22 ps
   * - Worst setup slack
     - -280 ps
     - -133 ps
   * - Total negative setup slack
     - -23,421 ps
     - -5,443 ps
   * - Measured by
     - ``make synth-small``
     - ``make synth-large``

The small build misses the layout estimate by 7 ps on the 24-bit low half of
the hop-power pair sum, which synthesis builds as a ripple carry chain.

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

Open paths
----------

The paths below still show negative setup slack. The figures come from the
netlists that ``make synth-small`` and ``make synth-large`` write, timed
again with the same constraints for every endpoint rather than the ten that
the log lists. That timing leaves the widest nets unbuffered, so the paths of
the hop-end event to the tracker show a lower slack than the log's worst.

Most of these paths start at a register that drives the rows of several
multipliers, and much of their delay lies in the unbuffered net. The others
are 24-bit carry chains that synthesis builds as ripple adders to save area.
Their slack moves by 100 ps and more from one run to the next, because
synthesis trades the time that it expects to spare for area.

.. list-table::
   :header-rows: 1

   * - Path
     - Small build
     - Large build
   * - Angle step, steering weight and channel vector to the half products
     - -280 ps
     - -133 ps
   * - Lane sums of the sample acquisition
     - -231 ps
     - -97 ps
   * - Read-out window table to the byte products
     - -170 ps
     - met
   * - Hop-power sums
     - -136 ps
     - -22 ps
   * - Column window table and scaled sample to the byte products
     - -134 ps
     - -69 ps
   * - Moment products
     - -109 ps
     - -26 ps
   * - CFAR window sum
     - -99 ps
     - -55 ps
   * - Angle step, beam magnitude to the square's half products
     - -85 ps
     - -104 ps
   * - FFT twiddle table register to the byte products
     - -83 ps
     - -70 ps
   * - FFT delay line write from the stage index
     - -76 ps
     - met
   * - Column power, FFT output to the cross products
     - -63 ps
     - -97 ps
   * - Beamformer coefficient to the byte products
     - -46 ps
     - -42 ps
   * - Timeline age from ``adc_tx_index``
     - -40 ps
     - -101 ps
   * - Tracker phase and hop settings from ``adc_tx_index``
     - met
     - -170 ps
