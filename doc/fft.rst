FFT core and range FFT
======================

``brk_fft_sdf`` is a radix-2^2 single-path delay feedback FFT that takes one
complex point a cycle and computes exactly the F_M of the specification's
Range FFT section. ``brk_rfft`` runs both frames of a chirp through one core
of N points and separates each frame into its two lanes. The spectrogram
column uses a second core of 128 points.

FFT core
--------

The core is a chain of log2 M butterfly stages (``brk_fft_bf``). Stage s has
a delay line of M / 2^(s+1) words and adds one bit to the data width, so the
width after stage s is 16 + s + 1. Even stages are the first butterfly of a
radix-2^2 step and odd stages the second, which also multiplies the fourth
quarter by -j. After every odd stage except the last, ``brk_fft_twiddle``
multiplies by T of the step's size and rounds each part with RNE(., 14). For
M = 512 the last stage is a radix-2 butterfly that halves its outputs with
RNE(., 1). No stage saturates. In the range FFT the Hann window keeps every
value in range, and the column input keeps each part within 2^14, which leaves
room for the growth of the complex magnitude in every step.

.. list-table::
   :header-rows: 1

   * - Size
     - Steps with a twiddle
     - Last stage
     - Output width
   * - 512
     - 512, 128, 32, 8
     - radix-2, halved
     - 24
   * - 256
     - 256, 64, 16
     - radix-2^2 step of 4, no twiddle
     - 24
   * - 128
     - 128, 32, 8
     - radix-2
     - 23

Delay lines of 128 words and more sit in ``brk_ram_1r1w`` and the shorter
ones in flops. The RAM write is registered, and the read is issued two
cycles before the word is due at a read address three words ahead of the
write address, so a read and a write never meet at one address. Reads are
issued only for words that were written from a valid point, so no RAM word is
read before it is written.

The datapath runs every cycle. Each stage times its own frame tags
(``brk_fft_tag``) from the frame's first point, so a frame leaves the core
without a following frame, and frames can follow back to back or with any
gap. The flop delay lines shift only while a frame is inside the stage.

The twiddle multiplier takes five cycles. Its table address is formed from
the tag one cycle ahead, so the table lookup overlaps the butterfly's output
register. Each data part is cut into three pieces of at most 8 bits, and
each piece is multiplied by both bytes of a 16-bit twiddle part in the first
cycle. The second cycle joins the two byte products of each piece. The third
sums the three pieces of each of the four real products in a low field of
14 bits and a high field of the data width, the fourth subtracts and adds
the products of each output part, and the fifth adds the low carries and the
rounding to the high field. No adder is wider than 24 bits.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``LOG2_SIZE``, ``IN_W``, ``OUT_W``
     - parameter
     -
     - log2 M, input width (16) and output width (24 for 512 and 256, 23
       for 128)
   * - ``in_valid``, ``in_first``
     - in
     - 1 each
     - A point is on ``in_re``, ``in_im``; ``in_first`` marks point 0
   * - ``in_re``, ``in_im``
     - in
     - ``IN_W`` each
     - Input point, two's complement
   * - ``out_valid``, ``out_first``
     - out
     - 1 each
     - A transformed point is on the outputs; ``out_first`` marks the first
       of a frame
   * - ``out_index``
     - out
     - ``LOG2_SIZE``
     - Natural frequency index k of the point
   * - ``out_re``, ``out_im``
     - out
     - ``OUT_W`` each
     - Z(k), two's complement

A frame must be M points on M consecutive cycles starting with
``in_first``. Outputs leave in bit-reversed order, M points on M consecutive
cycles.

Latency
~~~~~~~

The first output of a frame leaves a fixed number of cycles after the
frame's first input:

  L = M + log2 M + H + 5 T

where H is 1 when the last stage halves (M = 512) and 0 otherwise, and T is
the number of twiddle steps, (log2 M - 1) / 2 rounded down. The M - 1 cycles
of the delay lines are included.

.. list-table::
   :header-rows: 1

   * - Size
     - L in cycles
     - Measured by
   * - 512
     - 542
     - ``make test-fft_sdf_512``
   * - 256
     - 279
     - ``make test-fft_sdf_256``
   * - 128
     - 150
     - ``make test-fft_sdf_128``

Range FFT
---------

``brk_rfft`` feeds the ingest read-out stream, frame 0 then frame 1, into one
core of N points. A queue of two entries remembers the frame number of each
frame inside the core. Each output point is written at its natural index into
a separation buffer of 2N words of 48 bits in one ``brk_ram_1r1w``, with the
frame number as the bank.

The separation pass of a frame reads Z(k) and then Z(N-k) on consecutive
cycles for k = 0 to B - 1. It starts three cycles before the frame's last
write, because the last three points written are read later in the pass than
they are written. The two lanes of a bin are computed on consecutive cycles
from the same pair of words. Each sum or difference of two 24-bit parts is
formed as its floor half and the dropped bit, so the adder stays at 24 bits,
and is rounded to even in the next cycle.

The pass of frame 0 ends in the cycle before the pass of frame 1 begins, so
the 2N profile words of a chirp leave without a break. A new chirp can follow
the last read-out point of the previous one directly, because a bank is
written again only after its pass has ended.

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``prof_valid``, ``prof_data``
     - Profile word, ``{im, re}`` of 24 bits each
   * - ``prof_bin``, ``prof_lane``, ``prof_frame``
     - Range bin k, lane (0 for a, 1 for b) and frame of the word
   * - ``prof_first``, ``prof_last``
     - Frame 0, bin 0, lane a; frame 1, bin B - 1, lane b
   * - ``busy``
     - High from the cycle after a chirp's last read-out point to its
       ``prof_last``

``prof_last`` follows the read-out's last point (``in_last``) after exactly
N + L + 2 cycles, where L is the core latency for N points. The read-out
itself is left out of ``busy``, because the ``busy`` of ``brk_ingest`` is
high in every cycle of ``rd_valid``. That keeps the input off the output.

.. list-table::
   :header-rows: 1

   * - Build
     - ``in_last`` to ``prof_last``
     - Measured by
   * - Large
     - 1,048
     - ``make test-rfft_large``
   * - Small
     - 531
     - ``make test-rfft_small``

Checkers
--------

``brk_fft_checker`` is bound to every ``brk_fft_sdf`` and
``brk_rfft_checker`` to ``brk_rfft``. Include the checker files in the
compile to bind them.

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``brk_fft_checker``
     - Input frames are whole and contiguous, each input frame gives an
       output frame after exactly L cycles, output frames are whole and
       contiguous with bit-reversed ``out_index``, and valid data is never
       unknown
   * - ``brk_rfft_checker``
     - The read-out stream is frame 0 then frame 1 without a break, a
       separation read never meets a write at one address, every read finds
       a word written in the bank's current fill, no fill starts before the
       previous pass of its bank ends, the profile stream is 2N words in
       order at the fixed latency, and ``busy`` is high in the cycle after each
       ``in_last`` and with every profile word

Tests
-----

The testbenches compare every output bit-exactly with
``dv/unit/fft/fft_model.py``, a reference written from the specification,
which also checks each transform against a floating-point DFT.
``gen_fft_vectors.py`` writes the vectors into ``build/fft`` from the make
seed (``SEED``).

.. list-table::
   :header-rows: 1

   * - Target
     - Stimulus
   * - ``test-fft_sdf_512``, ``test-fft_sdf_256``, ``test-fft_sdf_128``
     - 36 frames: windowed random samples, windowed tones, full-scale
       square waves, impulses and zeros, with gaps of none, one, a few and
       more than L cycles between frames, and random data in the gaps. At
       128 points the frames are column inputs of any shape within 2^14
       instead, one of them with both parts at the bound where the first
       twiddle step turns them by 45 degrees
   * - ``test-rfft_large``, ``test-rfft_small``
     - 16 chirps of four windowed lanes, with read-outs back to back, one
       cycle apart, up to 64 cycles apart and drained, from a random start
       state
