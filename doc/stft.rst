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
     - 298 + 128 s
     -
     -
   * - ``col_done_valid`` of slot s
     - 426 + 128 s
     - 426 to 1,322
     - 426 to 554

The figures were measured by ``make test-stft_large`` and
``make test-stft_small``. They include the 131 cycles for which the window
products of a column wait for its exponent and the fixed latency of
``brk_fft_sdf`` (150 cycles from the first input point to the first output
point), so they move with either.

A new hop is accepted from the cycle of ``read_done`` on. Columns of the new
hop then follow the last column of the old one without a gap, and the
descriptor queue (four entries) holds the column fields from the slot's last
sample until its ``col_done_valid``.

Sample pipeline
---------------

Ring data arrive two cycles after each read, together with the window entry
G(j) and z(j) from ``brk_rom_hann``. Every sample then takes the same path,
one sample a cycle. The column exponent e depends on every windowed sample of
the column, so the window products are held in a delay RAM until the last
sample of the column has been seen.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Ring data
     - Samples below 128 minus the fill count replaced by zero, gap flags of
       the others counted
   * - Product 1
     - Products of the three bytes of c(j) with G(j), 8 x 16 bits each
   * - Product 2
     - The low product shifted down by a byte and added to the middle one
   * - Product 3
     - The high product added to the carry part, giving c(j) G(j) in 40 bits.
       The word {z(j), both products} is written to the delay RAM at address j
   * - Peak 1
     - Bits of each part without its sign, and a zero flag
   * - Peak 2
     - wd of the larger part of v(j), which is that count plus 11 - z(j), or
       0 for a zero part
   * - Peak 3
     - Running largest K, and e = max(0, K - 14) at the last sample
   * - Delay
     - Read of address j 127 cycles after its write, through the RAM's two
       output registers and one more register
   * - Scale 1
     - Shift amount e + z(j), and the whole-byte part of the right shift of
       c(j) G(j) 2^11, with a guard byte and the sticky bit of the rest
   * - Scale 2
     - Bit part of the shift, with the half and sticky bits
   * - Scale 3
     - RNE(., e), which is x(j)
   * - Transform
     - ``brk_fft_sdf`` with LOG2_SIZE 7 and OUT_W 23, bit-reversed output
   * - Power 1
     - Squares from 12-bit halves, and half an output step 2^(s-1) for the
       column shift s
   * - Power 2
     - Sums of equal weight
   * - Power 3
     - The low 24 bits, with the half step added
   * - Power 4
     - The high bits, and the tie flag (the s dropped bits all zero)
   * - Power 5
     - Right shift by s, with bit 0 cleared after a tie

The product stages are followed by the peak stages, whose exponent is ready in
the cycle in which the first sample of the column leaves the delay. The first
sample takes e directly from the peak stages, and the column keeps it for its
other 127 samples, so the next column's exponent can be found while the old
one is still in use. The read of address j always comes one cycle before the
next column can write it.

Shifting c(j) G(j) 2^11 right by e + z(j) gives v(j) 2^-e, because
v(j) = c(j) G(j) 2^(11 - z(j)). For e + z(j) of 11 or less only zero bits are
dropped, so the result is exact, as it must be for e = 0. The largest
part of x is 2^14 at most, so the rounding increment never overflows and
nothing saturates.

The power stages round by adding half a step before the shift. A tie has then
already rounded up, so an odd result is made even by clearing bit 0 instead of
by a second carry. For s = 0 nothing is added and no tie is flagged.

Input energy and column shift
-----------------------------

The transform input x also feeds the input energy E_in in
``brk_stft_energy``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Energy 1
     - Partial squares h^2, h l and l^2 of both parts, with x = 256 h + l
       (h the signed high byte, l the unsigned low byte)
   * - Energy 2
     - Sums of the real and imaginary terms of equal weight
   * - Energy 3
     - Three 24-bit accumulators over the column
   * - Energy 4
     - The h l sum plus floor(l^2 sum / 2^9), which may be negative
   * - Energy 5
     - floor(E_in / 2^16), the h^2 sum plus the previous result shifted
       right by 7
   * - Energy 6
     - s, the bit length of bits 38 to 24 of E_in

The shift of a column is ready 133 cycles after its first transform input,
ahead of the transform's first output. The power stages take it with that
output and keep it for the column's 128 bins, so the next column's shift can
be found while the old one is still in use.

The descriptor of a column is queued at its last ring sample, and 2e - 52 is
written into its scale field six cycles later, when e is found. When the last
bin of a column is written, s is added, and ``col_info`` carries the column
scale g = 2e + s - 52 as a signed 7-bit field.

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
* every column exponent is found by the first scaled sample of its column
  and taken before the next exponent is found, and the descriptor it is
  written to is queued;
* every window product is read from the delay RAM exactly once, after its
  write and before the next write of its address, and never in the cycle of
  a write of the same address;
* every part of the transform input lies from -2^14 to 2^14;
* every column shift is found before the first transform output of its
  column and taken before the next shift is found, E_in stays below 2^38, and
  no column bin reaches 2^32;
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
The model also checks every column against the Parseval bound of the
specification.

The random cases include a zero column, full-scale samples, faint columns far
below the largest sample, columns whose samples sit under the taper of the
window, a full-scale tone, partly filled rings with stale data below the fill
count, and gap counts on both sides of the gap limit. Directed columns follow
them in extra hops. Their energy lies only in the newest or only in the oldest
8, 16 or 32 samples, as a tone or as random values, at amplitudes of 1, 3, 40,
2^12, 2^20 and 2^23 - 1. Three more columns put a full-scale sample at j = 1
to 3, where the window is nearly zero, beside a faint column.

After the simulation ``dv/unit/stft/check_stft.py`` holds every streamed
column, partly filled ones included, to SciPy's stft with the periodic Hann
window in float64: every bin within 40 dB of the column peak must lie within
0.25 dB. It prints the worst error of every directed column. With the default
seed the worst directed column is 0.034 dB off in ``make test-stft_large``
and 0.022 dB off in ``make test-stft_small``.
