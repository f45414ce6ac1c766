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

The hop-end event of hop h closes the hop. It arrives on ``hop_end_*`` in
T_end + 1 from the registers of the ingest unit. The unit captures the hop's
set, and the tracker runs for the hop when the set has ``TRACK_EN`` and
``hop_end_complete`` is high.

In the event cycle the swap handshake, the hold and the releases take the
phase as already past Idle, so each of them keeps the cycle it would have with
the event in T_end. ``busy``, ``cv_hold`` and ``cv_hold_hop`` come from
registers and follow the event one cycle later. The ingest unit covers the
event cycle from its own hop-event registers: its ``busy`` is high in the
event cycle of a hop with a tracker run, and the hold in force there is high
with the event's hop. The hop's set reaches ``cfg_reg`` one cycle later, which
only a swap in the event cycle could see, so the checker asserts that no swap
is acknowledged in that cycle.

The run start loads the table straight from ``run_start`` with the active set
on ``start_cfg``, because the rebuilt table must be readable in
``SLOT_STATE`` from the cycle after the start. Every other register that the
start clears takes ``start_reg`` and is cleared one cycle later. This is
exact because a start comes only while the pipeline is idle, when every
output but the table is already low, and no event, sample, done or swap
request reaches the unit in the cycle after the start, so nothing reads the
old values in that cycle. A swap request in that cycle would be answered one
cycle late. The beamformer never makes one, because it holds a request only
while it is busy. The work then proceeds as follows.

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
     - The held flags are taken from ``slot_held`` of live slots
   * - Associate
     - Nothing
     - Slot states are updated
   * - Ready
     - ``swap_req``
     - ``swap_ack`` pulses and the table changes at the end of the ack cycle

The detector starts in the cycle of ``hp_done_valid`` while the phase is
Power. ``brk_track_cfar`` forms this start itself from ``power_wait_reg``, a
register copy of the Power phase, and from ``hp_done_valid`` and the bank bit
``hp_done_hop[0]`` as they enter the unit. The start takes no account of a
hop-end event in the same cycle. The hop power of hop h is complete in
P(h) >= T_end(h) + 7, at least six cycles after the event reaches the unit,
and the hop power of an older hop is complete before the event. Within the
specification's rules the start therefore equals the start from the phase
look-ahead, and the checker asserts that the two agree in every cycle.

``busy`` is high while the phase is Power, Scan, Decide or Associate, kept in
``working_reg``, and while a release or a swap ack is pending. The detector,
the angle step and the association work only inside those phases, so their
own busy flags are left out. The checker asserts this.

``slot_held`` is the held decode of each slot's event state. The unit takes
a slot's flag only while the slot is live in the table and its lowest
generation bit is the same as in the cycle before, the same mask as the event
unit applies to ``SLOT_STATE``. ``gen0_prev_reg`` holds that bit of the
previous cycle and is reset by ``rst_n`` alone. The association runs long
after the swap, so at that time the mask passes the flags of live slots.

When the tracker does not run for hop h, the unit goes straight to Ready,
``hp_bank_busy`` and ``cv_hold`` stay low and ``cv_release`` follows every
sample one cycle later. Each release carries the sample's tag from the
beamformer on ``cv_release_tag``, and the release after the tracker's reads
carries the tag of the hop's last sample. The channel vectors are read only
after the beamformer's last sample of the hop, so the two readers of that
memory never meet.

``swap_ack`` is registered. It answers a ``swap_req`` one cycle after the
request is seen with the table ready, and never in two cycles in a row. A
request that arrives with no hop closed since the run start or the last swap
is acknowledged without a change. The beamformer makes no request for
hop 0, whose table the run start builds.

Channel-vector hold
-------------------

When the hop's last sample is a gap, the groups that the tracker reads hold
the latest complete chirp of each TX, whose own sample was released by the
general rule, so the deferred release alone does not protect them. The hold is
therefore in force from the event cycle of every hop with a tracker run, with
the hop number modulo 8 on ``cv_hold_hop``, and ingest admits no chirp of
another hop while it is in force. ``cv_hold`` itself rises in the cycle after
the event, and ingest adds the event cycle. It falls after the later of two
events: ``hp_done`` of the hop, and the end of the beamformer's pass over
sample 14 (``bf_sample_valid`` with sample 14 in the tag). The end of sample
14 is kept in a flag until the next ``bf_sample_valid``, so the two events may
come in either order. By the fall the beamformer has started the last sample,
so the tracker's reads end a bounded time later. The specification gives that
bound and the delay to the first write of a chirp admitted at the fall (Below
the minimum spacing, Tracker).

The hold falls before the tracker's reads begin. Holding until the reads end
would delay the first chirp of the next hop in the large build at a sample
interval of one cycle, when that chirp's strobe cuts the last ramp short. The
chirp is then due for admission N + 2 cycles after its strobe, and the
tracker's reads can end more than 600 cycles after it. The margin rests on the
pipeline latency from admission to the first write. The unit checker asserts
that the hold in force is high only for a hop with a tracker run and is low
during every tracker read. The top-level checker asserts that no chirp of a
later hop writes a group before the tracker's last read (``a_cv_trk_hold``)
and that each group holds a chirp of the tracked hop at the end of the hop's
last sample (``a_cv_trk_hop_chirps``).

Detector and association
------------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Work
     - Cycles
   * - ``brk_track_cfar``
     - Reads the bank one bin a cycle and runs the zero-padded stream through
       a window of the last 46 values. The evaluated bin trails the stream by
       c = max(GUARD + TRAIN, 7) bins. The leading and lagging sums change by
       the cell that enters and the cell that leaves each side, and are
       accumulated 24 bits a cycle. For each side 16 n P(r) and SCALE Z are
       formed from 24-bit pieces and compared by a 71-bit subtraction. The
       peak test compares each bin with its seven neighbours on either side
       at fixed taps and masks the comparisons beyond ``PEAK``. Peaks enter a
       sorted list of eight.
     - B + c + 19
   * - ``brk_track_angle``
     - Masks the peak list with ``MAX_DET`` and reads the C channel vectors of
       each kept peak from a registered address, then forms the four real
       sums of every beam one channel a cycle and the exact D(a) through
       ``brk_track_square``. A second pass over each peak's stored D(a) finds
       the second angle, two cycles an angle, and SECOND D(a1) is formed from
       24-bit pieces and compared with 16 D(a2)
     - C per peak for the reads, C x C per peak, and 2C + 47 for the beams
       and the second angle of the last peak
   * - ``brk_track_assoc``
     - Tests one slot and detection pair a cycle over 16 detection places,
       settles shared detections slot by slot, then lets the unowned
       detections outside every gate claim free slots, two cycles a
       detection
     - 17 S + 36

The shape of bin b is formed when bin b + 7 enters the stream and waits in
a 32-cycle line, tapped at c - 7 plus the compare latency, until the
bin's CFAR result arrives. The peak test therefore always has its
neighbours, whatever GUARD and TRAIN are.

Peaks are at least two bins apart, so a new peak is compared with a list
that already holds the previous one. ``MAX_DET`` masks the list, whose order
(power first, then the lower bin) is the peak order. Peak k gives detection
places 2k (first angle) and 2k + 1 (second angle, valid when kept), so the
place order is the detection order of the specification. The beam powers of
two peaks are stored, because the second pass of one peak runs while the
beams of the next are formed.

The angle step forms the next read address from its next detection and
channel and registers it. The peak list is complete when the detector ends,
before the angle step starts, and stays until the next detector start, so the
registered address equals the address of the peak list in every read cycle.

Slots that this hop's update frees (a tentative slot that gets no detection,
or a live slot that picked nothing and reaches ``DEATH``) count as free for
the births of the same hop, as the order of the rules in the specification
requires. A live slot whose pick went to another slot is shadowed and keeps
its miss count. It adds one to its own 7-bit shadow count instead, which is
cleared when the slot is claimed or is assigned and moves, and it is freed
when the count reaches 8 DEATH (``DEATH`` shifted left by three). A slot freed
this way also counts as free for the births of the same hop. The gates are
those of the state before the update, the dying slot's own included, so only
a detection outside all of them can claim the slot in that run. The occupant
it hid is usually still inside one of them, and claims a slot in the first
run in which its detection lies in no gate of a slot taking part. While the
pairs are tested, every detection inside the gate of a slot taking part is
marked, and a marked detection claims no slot. A held slot's pick is further
limited to its own span, while its full gate still marks detections. In the
first cycle of a detection's birth step it is compared with the positions of
the detections that claimed a slot earlier in the run, and in the second it
claims a slot unless one of them is within the gates.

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

At the swap the unit clears the tracker state of a slot that is manual in the
closed hop's set, and of every slot when ``TRACK_EN`` is clear. Such a slot
is free for the next run with all counts at zero, whatever its state before.

The generation advances when the live flag or the manual flag changes, and
for a manual slot whose range start, span or angle changes. Birth and death
are the live flag's changes, so the claim of a free slot as tentative and the
release of a tentative slot keep the generation. A claimed slot with
``BIRTH`` at 1 is live at once. A live slot that dies and is claimed again
in the same run is marked at the association (``reborn_reg``), and the mark
advances its generation at the next swap even when the slot stays live.

Tests
-----

``make test-track_small`` and ``make test-track_large`` first run two runs of
twelve hops with random manual settings, reprogrammed slots, gap samples and
the tracker switched on and off. A hop's gap samples are drawn as none, a gap
last sample among other gaps, every sample but the last, or every sample, and
its hop-end event comes before sample 14 or before sample 15 of the
beamformer. Three runs of forty hops follow with moving targets in the hop
power and steered channel vectors, some bins holding two occupants at
different angles, random CFAR, detection, gate, birth and death settings and
random held flags. The testbench compares the table after every swap with a
model written from the specification, checks that the table changes only at
the end of an ack cycle, counts the channel-vector releases and their tags
against the samples, and checks the hold in force in every cycle against the
cycles of the hop end, ``hp_done`` and the end of sample 14. It forms the hold
in force as the ingest unit does and also checks ``cv_hold`` alone, which is
low in the event cycle. The model takes the random held flags of live slots
only, as the unit does. It fails when the tracker runs, the directed runs
below included, see no detection, birth, death, death after shadowed runs,
tracked hop ending in a gap, hop with no complete sample, hold that waited for
sample 14, held slot, pair of equal peaks, equal beam power, second angle,
birth kept out by a gate or by an earlier claim, gated detection outside a
held slot's span or peak below the minimum range, or (with more than two
slots) no shared detection or shadowed slot.

Directed cases follow. ``dv/unit/track/directed.py`` holds a second,
independent implementation of the detection, association and table rules in
Python. It writes the hop powers, channel vectors, held flags, ``TRACK_EN``
and manual slots of nineteen short runs with their expected tables, and the
testbench checks every field of every slot of every table against them.
Fifteen of the runs cover two occupants in one range bin, the second angle at
the largest SECOND that keeps it, at one more and switched off, a target one
bin below the minimum range, at it and at bin 0 with a minimum range of 0,
three peak widths, a weak occupant beside a strong one, a shadowed slot, a
birth kept out by a gate, a held slot that leaves a detection outside its span
to a farther slot, and the two body peaks of a newcomer, which start one
track.

The other four follow a weaker occupant that walks through a stronger one's
peak at the same angle, while extra occupants fill every other slot. In the
first two, its slot stays on the stronger detection and dies after 8 DEATH
shadowed hops. In the first of them the weaker occupant's detection lies
outside every gate by then, so it claims the slot in the hop in which the
slot dies. In the second it stays inside the stronger occupant's gate, so the
slot is claimed two hops after it dies, in the hop in which the detection
leaves that gate. The third and fourth make the shadowed slot manual for two
hops, or clear ``TRACK_EN`` for two hops, with a ``DEATH`` of 2 so that a
kept slot would still be live after them. The slot must come back free, and
a slot is claimed only once the weaker occupant leaves the stronger one's
gate. For each of the four the generator asserts, from its own
implementation, the hops in which the slot dies and is claimed, and for the
last two its shadow count before and after the hops that free it.
