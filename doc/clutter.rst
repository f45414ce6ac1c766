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
the same schedule, so back-to-back chirps need no gap between them. The
points of a bin come in pairs, lane a then lane b in the next cycle, and the
background is read and written once per pair (see Memories).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Parameters of the chirp taken at its first point, address
       channel x B + bin formed
   * - 1
     - Background word of the bin read at lane a (skipped on a seed chirp)
   * - 3
     - e = x - floor(G / 1024) and (1024 x - G) / 16, lane a from the word
       read two cycles before, lane b from the same word one cycle later
   * - 4
     - Saturation of y and the shift by s - 4
   * - 5
     - Channel-vector write, ``obs_cv`` strobe, low 17 bits of the new
       background
   * - 6
     - High 17 bits of the new background; ``chirp_done`` for the last point
   * - 7
     - Background word write at lane b, with the new background of both
       lanes, or in cycle 8 if a read takes the port
   * - 10
     - Hop-power read for the pair (skipped for frame 0 of a hop's first
       complete chirp)
   * - 15
     - Hop-power write and ``obs_hp`` strobe, or in cycle 16 if a read takes
       the bank's port

The last channel-vector write of a chirp comes 5 cycles after its last
``prof_*`` point. This is the clutter filter's share of K_CLUT.

The hop-power pipeline reads a bin's sum in cycle 10 of its lane-b point and
writes it 5 or 6 cycles later, and the same bin comes back only N cycles
later.

Memories
--------

The unit holds three stores. Each is mapped by the RAM wrappers to the ASAP7
macros below.

.. list-table::
   :header-rows: 1

   * - Store
     - Word
     - Ports
     - Small build
     - Large build
   * - Background
     - Both lanes of one bin and frame, 4 x 34 bits, at address
       (channel / 2) x B + bin
     - One port
     - 256 words, 4 x 256x34 RAM
     - 1,024 words, 16 x 256x34 RAM
   * - Channel vectors
     - One y, 48 bits, at address channel x B + bin
     - One port
     - 512 words, 2 x 256x64 RAM
     - 2,048 words, 8 x 256x64 RAM
   * - Hop power
     - One P(r), 56 bits, one bank per hop parity
     - One port per bank
     - 2 x 128 words, 2 x 256x64 RAM
     - 2 x 256 words, 2 x 256x64 RAM

*Background.* A point needs one background read and one write, so a single
port cannot serve one point a cycle with one entry per word. A word therefore
holds the two lanes of a bin, which arrive in consecutive cycles. The word is
read once at lane a (cycle 1), and lane b takes its half from the RAM output
one cycle after lane a, before the next read can reach that output. Lane a's
new background waits one cycle in a register, and the word is written once
at lane b's cycle 7 with both lanes. A pair thus needs one read and one
write in its two cycles.

Reads come only at lane a, and lane b always follows lane a, so two reads
never fall in consecutive cycles. A write that meets a read waits in a
one-word holding register and is written in the next cycle, in which no read
can come. The next write of the unit is at least two cycles behind, so the
register never holds two words. Within a chirp, and across back-to-back
chirps, reads fall in every other cycle and writes in the cycles between, so
a write meets a read only when a chirp starts an odd number of cycles after
the previous one ended.

Each word is read once per chirp of its TX, at least 2N cycles apart, and is
written 7 or 8 cycles after its read, so no word is read again before its
update is written, and the store needs no bypass. A seed chirp writes its
words without reading them.

*Gap chirps.* A gap has no points, so it reads and writes no background. The
next complete chirp of the TX updates the background that the last complete
chirp left.

*Reset and run start.* A reset clears the pipeline and the holding register,
so the updates in flight are dropped and their words keep an older value.
The reset also clears the seed flags, so the first complete chirp of each TX
after it is a seed chirp, which writes every word of its TX without reading
it. A stale word is therefore never read. A run start clears the seed
flags as well but does not clear the pipeline. The updates in flight are
still written, ahead of the seed chirp's writes of the same words, because
words are written in the order of their points.

*Hop power.* Each bank follows the same schedule as the background, one word
per bin. The pipeline reads the old sum 10 cycles after lane b and writes the
new one 5 cycles later, and a write that meets the next read of its bank waits
one cycle in the bank's holding register. Within one bank, reads fall in every
other cycle, so this happens only when a chirp of the same bank starts 1 or 3
cycles after the previous one ended. At a hop boundary the new chirp sums into
the other bank, whose port is free, while the last pairs of the old chirp
still read and write their own bank for up to 16 cycles. The bank and the
hop-start flag therefore travel with each point down the pipeline. The small
build's banks have 256 words of which 128 are used, because the RAM wrapper
would map 128 words to the 128x64 RAM, whose pins lie on the same dense pitch
as those of the register files that the router could not reach. The tracker
reads only the bank that is not being summed, after ``hp_done``, when the
bank's last write has landed.

A reset drops the hop-power updates in flight and the held writes, so their
words keep an older sum. A stopped run leaves the sums of its unfinished hop
in their bank, and no ``hp_done`` follows for that hop. Neither is ever
read, because the first complete chirp of every hop writes frame 0 of each
bin without reading it (see Descriptors), and frame 1 of that chirp reads
the word its frame 0 wrote.

*Channel vectors.* The store is written at cycle 5 of each point and read by
the beamformer and the tracker. The channel-vector group of a TX is written
only after the release of the slow-time sample that held it, and the readers
read a sample only while it holds its groups, so reads and writes never meet
(see Read ports). If they did, the write would take the port, and the reader
would take wrong data two cycles later with no flag. The checker asserts
``channel_vector_no_read_during_write`` (no channel-vector read in a cycle
with a channel-vector write) and ``one_channel_vector_reader`` in every test
that compiles it.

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
after its last channel-vector write. The FIFO has no full check of its own.
``brk_ingest`` counts the descriptors it has sent until their ``chirp_done``
and sends none while eight are counted (``doc/ingest.rst``, Descriptors and
admission), and the top-level checker asserts that this count covers the
FIFO's.

Complete chirps also push a 4-entry parameter FIFO when their descriptor
arrives: the shift s - 4, the TX, the hop parity, whether the chirp is the
TX's seed chirp and whether it starts its hop's power sum. The seed and
hop-start flags are decided in descriptor order, which is the order in which
the chirps' data arrives. The first point of a chirp (``prof_first`` in frame
0) pops this FIFO.

A complete chirp starts its hop's power sum when it is the first complete
chirp after a reset or a run start, or when its hop number differs from that
of the complete chirp before it. Gap descriptors and the first-ramp and
last-ramp flags play no part, so a hop whose first ramps are gaps starts its
sum at its first complete chirp. A stop inside a hop leaves nothing behind
that the next run could add to. The run start clears the hop-start state
together with the seed flags, so the first complete chirp of the new run's
hop 0 starts a fresh sum even when the stopped run was also in hop 0, and
even when bank 0 still holds an older hop's sums.

The unit registers ``run_start`` and clears the seed and hop-start state one
cycle later. A descriptor in that cycle is decided as the first one after the
start. No descriptor can arrive in the start cycle itself, because ingest
holds none while the pipeline is idle, and the checker asserts this.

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
       they meet. Never in a cycle with a channel-vector write, which the
       group ownership of the specification ensures
   * - ``hp_rd_*``
     - 2 cycles
     - Only a bank with no hop-power write owed, and never in a cycle in
       which that bank is written or holds a write. ``hp_bank_busy`` ensures
       this (below)

``hp_bank_busy`` is an output of the tracker (``doc/track.rst``) that ingest
reads. Bit b is set by the ``hp_done`` of a hop of parity b for which the
tracker runs. It is cleared after the tracker's last read of that bank, and
also by a run start or a reset. Ingest admits no first chirp of a hop of
parity b while the bit is set, so no chirp of that bank reaches the clutter
filter while the tracker reads it. A stopped hop has no ``hp_done``, so it
never sets the bit. If the tracker does not run for a hop, the bit stays low
and the bank is not read. A tracker read that broke the rule would take the
port from a write, which could then be lost, or return the sum of the bin
that the pipeline reads in that cycle, with no flag in either case.

Tests
-----

``make test-clutter_small`` and ``make test-clutter_large`` drive six runs of
random chirps, gaps and shifts against a model written in the testbench,
compare every channel-vector and hop-power write, every ``chirp_done`` and
``hp_done``, read both memories back through the read ports and measure the
latency above.

.. list-table::
   :header-rows: 1

   * - Run
     - Hops
     - What it adds
   * - 0
     - 3
     - Hop 1 starts with a gap, a quarter of the slots are gaps
   * - 1
     - 2, stopped in hop 1
     - The run ends after a TX0 chirp in the middle of hop 1 (bank 1), with
       no last-ramp descriptor and no ``hp_done``
   * - 2
     - 1, stopped in hop 0
     - Its hop 0 follows the stop in bank 1. The run ends after the last
       chirp of a sample in the middle of hop 0 (bank 0)
   * - 3
     - 1
     - Its hop 0 follows the stop inside hop 0, with the same hop number and
       bank
   * - 4
     - 5
     - The gap between chirps steps through 0 to 9 cycles, so that
       background and hop-power writes meet the reads of the next chirp. At
       the first hop boundary into each bank the gap is 1 cycle and at the
       second 3 cycles
   * - 5
     - 1
     - Follows a reset in the middle of a chirp whose background reads and
       writes are in flight, and seeds every TX again

The test fails if no background write and no hop-power write ever waited
for a read, or if no hop boundary into either bank came 1 cycle and 3 cycles
after the last chirp (measured, not only driven). ``make
test-clutter_macros_small`` and ``make test-clutter_macros_large`` run the
same tests with the RAM wrappers mapped to the models of the ASAP7 macros.

The bound checker (``rtl/brk_clutter_checker.sv``) runs in these tests and in
every top-level test. It tracks every background word from its lane-a point
to its write, and every hop-power word from its lane-b point to its write:
the read 10 cycles after lane b unless the chirp starts its hop, one write
15 or 16 cycles after lane b, and no update lost or left over when the unit
is idle. It also asserts that no descriptor arrives with ``run_start``, the
hop-start rule above, that the tracker reads a bank only while none of its
words is owed a write and never while the bank is written or holds a write,
and the channel-vector rules under Read ports.

``make formal-clutter`` proves by induction in both builds, for a background
word and a hop-power word chosen by the prover, the same schedule as the
checker, and that no store is read or written while its holding register is
full (``doc/formal.rst``). The proof cuts the parameter FIFO output, so it
does not cover the seed and hop-start decisions, and it leaves out the
tracker's reads.
