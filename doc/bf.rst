Beamformer timing
=================

``brk_bf`` forms one ring sample per slot for every slow-time sample, with
the arithmetic of the specification (Beamforming). It works through the slots
in slot order, live or not, in a fixed number of cycles per slot, so the time
from a sample's last chirp to its ``sample_valid`` never changes. This page
gives the internal timing and the state it keeps, which you need when you
schedule a unit against it or change it.

Samples and the swap
--------------------

A sample is taken on the ``chirp_done`` of its last ramp (TX NUM_TX - 1). Its
hop, sample number, gap flag (``DESC_SAMPLE_GAP``) and the clip flags of its
complete chirps enter an eight-entry queue, so samples that arrive while the
beamformer is busy or waiting for the swap are kept in order. The queue
takes every push and has no full flag. A push never meets a full queue,
because the ingest timeline holds its windows while five or more samples
are resolved and not yet started (``doc/ingest.rst``, Timeline holds).
``sample_started`` pulses in the cycle a sample leaves the queue and feeds
that count.

A sample leaves the queue when ``sample_ready_reg`` is set, or in the cycle
of ``swap_ack`` while ``swap_req`` is high. ``sample_ready_reg`` is set one
cycle ahead for a queued sample in the idle state with no swap owed, and a
swap request is raised only with a sample queued. The only path from an
input to ``sample_started`` is therefore the AND-OR gate behind ``swap_ack``.

The first sample of every hop after the run start's hop 0 waits until
``stft_read_done`` and ``cen_done`` of the previous hop have both been seen.
``swap_req`` then rises and stays high until ``swap_ack``. The sample leaves
the queue in the ack cycle, so its first table lookup sees the new table. At
or above the minimum ramp spacing the swap is ready before the sample arrives.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles
     - Large build
     - Small build
   * - Slot period BF_SLOT_CYCLES
     - 8C + 8
     - 72
     - 40
   * - ``chirp_done`` of the last ramp to ``sample_valid``, queue empty
     - S (8C + 8) + 24
     - 600
     - 104
   * - Start of one queued sample to the start of the next
     - S (8C + 8) + 23
     - 599
     - 103

The figures of the second row are measured by ``make test-bf_large`` and
``make test-bf_small``, which check every sample that found the beamformer
idle.

Run start
---------

The beamformer registers ``run_start`` and clears its queue, control state,
per-slot state and outputs from that register, one cycle after the start.
None of this state can be read over APB. The late clear is exact because a
start comes only while the beamformer is idle, and no ``chirp_done``,
``stft_read_done``, ``cen_valid``, ``cen_done`` or ``swap_ack`` arrives in
the start cycle or the cycle after it. The queue is then empty and no output
strobe can fire in either cycle. An input in one of those cycles is outside
these rules, and the clear may drop it or cut its work short.

Slot schedule
-------------

Each slot period opens with eight idle cycles, then steps through the
channels in order and through eight bins per channel, one step a cycle. A
step reads the channel vector at channel x B + r0 + j for bin offset j only
when j is below the span, r0 + j is below B and the sample is not a gap.
Otherwise no read is issued and the step adds zero, so a gap sample sums to
exactly zero and its ring words carry only the gap flag.

Cycle 0 below is the cycle of a step's counters. Every step follows the same
schedule, and the slot's last step carries the ring write.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Slot, channel and bin counters
   * - 1
     - Table entry and centroid of the slot registered; steering and
       correction table addresses (velocity 0 for channels 0 to 3)
   * - 2
     - Absolute bin r0 + j and the span test; table data
   * - 3
     - Read decision; byte products of A and K
   * - 4
     - ``cv_rd_en`` and ``cv_rd_addr``; the four A K products
   * - 6
     - High field of A K; channel vector on ``cv_rd_data``
   * - 7
     - RNE(A K, 14) with the sign (-1)^r; channel vector registered, zero
       for a bin that was not read
   * - 8
     - Nibble products of the data halves
   * - 9
     - Eight half products
   * - 10
     - Four products joined above their low 12 bits; low 12 bits of the
       term
   * - 11
     - Term in a 24-bit low field with its carries and a high field
   * - 12
     - Accumulator low field
   * - 13
     - Accumulator high field; sum of the slot taken on its last step
   * - 14
     - RNE(acc, 17) on the low 24 bits of the quotient
   * - 15
     - Saturation to 24 bits
   * - 16
     - Ring write and ``obs_ring_*``
   * - 18
     - Fill count, generation and centroid updated
   * - 23
     - ``sample_valid``, and ``hop_valid`` with ``slot_info`` after the hop's
       last sample (last slot only)

Nothing is updated in cycles 19 to 22. They only delay the end of the
sample, which keeps the sample times given under Samples and the swap.

Arithmetic splits
-----------------

The coefficient of channels 4 to 7 in the large build is a 16 x 16 complex
multiply of A and K, added in a 14-bit fraction field and a 16-bit high
field. Each of its four real products is formed from four 8 x 8 byte
products, which are added at their weights in the next cycle. Channels 0 to
3, and every channel of the small build, read K(0), which is exactly 16384,
so the same pipeline passes A through unchanged.

Each 24-bit channel-vector part is split into a 12-bit unsigned low half and
a 12-bit signed high half, and each half is multiplied by the four nibbles of
the coefficient part (the top one signed), so no multiplier is wider than
13 x 5. The nibble products are added into half products one cycle later.
The two half products of a real product are then joined above their low 12
bits, while the low 12 bits of the two products of a term are added or
subtracted directly, so the term stage adds 14-bit low fields. The low field
of the real part is a signed difference, so its carries are sign-extended
into the high field. The accumulator is 48 bits per part, held as two 24-bit
halves with the carry of the low half added to the high half one cycle later.
The first step of a slot loads the term into the low half, and the high half
is cleared as that step enters the stage before it, so the step flag never
sits in front of an adder. The rounding adds its
increment to the low 24 bits of the quotient and its carry to the 7 upper
bits in the next cycle. No adder is wider than 24 bits.

Per-slot state
--------------

Each slot keeps, in flops, the generation of its last write, the fill count
and the centroid.

.. list-table::
   :header-rows: 1

   * - State
     - Update
   * - Fill count
     - 1 on the first write of a new generation, otherwise one more per
       write up to 128
   * - Centroid
     - Cleared on a new generation; replaced by ``cen_value`` when
       ``cen_slot`` names the slot and ``cen_gen`` equals its stored
       generation
   * - All of them
     - Cleared in the cycle after ``run_start``

A new generation is the table's generation differing from the stored one at
the slot's write. The coefficient stage uses centroid 0 for such a slot, so
its first sample of the generation is beamformed as if the centroid had
already been cleared. Centroids arrive only between the hop's last sample and
the swap, so they never meet a write of the same slot.

Ring
----

The ring is a ``brk_ram_1r1w`` of S x 128 words of 49 bits, ``{gap, im, re}``,
written at slot x 128 + (16 x hop + sample) mod 128. The column engine reads
it through ``ring_rd_*`` between ``hop_valid`` and ``stft_read_done``, while
no sample is written, so a read never meets a write.

Checks
------

``brk_bf_checker.sv`` is bound to every ``brk_bf``. It asserts that a run
start finds the unit idle with no input in the start cycle or the next,
that ``sample_ready_reg`` equals a queued sample in the idle state with no
swap owed and that ``swap_req`` is high only in the swap state with a sample
queued, the swap handshake and its precondition, that no sample is pushed into a full
queue, the fixed sample time, that no channel vector is read for a gap sample, that
centroids arrive between samples, that no fill count passes 128, and the
ring invariant: every slot written once per sample in slot order at one ring
index, each sample at the index after the previous one, starting at 0 after
a run start.

The unit test runs both builds against ``dv/unit/bf/bf_model.py``, which
builds the scenario from the seed and computes every ring word, slot
information word and hop clip field from the specification:

.. code-block:: sh

   make test-bf_small test-bf_large SEED=1
