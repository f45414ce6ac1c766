Feature pass timing
===================

``brk_feat`` forms the features of each column (specification, Features),
returns its centroid to the beamformer and puts the columns of live slots on
``m_axis_spec``. It takes one column every 128 cycles and never waits for the
stream sink. This page gives the internal timing, which you need when you
connect the unit or change it.

Passes over a column
--------------------

Each column is seen twice. While the column engine writes it, the streamed
bins give S0 and the two band sums, split into a 20-bit low part and a
19-bit high part with the carry across a register. The band edges and FLOOR
are those of the most recent hop-end event, taken when the bins are written
and at ``col_done_valid``. After ``col_done_valid`` the column is read once in
velocity order, FFT bin (64 - i) mod 128 for i = 0 to 127, which gives S0',
S1, S2, both envelopes and the stream beats.

Cycle 0 is the cycle of ``col_done_valid``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 2
     - S0 and band sums closed
   * - 4
     - Energy codes
   * - 5
     - Floor flag, zero flag and sh, with sh and the zero flag taken from S0
       itself
   * - 7
     - Column context written (fields, codes, flags, sh and S0)
   * - 8 to 135
     - Reads of the column
   * - 136
     - ``col_release``
   * - 10 to 137
     - Bins arrive, Q(v) formed, stream beats written
   * - 142
     - S0', S1, S2 and envelopes closed
   * - 143
     - Both dividers started
   * - 161
     - Both quotients ready
   * - 162 to 163
     - c16, c16^2, the spread and the neutral rule
   * - 163 to 166
     - History update and the swing
   * - 167
     - ``feat_valid``, and ``cen_valid`` for a valid column

The figures were measured by ``make test-feat_large`` and
``make test-feat_small``. ``cen_done`` follows the ``feat_valid`` of slot
S - 1 by one cycle. A read pass may start in the cycle after the previous
one ends, and the release of the previous bank shares that cycle with the
first read of the next, so back-to-back columns never wait.

``brk_feat_code`` forms each energy code in two stages: the leading one of the
sum, then the mantissa and the level p + g + 17 from the column scale g of
``col_info``. A negative level gives the code 0, which lies below every code
of level 0, so codes keep their order down to the smallest columns. A zero
code therefore does not mean S0 = 0, and the zero flag and sh are found from
S0 instead.

Up to four column contexts are held. Each is written at cycle 7 and retired
with its ``feat_valid``, so the read pass, the moments and the division of
neighbouring columns overlap without sharing registers.

Moments and envelopes
---------------------

``brk_feat_moments`` has five stages: the shift of P(v) by sh, the running
sum of Q(v) and the products of v and v^2 with the low 9 and the high 8 bits
of Q(v), the sum of those halves, the sums S1 and S2 (S2 split at bit 15 with
a carry register), and the envelope decisions. An envelope takes the first v
that meets its comparison and stays at 63 when none does.

The envelopes use the exact bins, not Q(v). Two 44-bit excesses,
10 C(v) - S0 and 10 C(v) - 9 S0, start at -S0 and -9 S0 and grow by
10 P(v) = 8 P(v) + 2 P(v) for each bin, and an envelope is met when its
excess is no longer negative. Each excess is split at bit 22. The low word is
added in the second stage and the high word, with the low word's carry, in
the third, and the sign is registered in the fourth. 9 S0 is formed from the
context's S0 in the first two stages in the same way. The decisions therefore
keep the stage of the earlier comparisons, and the feature timing above is
unchanged.

The centroid and spread come from two ``brk_divider`` instances started
together: 16 |S1| / S0' with 11 quotient bits and 16 S2 / S0' with 17. The
divider is a restoring divider with one quotient bit a cycle and a latency of
QUOTIENT_W + 1 cycles. Its caller must keep the dividend below
divisor x 2^QUOTIENT_W, which the normalisation guarantees (|S1| <= 64 S0' and
S2 <= 4096 S0'), and each step subtracts at DIVISOR_W + 1 bits.

Neutral features
----------------

A column that is not valid gives a feature set with every feature zero:
energy codes, floor flag, centroid, spread, envelopes and swing. A valid
column below the floor, or with S0 = 0, keeps its energy codes and floor flag,
gives zero centroid, spread and envelopes, and pushes a zero history entry.
The swing of a valid column is taken after its entry is pushed.

``brk_feat_history`` keeps 16 entries of seven bits for each slot and the
generation of the slot's last column. A column of another generation, or the
first column after a run start, clears the history before its own entry. The
history clears from a registered copy of ``run_start``, at the end of the
cycle after the start. A run starts only while ``busy`` is low, when no
column context is held, and every column reaches the history while its
context is still held, so no column is lost to the late clear.
The minimum over the 16 entries takes two pipeline stages.

Spectrogram stream
------------------

``brk_feat_stream`` stores two beats in each 64-bit word of a
``brk_ram_1r1w``, 1,024 words in the large build and 256 in the small one.
A column of 130 beats is 65 words: the hop number and header in the first,
written with the first bin, then one word for each pair of bins. Writing two
beats a word keeps the FIFO ahead of back-to-back columns, which bring 130
beats every 128 cycles.

When the header word is due, the free space is compared with 65 words. A word
counts as held from its write until the sink has taken both of its beats, so
the words in the output queue are part of the 2,048 or 512 beats. With
less free space the whole column is dropped, ``spec_drop`` pulses once in the
next cycle and no word of the column is written. A four-word queue of flops
holds the words read ahead of the sink, and ``tlast`` comes from a beat count
that wraps at 130, which is sound because only whole columns enter.
``tvalid`` is gated by ``rst_n``.

Checks
------

``rtl/brk_feat_checker.sv`` is bound to every instance and checks:

* every column is complete at ``col_done_valid`` and the feature pass keeps
  pace (no column waits behind more than the one being read);
* each read pass is 128 consecutive reads of one bank followed by
  ``col_release`` in the next cycle, and the context queue never overflows;
* every division has its quotient inside the divider's width;
* each column enters the FIFO whole (65 words) or not at all, the FIFO never
  overflows and ``spec_drop`` follows only a dropped column;
* the AXI4-Stream rules: ``tvalid`` low in reset, beats held while ``tready``
  is low, and ``tlast`` exactly on the 130th beat of every column.

Unit tests
----------

``make test-feat_large`` and ``make test-feat_small`` write columns from a
fixed seed with ``dv/unit/feat/gen_feat.py``, whose model is written from the
specification. The columns are tone-like, random, sparse, single-bin at
v = -64, v = 63 and elsewhere, all-zero, faint (below the floor), near full
scale, near a level (one bin just short of the 10% or 90% level, then bins
below 2^sh that reach it) and invalid, with generation changes and band edges
that are empty, cover everything or sit on -64 and 63. Column scales of -52,
30 and values between give some codes a negative level. The testbench writes each column in
bit-reversed bin order as the column engine does, serves the reads from a
``brk_ram_1r1w``, applies random backpressure and compares every feature set,
centroid and stream beat bit for bit. Columns missing from the stream must
match the ``spec_drop`` count exactly. ``make test-feat_large_drop`` and
``make test-feat_small_drop`` hold the sink off at the start so the FIFO fills
and whole columns are dropped, and fail if none is.

``make test-feat_code`` drives ``brk_feat_code`` alone with 19,156 values
from ``dv/unit/feat/gen_feat_code.py``. They cover every column scale of the
7-bit field (-64 to 63), every leading-one position of the 39-bit sum with the
smallest, the largest and two random values below it, and zero. Each code is
compared with the code of the specification, which the generator computes on
its own. ``dv/unit/feat/check_feat_code.py`` then sorts the values by Q 2^g
and fails if a code of the RTL ever falls as Q 2^g grows.
