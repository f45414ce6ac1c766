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
       records, hop-end event, ``cfg_load``, errors 0 to 7
   * - ``brk_ingest_acq``
     - Input register, the two chirp banks (``brk_ram_1p``, N x 48), lane
       sums and clip flags per bank, error 8 (CLIP)
   * - ``brk_ingest_desc``
     - Slot queue, admission, descriptors, bank and channel-vector ownership
   * - ``brk_ingest_readout``
     - Lane means, bank read, window ROM (``brk_rom_window``), rounding
   * - ``brk_ingest_hop_incr``
     - Hop counter increment with the carry across a register
   * - ``brk_ingest``
     - Per-hop sets, the hop-end registers and the ``hop_evt_*`` and
       ``hop_end_*`` outputs

Timeline
--------

The timeline keeps one counter, the age of the current window slot W since
its base. The base is the cycle of the previous slot's accepted strobe, or
its expected time when it accepted none. The window of W opens at age
SP - TOL, and it closes at age SP + TOL + 1. Both edges are compared one
cycle ahead and held in registers, so the strobe decision needs no wide
comparison. A slot that resolves without an accepted strobe moves the base
on by SP, so later slots keep their expected times. SP and TOL come from the
active set in the cycle the window opens, before any load in that cycle.
The first slot of each hop therefore still uses the previous hop's spacing,
and the second slot uses the new one.

The age is a signed 23-bit count that stops at 2^21. A window can close as
late as age SP + TOL + 1, which reaches 2^20 + 2^16 - 1 with the largest
legal fields, so every window closes at its own edge. The age of the stray
run has the same width and stops at the same value, above every agreement
edge, so a run that has gone stale never extends. The checker asserts that
the window age never reaches the stop.

In one cycle the timeline can resolve up to four slots, always in slot
order: the acquiring slot (complete chirp or CUT_SHORT), W (MISSING, WRONG_TX,
OVERRUN or REANCHOR), and W+1 and W+2 when a closing window and a re-anchoring
strobe meet. The sample set of the cycle is handled first, then the window
close, then the strobe.

A strobe in W's window with the wrong TX index makes W a WRONG_TX gap and is
then handled as a stray strobe for the run, without EARLY. When it completes
the run, the re-anchoring falls on W+1 in the same cycle, with the same
choice between W+1 and W+2 as after a window close. In the large build the
TX index of such a strobe always matches W+1. In the small build it has TX
index 1, which never extends a run, so it can only start one. Only one run
is kept, with the cycle and TX index of its last strobe.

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
is issued. A gap is issued as soon as it reaches the head. A complete chirp
is issued only when it is admitted, which needs all of the following in the
same cycle:

* the read-out engine is idle,
* the chirp's TX has no channel-vector group in use. The flag is set at
  admission, together with the chirp's sample tag (hop number modulo 8 and
  sample index), and is cleared only by a ``cv_release`` pulse whose
  ``cv_release_tag`` equals that tag. A matching release in the admission
  cycle counts.
* for the first chirp admitted in a hop, ``hp_bank_busy`` of the hop's parity
  is low.
* ``cv_hold`` is low, or ``cv_hold_hop`` equals the chirp's hop number modulo
  8. The tracker holds the chirps of later hops in this way while its reads
  of a closed hop's channel vectors are not yet bounded.

A chirp that waits keeps its bank and holds back every later descriptor.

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

Two counts hold the timeline back. While either is at its limit, no new
window opens and no re-anchoring takes place. A window that was already open
still takes a strobe or closes, and an acquisition in progress still ends,
so the timeline needs nothing from the rest of the block to resolve them.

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
registers and stay off the strobe path. From the last cycle that is not
held, at most four consecutive slots resolve: the acquiring slot, W and, with
a closing window and a re-anchoring strobe, W+1 and W+2. That is four
samples in the small build and two in the large build, so at most eight
samples wait and the beamformer's eight-entry queue never receives a push
while full. The checkers assert both bounds.

Neither count reaches its limit at or above the minimum ramp spacing. Below
it, the slots that a hold delays end as MISSING gaps and the strobes in them
are EARLY.

Hop events and loads
--------------------

``cfg_load`` is high in the cycle the window of a hop's first slot opens,
from hop 1 on. The per-hop set on ``hop_cfg`` is captured in the next cycle
and kept by hop parity until the hop's event. The start event carries the
run-start set and leaves the unit in the cycle after ``run_start``. The
tracker takes ``run_start`` itself, so the track table is still rebuilt in
the start cycle.

The timeline resolves the hop's last slot in T_end. For a complete last
chirp this is the cycle of its N-th sample set, so the hop end is derived
from ``adc_valid``, ``adc_ramp_start`` and ``adc_tx_index`` through a few
gates after registered state. The unit registers the hop end, its hop
number, its per-hop set and the complete-sample flag, and drives them on
``hop_end_*`` and on ``hop_evt_*`` in T_end + 1. No logic of another unit
then lies between the ADC ports, or ``run_start``, and a register behind a
hop event. The complete-sample flag is
high when any slow-time sample of the hop is complete. The timeline keeps a
flag of the samples resolved so far in the hop and ORs in those resolved in
the hop-end cycle.

Errors 0 to 7 pulse one cycle after their event, and CLIP two cycles after
the chirp's last sample set.

Run stop
--------

When ``run`` falls, the acquisition in progress is dropped and its bank is
aborted in the first stopped cycle, and the timeline state is cleared. The
slot queue is not cleared. It keeps issuing the slots resolved before the
stop, so a chirp that completed in the last running cycle is still read out.
This matters for the last chirp of a hop: its hop-end event has already
reached the event unit, which would otherwise wait for the hop's feature sets
for good. ``busy`` stays high while any bank is in use, a read-out is in its
pipeline or a slot waits for its descriptor.

Verification
------------

``make test-ingest_small`` and ``make test-ingest_large`` run the unit
testbench, ``dv/unit/ingest/tb_ingest.sv``, with the bound checker
``rtl/brk_ingest_checker.sv``. It drives ramps at a spacing of 2N + 128
cycles with a tolerance of 16 and one sample set a cycle. A stub pulses
``cv_release`` 20 cycles after each chirp's last read-out point, tagged with
that chirp's sample, one release a cycle. A second stub pulses
``bf_sample_start`` 8 cycles after the descriptor of each sample's last ramp,
one a cycle, unless a scenario holds it. The scenarios are:

* nominal hops with strobe jitter, clipped lanes and a held hop-power bank,
  checking ``cfg_load`` and T_end cycles and the read-out start delay,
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
* a spacing of 0xFFFFF with a tolerance of 2, whose second window closes past
  2^20 cycles.

Every descriptor is checked against the expected cause of its slot, and
every read-out point is checked against the mean and window computed in the
testbench from the specification's formulas. The checker asserts read-out
contiguity, descriptor order and one descriptor for every resolved slot.
