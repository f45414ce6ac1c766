ADC ingest
==========

``brk_ingest`` places every ramp on the chirp timeline, acquires complete
chirps into two chirp banks and streams each admitted chirp to the range FFT
with its mean removed and the range window applied. It also sends one
descriptor per ramp slot, drives the active-set loads and sends the hop
events. This page gives the internal timing you need when you connect to it
or change it. The chirp timeline itself is fixed by the specification
(``doc/interface.rst``, Chirp timeline).

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``brk_ingest_timeline``
     - Windows, strobe handling, re-anchoring, acquisition control, slot
       records, hop end and complete-sample flag, ``cfg_load``, the count of
       samples waiting for the beamformer, errors 0 to 7
   * - ``brk_ingest_acq``
     - Input register, the two chirp banks (``brk_ram_1p``, N x 48), lane
       sums and clip flags per bank, error 8 (CLIP)
   * - ``brk_ingest_desc``
     - Slot queue and its congestion flag, admission, descriptors, bank and
       channel-vector ownership
   * - ``brk_ingest_readout``
     - Lane means, bank read, window ROM (``brk_rom_window``), rounding
   * - ``brk_ingest_hop_incr``
     - Hop counter increment with the carry across a register
   * - ``brk_ingest``
     - Start register, per-hop sets, the hop-end registers and the
       ``hop_evt_*`` and ``hop_end_*`` outputs, the channel-vector hold in
       force and ``busy``

Timeline
--------

The windows are timed by one counter, the age of the current window slot W
since its base. The base is the cycle of the previous slot's accepted strobe,
or its expected time when it accepted none. The window of W opens at age
SP - TOL, and it closes at age SP + TOL + 1. Both edges are compared one cycle
ahead and held in registers, so the strobe decision needs no wide comparison.
A slot that resolves without an accepted strobe moves the base on by SP, so
later slots keep their expected times. SP and TOL come from the active set in
the cycle the window opens, before any load in that cycle. The first slot of
each hop therefore still uses the previous hop's spacing, and the second slot
uses the new one.

In one cycle the timeline can resolve up to four slots, always in slot
order: the acquiring slot (complete chirp or CUT_SHORT), W (MISSING, WRONG_TX,
OVERRUN or REANCHOR), W+1 (REANCHOR or OVERRUN) and W+2 (OVERRUN). W+1 and
W+2 resolve only in a cycle with a re-anchoring strobe, and W+2 only when a
closing window or a wrong-TX strobe has resolved W in that cycle. The sample
set of the cycle is handled first, then the window close, then the strobe.

The stray run is kept as the age and TX index of its last strobe and a
length that stops at 15. A wrong-TX strobe in W's window resolves W and then
joins the run as a stray strobe does. When it completes the run, the
re-anchoring falls on W+1 in the same cycle, with the same choice between
W+1 and W+2 as after a window close. In the large build the TX index of such
a strobe always matches W+1. In the small build it has TX index 1, which
never extends a run, so it can only start one.

Both ages are signed 23-bit counts that stop at 2^21. The latest window edge,
SP + TOL + 1, reaches 2^20 + 2^16 - 1 with the largest legal fields, so a
stopped stray age lies above every agreement edge and a run that has gone
stale never extends. A window held back (see Timeline holds) keeps its age
counting, and the checker asserts that the window age never reaches the
stop.

An accepted strobe takes bank 0 if it is free and bank 1 otherwise. A bank
freed by a CUT_SHORT in the same cycle counts as free. When neither bank is
free the slot becomes an OVERRUN gap, and the ramp's sample sets arrive with
no acquisition in progress, so each is counted as STRAY.

The clutter shift of a chirp is taken from the active set at its accepted
strobe. When that strobe falls in a load cycle, the shift is taken again in
the next cycle, so the chirp uses the set of its own hop.

Descriptors and admission
-------------------------

Resolved slots enter a 16-entry queue one cycle after they are resolved. The
head of the queue leaves as a descriptor on ``desc_valid`` one cycle after it
is issued. Every slot needs room in the clutter filter's descriptor FIFO,
which holds ``BRK_CLUT_DESC_DEPTH`` (8) descriptors. ``brk_ingest_desc``
counts each descriptor from its issue until the ``desc_done`` pulse that
returns it (``chirp_done_valid`` of ``brk_clutter``), and issues only while
the count is below 8. A gap is issued as soon as it reaches the head and
there is room. A complete chirp is issued only when it is admitted, which
needs room and all of the following in the same cycle:

* the read-out engine is idle,
* the chirp's TX has no channel-vector group in use. The flag is set at
  admission, together with the chirp's sample tag (hop number modulo 8 and
  sample index). It is cleared by a ``cv_release`` pulse whose
  ``cv_release_tag`` equals that tag, and a matching release in the
  admission cycle counts. In the large build the issue of a TX1 gap also
  clears the TX0 flag, for admissions from the next cycle, when the flag
  holds the tag of the gap's own sample.
* for the first chirp admitted in a hop, ``hp_bank_busy`` of the hop's parity
  is low.
* the channel-vector hold in force is low, or its hop equals the chirp's hop
  number modulo 8. The tracker holds the chirps of later hops in this way
  (``doc/track.rst``, Channel-vector hold). Its hold registers
  (``cv_hold``, ``cv_hold_hop``) take a hop end over one cycle after the
  event, so in the cycle of a hop-end event the unit forms the hold itself
  from its hop-end registers. The hold is then high when the hop has a
  complete sample and ``TRACK_EN`` set in its per-hop set, and it carries
  the ended hop. In every other cycle it is ``cv_hold`` with ``cv_hold_hop``.

A chirp that waits keeps its bank and holds back every later descriptor. A
slot that waits for room holds back the slots behind it in the same way, and
the queue limit then holds the windows (see Timeline holds). Below the
minimum spacing the slots that resolve while a chirp waits for its read-out
are mostly OVERRUN gaps, and without the count they would pile up in the
clutter filter behind the chirp in its clutter pass. At or above the minimum
spacing the count never passes two.

.. list-table::
   :header-rows: 1

   * - Event, cycle t0 is the chirp's N-th sample set
     - Cycle
   * - Slot record in the queue
     - t0 + 2
   * - Admission, when nothing holds the chirp back
     - t0 + 2
   * - ``desc_valid``, first bank read
     - t0 + 3
   * - ``rd_valid`` with ``rd_first`` (point 0 of frame 0)
     - t0 + 9
   * - ``rd_last``
     - t0 + 8 + 2N

The read-out start delay is therefore 9 cycles for a chirp that is admitted
at once, in both builds. A chirp admitted at cycle a starts its read-out at
a + 7. The 2N points follow without a break, and the bank is free again in
the cycle after its last read.

Timeline holds
--------------

Two counts hold the timeline back, with the limits of the specification
(Below the minimum spacing, Queue limit). While either is at its limit, no
new window opens and no re-anchoring takes place. A window that was already
open still takes a strobe or closes, and an acquisition in progress still
ends, so the timeline needs nothing from the rest of the block to resolve
them.

.. list-table::
   :header-rows: 1

   * - Count
     - Limit
     - Kept in
   * - Slots in the descriptor queue, with the records entering it
     - 8
     - ``brk_ingest_desc`` (``congested``)
   * - Slow-time samples resolved and not yet started in the beamformer
     - 5
     - ``brk_ingest_timeline``

The sample count adds the samples each cycle resolves (the resolved slots
with the last TX index) and subtracts each ``bf_sample_start`` pulse. The
samples resolved in cycle t are held in a register and added in cycle t + 1,
as the descriptor queue adds its entering records, so both counts come from
registers and stay off the strobe path. The hold itself is a register, set
from both counts of the next cycle. For this the descriptor queue adds the
records that the timeline resolves in the current cycle to its next level,
and the timeline forms its next sample count. The count is cleared only at a start
(see Start), because the samples resolved before a stop still pass through
the beamformer. The checker asserts that the descriptor queue never
holds more than 16 slots, that no more than eight samples wait for the
beamformer, that the hold register equals the decode of both counts and
that no window opens and no re-anchoring takes place while the timeline is
held.

Hop events and loads
--------------------

``cfg_load`` is high in the cycle the window of a hop's first slot opens, from
hop 1 on, or in the cycle of a re-anchoring strobe that resolves that slot
before its window opens. The per-hop set on ``hop_cfg`` is captured in the
next cycle and kept by hop parity until the hop's event.

``cfg_load`` loads the whole active set of the register file in the same
cycle, so it is formed from registers and the strobe ports alone: ``run``,
the hold register and a window arm, or for a re-anchoring load
``adc_ramp_start`` with the arm of its ``adc_tx_index``. The arms are set one
cycle ahead from the timeline's next state, without the hold, which is
applied in the load cycle. They use the re-anchoring length of the cycle in
which they are set. This is exact because the active set changes only in the
cycle after a load or while ``run`` is low, and no load can come in the
cycle after either. The checker asserts ``cfg_load`` and the load parity
against their decode from the state of the load cycle, and that the
re-anchoring length changes only after a load or while ``run`` is low. The start event
carries the run-start set and leaves the unit in the cycle after
``run_start``. The tracker takes ``run_start`` itself, so the track table is
still rebuilt in the start cycle.

The timeline's events and its reset follow ``run`` alone. A start comes only
while ``run`` is low, which the checker asserts, so ``run_start`` reaches no
output of the unit in the same cycle and stays off ``cfg_load``.

The timeline resolves the hop's last slot in T_end. For a complete last
chirp this is the cycle of its N-th sample set, so the hop end is derived
from ``adc_valid``, ``adc_ramp_start`` and ``adc_tx_index`` through a few
gates after registered state. The unit registers the hop end with its hop
number, its per-hop set and the complete-sample flag. The registers drive
``hop_evt_*`` and ``hop_end_*`` in T_end + 1, and the flag goes only on
``hop_end_complete``. No logic of another unit then lies between the ADC
ports, or ``run_start``, and a register behind a hop event. The hop number,
flag and set registers load in every cycle and count only with the valid
flag, which keeps the hop end off their load enables.

The complete-sample flag is high when any slow-time sample of the hop is
complete. The timeline keeps a flag of the samples resolved so far in the
hop and ORs in those resolved in the hop-end cycle. A stop clears it.

Errors 0 to 7 pulse one cycle after their event, and CLIP two cycles after
the chirp's last sample set.

Start
-----

``run_start`` goes straight only into the start event registers and a
start register of the unit. The start event leaves the unit in the cycle
after ``run_start`` with hop 0 and the run-start set. Everything else that a
start clears or loads takes the start register and changes one cycle later:
the descriptor queue pointers and count, the slot position of the next
descriptor, the channel-vector groups, the count of samples waiting for the
beamformer and hop 0's copy of the per-hop set. This is exact because a
start comes only while ``run`` is low and the whole pipeline is idle. The
queue is then empty and no slot resolves in the start cycle, so none enters
the queue or issues in the next cycle. The idle beamformer sends no
``bf_sample_start`` then, and the timeline is not yet anchored, so a hold
cannot act. The active set keeps its value through the start cycle and no
load comes in the next one. The checker asserts the empty queue, the
missing records and the missing ``bf_sample_start`` in the cycle after
every start.

The hop number, flag and set registers of the hop events take the start
values by ``run`` rather than by ``run_start``. ``run`` is low at every start
and high at every hop end, and the registers count only with the valid
flag.

Run stop
--------

When ``run`` falls, the acquisition in progress is dropped and its bank is
aborted in the first stopped cycle, and the timeline state is cleared. The
slot queue is not cleared. It keeps issuing the slots resolved before the
stop, so a chirp that completed in the last running cycle is still read out.
This matters for the last chirp of a hop. Its hop-end event has already been
sent to the event unit, which would otherwise wait for the hop's feature sets
for good. ``busy`` stays high while any bank is in use, a read-out is in its
pipeline or a slot waits for its descriptor. It is also high in the cycle of
a hop-end event that the tracker takes up (complete sample and ``TRACK_EN``
set), from a flag registered with the hop-end registers, so that the
tracker's own ``busy`` needs no look-ahead on the event. The record of the
hop's last slot keeps ``busy`` high in that cycle anyway, so the flag moves
no cycle of ``busy``.

Verification
------------

``make test-ingest_small`` and ``make test-ingest_large`` run the unit
testbench, ``dv/unit/ingest/tb_ingest.sv``, with the bound checker
``rtl/brk_ingest_checker.sv``. It drives ramps at a spacing of 2N + 128
cycles with a tolerance of 16 and one sample set a cycle. A stub pulses
``cv_release`` 20 cycles after each chirp's last read-out point, tagged with
that chirp's sample, one release a cycle. A second stub pulses
``bf_sample_start`` 8 cycles after the descriptor of each sample's last ramp,
one a cycle, unless a scenario holds it. A third stub returns every
descriptor on ``desc_done`` in order, a gap 2 cycles and a chirp 4N + 40
cycles after its ``desc_valid``, one a cycle, unless a scenario holds the
returns. The scenarios are:

* nominal hops with strobe jitter, clipped lanes, a held hop-power bank and
  held channel vectors (``cv_hold``), checking ``cfg_load`` and T_end
  cycles and the read-out start delay,
* a missing, an early, a wrong-TX and a cut-short strobe, a front end that
  stops mid-ramp, a strobe in the cycle of the N-th sample set and a missing
  last slot of a hop (in the large build each of these also leaves a pair
  with one gap),
* overrun while ``cv_release`` is held,
* re-anchoring after the front end restarts its sequence half a spacing off,
* a cut-short acquisition whose bank is reused by the strobe that cuts it,
* a run stopped in the middle of a ramp,
* stray strobes one cycle inside and outside each agreement edge,
* a TX sequence restarted on the ramp grid after a missing slot, re-acquired
  on its third strobe, and one restarted so that the re-anchoring falls on
  the first slot of the next hop and loads its set (large build),
* a wrong-TX strobe at the far edge of its window that starts a run, which
  the next stray strobe completes,
* five samples held back from the beamformer stub, so that the next window
  opens and closes in the cycles after the first start,
* returns held until eight descriptors are held, so that two chirps wait for
  room and the gaps behind them fill the queue up to its limit (eight slots
  in the large build, five samples in the small build), then let go one or
  two at a time, each letting exactly one slot go in the cycle after it and
  one more window open and close, and at last all at once,
* a run stopped while two chirps wait for room, with ``busy`` high until the
  returns go and both chirps read out after them,
* a spacing of 0xFFFFF with a tolerance of 2, whose second window closes past
  2^20 cycles.

Every descriptor is checked against the expected cause of its slot, and
every read-out point is checked against the mean and window computed in the
testbench from the specification's formulas. Every descriptor of every
scenario is also checked against the room rule of the specification, from
the ``desc_valid`` and ``desc_done`` cycles. The checker asserts read-out
contiguity, descriptor order and one descriptor for every resolved slot, and
it covers a slot that waits for room in the clutter filter
(``c_desc_room_wait``).
