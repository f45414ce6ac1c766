Clutter filter timing
=====================

``brk_clutter`` takes one range-profile point a cycle from ``brk_rfft``,
subtracts the bin's background, updates the background in a
read-modify-write pipeline and writes the output y to the channel-vector
memory. The squared outputs of each bin's two lanes are summed into the
hop-power bank of the chirp's hop. The arithmetic is the one given in the
specification (Clutter filter). This page gives the internal timing, which you
need when you connect or change the unit.

Pipeline
--------

Cycle 0 is the cycle in which a point is on ``prof_*``. Every point follows
the same schedule, so back-to-back chirps need no gap between them.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Parameters of the chirp taken at its first point, address
       channel x B + bin formed
   * - 1
     - Background read (skipped on a seed chirp)
   * - 3
     - e = x - floor(G / 1024) and (1024 x - G) / 16
   * - 4
     - Saturation of y and the shift by s - 4
   * - 5
     - Channel-vector write, ``obs_cv`` strobe, low 17 bits of the new
       background
   * - 6
     - High 17 bits of the new background; ``chirp_done`` for the last point
   * - 7
     - Background write
   * - 10
     - Hop-power read for the pair (skipped for frame 0 of a hop's first
       complete chirp)
   * - 15
     - Hop-power write and ``obs_hp`` strobe

The last channel-vector write of a chirp comes 5 cycles after its last
``prof_*`` point. This is the clutter filter's share of K_CLUT.

Each background address is read once per chirp and written 6 cycles later,
and every chirp takes 2N cycles, so the pipeline needs no bypass. The bound
checker asserts that no address is read again before its write. The hop-power
pipeline reads a bin on the cycle of lane b and writes it 5 cycles later, and
the same bin comes back only N cycles later.

Arithmetic splits
-----------------

No carry chain is longer than 24 bits:

* y and the background difference are 24-bit subtractions with carry in.
  The fraction is negated on 6 bits only, because shifts below 4 are never
  used.
* The 34-bit background sum is split into two 17-bit halves over two cycles.
* Each |y|^2 is built from 12-bit halves a and b of the magnitude, as
  a^2 2^24 + ab 2^13 + b^2. Each 12 x 12 product takes two cycles, as two
  12 x 6 products that are added in the second.
* The lane-pair sum and the 56-bit hop sum are added 24 bits a cycle, low
  word first.

Descriptors
-----------

Descriptors enter an 8-entry FIFO in slot order. A gap at the head leaves as
``chirp_done`` in the next cycle. A complete chirp at the head leaves one cycle
after its last channel-vector write.

Complete chirps also push a 4-entry parameter FIFO when their descriptor
arrives: the shift s - 4, the TX, the hop parity, whether the chirp is the
TX's seed chirp and whether it starts its hop's power sum. The seed and
hop-start flags are decided in descriptor order, which is the order in which
the chirps' data arrives. The first point of a chirp (``prof_first`` in frame
0) pops this FIFO.

``hp_done`` pulses once the ``chirp_done`` of a descriptor with the last-ramp
flag has left and the last hop-power write of the hop's final complete chirp
has landed. For a hop that ends in a complete chirp this is 17 cycles after
the chirp's last point. ``hp_done_last_gap`` is the descriptor's sample-gap
flag.

Read ports
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Latency
     - Rule
   * - ``bf_cv_rd_*``, ``trk_cv_rd_*``
     - 2 cycles
     - Never both in one cycle; the beamformer's request takes the port if
       they meet
   * - ``hp_rd_*``
     - 2 cycles
     - Only the bank not being summed, which ``hp_bank_busy`` guarantees

Tests
-----

``make test-clutter_small`` and ``make test-clutter_large`` drive two runs of
random chirps, gaps and shifts against a model written in the testbench,
compare every channel-vector and hop-power write, every ``chirp_done`` and
``hp_done``, read both memories back through the read ports and measure the
latency above.
