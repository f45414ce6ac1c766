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
     - 177,627
     - 218,447
   * - Registers
     - 50,439
     - 59,836
   * - Area in um^2, macros included
     - 36,727
     - 59,524
   * - Macros
     - 28 (2 x 256x64, 26 x 128x64 register files)
     - 86 (4 x 256x64, 82 x 128x64 register files)
   * - Slack by the layout estimate
     - +20 ps
     - +13 ps
   * - Worst setup slack
     - -178 ps
     - -138 ps
   * - Total negative setup slack
     - -8,318 ps
     - -6,424 ps
   * - Measured by
     - ``make synth-small``
     - ``make synth-large``

The chirp latency is 1,062 cycles in the small build and 2,093 in the large
one (K_CLUT of 38 and 45), as printed by ``make test-top-small-static`` and
``make test-top-large-eight-slots``.

Pipelining rules
----------------

These rules hold in every unit outside the beamformer:

* No carry chain in one stage is longer than 24 bits. The tracker's wide
  sums (beam parts, squares and beam power) are added 16 bits a cycle.
* A product with more than 8 bits on both sides is split over two cycles. The
  first cycle multiplies by the two halves or bytes of one factor, and the
  second adds the two partial products.
* An accumulator that restarts on a flag takes the new term after its adder,
  so the flag's fan-out runs beside the carry chain.
* Paths from the ADC ports end in a register at the unit that uses them, as
  the hop-end event does at the event unit.

Open paths
----------

The paths below still show negative setup slack. The figures come from the
netlists that ``make synth-small`` and ``make synth-large`` write, timed
again with the same constraints for every endpoint rather than the ten that
the log lists. Most of these paths start at a register that drives the rows
of several multipliers, so much of their delay lies in the unbuffered net.
Their slack moves by up to 100 ps from one run to the next, because
synthesis trades the time it expects to spare for area.

.. list-table::
   :header-rows: 1

   * - Path
     - Small build
     - Large build
   * - FFT twiddle table register to the byte products
     - -178 ps
     - -94 ps
   * - Angle step, channel vector and steering weight to the half products
     - -125 ps
     - -104 ps
   * - Beamformer channel vector and coefficient to the multiplier halves
     - -115 ps
     - -119 ps
   * - Column power, FFT output to the cross products
     - -95 ps
     - -92 ps
   * - Column window table to the byte products
     - -90 ps
     - -82 ps
   * - Angle step, beam magnitude to the square's half products
     - -74 ps
     - -28 ps
   * - CFAR window sum and side band
     - -58 ps
     - -74 ps
   * - Moment products
     - -51 ps
     - -60 ps
   * - Hop-power pair sum
     - -48 ps
     - -5 ps
   * - Read-out window table to the byte products
     - -12 ps
     - -77 ps
   * - Timeline age from ``adc_tx_index``
     - -22 ps
     - -53 ps
   * - Ingest sample register to the lane sums
     - met
     - -138 ps
   * - Beamformer reset to the slot information
     - met
     - -130 ps
