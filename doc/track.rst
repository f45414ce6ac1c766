Tracker and track table timing
==============================

``brk_track`` holds the track table that the beamformer reads and the state
of every tracked slot. It builds the table for hop 0 at the run start and
the table for hop h+1 from the per-hop set carried by the hop-end event of
hop h. The rules are those of the specification (Track table and Tracker).
This page gives the order of the work inside one hop and the choices that the
specification leaves to the unit.

Hop sequence
------------

The hop-end event of hop h closes the hop. The unit captures the hop's set,
and the tracker runs for the hop when ``TRACK_EN`` is set and the hop's last
sample is not a gap. The work then proceeds as follows.

.. list-table::
   :header-rows: 1

   * - Phase
     - Waits for
     - Work
   * - Power
     - ``hp_done`` of hop h
     - The bank of hop h is marked busy on ``hp_bank_busy``
   * - Scan
     - The bank read and the beamformer's last sample of hop h
     - Detection, then the channel-vector reads; ``cv_release`` for the
       last sample follows the reads
   * - Decide
     - ``decisions_done`` of hop h
     - The held flags are taken from ``slot_held``
   * - Associate
     - Nothing
     - Slot states are updated
   * - Ready
     - ``swap_req``
     - ``swap_ack`` pulses and the table changes at the end of the ack cycle

When the tracker does not run for hop h, the unit goes straight to Ready,
``hp_bank_busy`` stays low and ``cv_release`` follows every sample one cycle
later. The channel vectors are read only after the beamformer's last sample
of the hop, so the two readers of that memory never meet.

``swap_ack`` is registered. It answers a ``swap_req`` one cycle after the
request is seen with the table ready, and never in two cycles in a row. A
request that arrives with no hop closed since the run start or the last swap
is the swap for hop 0, which is acknowledged without a change.

Slot entries
------------

.. list-table::
   :header-rows: 1

   * - Slot
     - Live
     - Range start, span, angle
   * - Manual in the closed hop's set
     - 1
     - From the set
   * - Tracked and live
     - 1
     - Tracker state
   * - Tracked and tentative
     - 0
     - Tracker state
   * - Free, or tracked with ``TRACK_EN`` clear
     - 0
     - 0, 1, 0

The generation advances when the live flag or the manual flag changes, and
for a manual slot whose range start, span or angle changes. Birth and death
are the live flag's changes, so the claim of a free slot as tentative and the
release of a tentative slot keep the generation. A claimed slot with
``BIRTH`` at 1 becomes live on its next assigned hop.

Tests
-----

``make test-track_small`` and ``make test-track_large`` run two runs of
twelve hops each, with random manual settings, reprogrammed slots, gap hops
and the tracker switched on and off. The testbench compares the table after
every swap with a model written from the specification, checks that the
table changes only at the end of an ack cycle, and counts the channel-vector
releases against the samples.
