Column engine timing
====================

``brk_stft`` turns the rings of every slot into one 128-bin spectrogram column
per hop, with the arithmetic of the specification (Spectrogram column). It
works through the slots in slot order, live or not, in fixed 128-cycle input
slots, so a column always leaves a fixed number of cycles after the
beamformer's hop hand-off. This page gives the internal timing and the
ownership rules of the column buffer, which you need when you schedule a unit
against it or change it.

Schedule
--------

Cycle 0 is the cycle in which ``bf_hop_valid`` is high. The hop number, clip
flags and slot information are captured then, together with the gap limit of
the most recent hop-end event. The slot information of the next slot is
fetched two cycles ahead, so slots follow each other without a gap.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
     - Large build
     - Small build
   * - First ring read of slot s
     - 4 + 128 s
     -
     -
   * - ``read_done``
     - 4 + 128 S
     - 1,028
     - 260
   * - First bin of slot s on ``col_bin_*``
     - 160 + 128 s
     -
     -
   * - ``col_done_valid`` of slot s
     - 288 + 128 s
     - 288 to 1,184
     - 288 to 416

The figures were measured by ``make test-stft_large`` and
``make test-stft_small``. They include the fixed latency of ``brk_fft_sdf``
(144 cycles from the first input point to the first output point), so they
move with it.

A new hop is accepted from the cycle of ``read_done`` on. Columns of the new
hop then follow the last column of the old one without a gap, and the
descriptor queue (four entries) holds the column fields from the slot's last
sample until its ``col_done_valid``.

Sample pipeline
---------------

Ring data arrive two cycles after each read. Every sample then takes the same
path, one sample a cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Ring data
     - Samples below 128 minus the fill count replaced by zero, gap flags of
       the others counted
   * - Scale 1
     - Shift of c x 2^15 right by the bit length b of the slot maximum, with
       the half and sticky bits of the dropped part
   * - Scale 2
     - Round to nearest even and saturate to 16 bits
   * - Window 1
     - Product with H(j), 16 x 16 bits
   * - Window 2
     - RNE(., 15)
   * - Transform
     - ``brk_fft_sdf`` with LOG2_SIZE 7 and OUT_W 23, bit-reversed output
   * - Power 1 to 5
     - Squares from 12-bit halves, sums of equal weight, the low 24 bits with
       the rounding decision at bit 14, the high bits, then the carry of the
       rounding

Shifting c x 2^15 right by b gives both cases of the specification in one
shifter: for b of 15 or less nothing is dropped, which is the exact left shift
by -e, and above 15 the dropped bits are exactly those of RNE(c, e).

Column buffer
-------------

The buffer holds three columns of 128 bins in one ``brk_ram_1r1w`` (384 x 32),
at address bank x 128 + FFT bin. Banks are filled in the order 0, 1, 2, 0 and
so on, and ``col_info`` carries the bank of each column.

A bank is taken when the first bin of a column is written and is given back
by ``col_release``, which always frees the oldest bank. The consumer must
release a bank before the engine needs it again, which is the first bin of the
column written two columns later (256 cycles after ``col_done_valid`` when the
columns are back to back). The consumer may release one bank and read the next
in the same cycle.

Checks
------

``rtl/brk_stft_checker.sv`` is bound to every instance and checks:

* a hop hand-off arrives only while no rings are being read;
* every column reads 128 consecutive ring indices of one slot on consecutive
  cycles, and ``read_done`` never falls inside a column;
* the descriptor queue neither overflows nor underflows, and transform frames
  stay whole;
* no bank is written before it is released, a release always has a finished
  column, reads go to the oldest finished bank, and no read meets a write of
  the same address.

Unit test
---------

``make test-stft_large`` and ``make test-stft_small`` write ring contents and
slot information from a fixed seed with ``dv/unit/stft/gen_stft.py``, whose
model is written from the specification and checked against a floating-point
DFT. The testbench serves ring reads from a ``brk_ram_1r1w``, acts as the
feature pass with a random delay before each column read, and compares every
streamed bin, every read-back bin and every ``col_info`` field bit for bit.
The cases include a zero maximum (e = -15), the largest maximum (e = 9), both
sides of e = 0, partly filled rings with stale data below the fill count, and
gap counts on both sides of the gap limit.
