Bracken-RSP interface specification
===================================

Bracken-RSP turns the four ADC lanes of a 60 GHz FMCW front end into
per-occupant micro-Doppler spectrogram columns and fall decisions. Every chirp
is windowed, range-transformed and clutter-filtered. Every slow-time sample,
each track slot receives one beamformed complex sample in its 128-deep ring.
Every hop of 16 slow-time samples, each slot gets a 128-point spectrogram
column, a feature set and a decision, and the records of the hop leave a fixed
number of cycles after its last ADC sample.

This document specifies everything that can be seen at the ports: the
parameters, the ports, the registers, the chirp timeline, every number format
and rounding point, the output streams and the timing. It is written so that a
bit-exact model and a testbench can be built from it without reading the RTL.


Builds
------

The top module ``brk_rsp`` has three parameters. Exactly two sets are legal.
Any other set stops elaboration in simulation, lint and synthesis with an
error that names the module ``brk_rsp_build_must_be_2tx_512_8slots_or_1tx_256_2slots``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large build
     - Small build
   * - ``NUM_TX``, ``SAMPLES_PER_RAMP`` (N), ``NUM_SLOTS`` (S)
     - 2, 512, 8
     - 1, 256, 2
   * - Virtual channels C = 4 x NUM_TX
     - 8
     - 4
   * - Range bins B = N / 2, 3.75 cm each
     - 256 (9.6 m)
     - 128 (4.8 m)
   * - Ramps per slow-time sample
     - 2 (TX0 then TX1, 100 us apart)
     - 1 (200 us)
   * - Ramps per hop R = 16 x NUM_TX
     - 32
     - 16
   * - Angle bins (C-point angle FFT)
     - 8, signed -4 to 3
     - 4, signed -2 to 1

Slow time is 5 kHz per channel in both builds. A spectrogram column has 128
Doppler bins of 0.1 m/s, spanning -6.4 to +6.3 m/s, and covers 25.6 ms. A hop
is 16 slow-time samples (3.2 ms).


Ports
-----

There is one clock and one synchronous active-low reset. Every port is
synchronous to the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 600 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``adc_valid``
     - in
     - 1
     - A sample set is on ``adc_data`` in this cycle
   * - ``adc_data``
     - in
     - 48
     - Four 12-bit two's complement lanes, lane i in bits 12i+11 to 12i
   * - ``adc_ramp_start``
     - in
     - 1
     - Ramp-start strobe, high for one cycle before the ramp's first sample
   * - ``adc_tx_index``
     - in
     - 1
     - TX of the ramp, sampled with ``adc_ramp_start``
   * - ``s_apb_paddr``
     - in
     - 12
     - APB4 byte address; bits 1:0 are ignored
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Byte strobes; a byte whose strobe is low is not written
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid in the access phase
   * - ``s_apb_pready``
     - out
     - 1
     - High in every access phase outside reset (no wait states)
   * - ``s_apb_pslverr``
     - out
     - 1
     - High in the access phase of an access to an unmapped address
   * - ``m_axis_evt_tvalid``, ``m_axis_evt_tready``, ``m_axis_evt_tlast``
     - out, in, out
     - 1 each
     - Event record stream
   * - ``m_axis_evt_tdata``
     - out
     - 64
     - Record beat
   * - ``m_axis_spec_tvalid``, ``m_axis_spec_tready``, ``m_axis_spec_tlast``
     - out, in, out
     - 1 each
     - Spectrogram column stream
   * - ``m_axis_spec_tdata``
     - out
     - 32
     - Column beat
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

The ADC lanes have no ready. The output streams follow AXI4-Stream: a beat
transfers in a cycle with ``tvalid`` and ``tready`` both high, and ``tvalid``,
``tdata`` and ``tlast`` hold while ``tvalid`` is high and ``tready`` is low.


Reset
-----

The block has one clock domain, so ``rst_n`` is its only reset. In every cycle
in which ``rst_n`` is low, ``s_apb_pready``, ``m_axis_evt_tvalid``,
``m_axis_spec_tvalid`` and ``irq`` are low, the ADC lanes are ignored and no
APB access completes. Every register returns to its reset value, every
counter, status bit and FIFO is cleared, and the run is stopped. RAM contents
are not reset and are never read before they are written.

An APB access whose setup phase is in the first cycle after ``rst_n`` rises
completes normally in the next cycle. The ADC lanes are ignored until the run
is enabled.

Because an APB4 requester holds a transfer until ``s_apb_pready`` is high, a
transfer under way when ``rst_n`` falls is held through the reset and its
access phase completes in the first cycle after ``rst_n`` rises. An access
phase in cycle a completes normally only when its setup phase is in cycle
a - 1 with ``rst_n`` high. Any other access phase, such as one held through a
reset, completes with ``s_apb_pslverr`` high and ``s_apb_prdata`` 0, at any
address, and a write there has no effect (a held write of 1 to ``CTRL`` starts
no run).


Registers
---------

Registers are 32 bits wide at word addresses. Reserved bits read as zero and
ignore writes. Every access completes without wait states. An access to an
address not listed below completes with ``s_apb_pslverr`` high, returns zero
on a read and changes nothing. A write to a read-only register completes
without error and changes nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Shadowed
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - no
     - 0x42524B52
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - no
     - per build
     - [7:0] NUM_TX, [15:8] NUM_SLOTS, [31:16] SAMPLES_PER_RAMP
   * - 0x008
     - ``VERSION``
     - RO
     - no
     - 0x00010000
     - Register map version
   * - 0x010
     - ``CTRL``
     - RW
     - no
     - 0
     - [0] ENABLE
   * - 0x014
     - ``STATUS``
     - RO
     - no
     - 0
     - [0] RUNNING, [1] BUSY, [2] ANCHORED, [3] START_PENDING
   * - 0x018
     - ``HOP``
     - RO
     - no
     - 0
     - Hop number of the oldest ramp slot not resolved before cycle c - 1,
       for a read whose setup phase is in cycle c (the slot in acquisition,
       else the slot whose window is awaited)
   * - 0x01C
     - ``LAST_HOP``
     - RO
     - no
     - 0
     - Hop number of the most recently released records
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - no
     - 0
     - [0] HOP_DONE, [1] ALARM, [2] CANDIDATE, [3] ERROR
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - no
     - 0
     - [3:0] enables for the bits of ``IRQ_STATUS``
   * - 0x028
     - ``ERR_STATUS``
     - W1C
     - no
     - 0
     - [11:0] sticky error bits, listed under Status and errors
   * - 0x02C
     - ``ALARM_SLOTS``
     - RO
     - no
     - 0
     - [S-1:0] slot i is in the alarm state (update cycles under Events)
   * - 0x040 + 4e
     - ``ERR_COUNT[e]``, e = 0 to 11
     - RO
     - no
     - 0
     - [15:0] saturating count of error class e
   * - 0x100
     - ``RAMP_SPACING``
     - RW
     - yes
     - 60000 (large), 120000 (small)
     - [19:0] ramp spacing in cycles
   * - 0x104
     - ``RAMP_TOL``
     - RW
     - yes
     - 64
     - [15:0] strobe tolerance in cycles
   * - 0x108
     - ``REANCHOR``
     - RW
     - yes
     - 3
     - [3:0] agreeing strobes needed to re-anchor, 2 to 15
   * - 0x10C
     - ``CLUTTER``
     - RW
     - yes
     - 5
     - [3:0] background shift s, 4 to 10 (alpha = 2^-s)
   * - 0x110
     - ``TRACK``
     - RW
     - yes
     - 0x88340
     - [0] TRACK_EN, [7:4] MAX_DET (1 to 8), [11:8] BIRTH (1 to 15),
       [15:12] DEATH (1 to 15), [19:16] DEFAULT_SPAN (1 to 8)
   * - 0x114
     - ``CFAR``
     - RW
     - yes
     - 0x6082
     - [3:0] GUARD (0 to 7), [7:4] TRAIN (1 to 15), [15:8] SCALE (unsigned,
       4 fractional bits)
   * - 0x118
     - ``GATE``
     - RW
     - yes
     - 0x10C
     - [7:0] range gate in bins, [11:8] angle gate in bins
   * - 0x11C
     - ``BAND``
     - RW
     - yes
     - 0xF0C008F8
     - [7:0] band 0 low, [15:8] band 0 high, [23:16] band 1 low, [31:24]
       band 1 high; signed velocity bins
   * - 0x120
     - ``FLOOR``
     - RW
     - yes
     - 0x7000
     - [15:0] energy floor, an energy code
   * - 0x124
     - ``MOTION``
     - RW
     - yes
     - 0x6E007000
     - [15:0] MOTION_ON, [31:16] MOTION_OFF; energy codes
   * - 0x128
     - ``STILL``
     - RW
     - yes
     - 0x70006C00
     - [15:0] STILL_ENTER, [31:16] STILL_EXIT; energy codes
   * - 0x12C
     - ``FALL``
     - RW
     - yes
     - 0x0096000F
     - [6:0] FALL_SWING in bins, [27:16] CAND_TIMEOUT in hops
   * - 0x130
     - ``STILL_HOPS``
     - RW
     - yes
     - 3125
     - [11:0] hops of stillness before an alarm
   * - 0x134
     - ``GAP_LIMIT``
     - RW
     - yes
     - 16
     - [7:0] most gap samples a valid column may hold
   * - 0x138
     - ``DETECT``
     - RW
     - yes
     - 0x4304
     - [7:0] MIN_RANGE, first range bin that CFAR may detect; [11:8] PEAK
       (1 to 7), peak half-width in bins; [15:12] SECOND, second-angle
       ratio in sixteenths (0 turns the second angle off)
   * - 0x200 + 4s
     - ``SLOT_CFG[s]``
     - RW
     - yes
     - 0x40000
     - [0] MANUAL, [15:8] RANGE_START, [19:16] SPAN (1 to 8),
       [27:24] ANGLE (signed)
   * - 0x300 + 4s
     - ``SLOT_STATE[s]``
     - RO
     - no
     - 0
     - [0] LIVE, [1] MANUAL, [2] HELD, [6:4] event state, [15:8] generation,
       [23:16] range start, [27:24] angle, [31:28] span (update cycles under
       Events)

``SLOT_CFG`` and ``SLOT_STATE`` exist for s below S; the addresses of the
other slots are unmapped.

The reset values of the clutter, tracker, floor, motion, stillness and fall
registers form one operating point for the detection target, so you only need
to set ``TRACK_EN`` and ``CTRL.ENABLE``. They were chosen on the tuning
scenario set of the top-level verification (``make detect-tune``), run through
the model with the real hop timing and the stillness time of 3,125 hops.
``FLOOR`` equals ``MOTION_ON``, so only columns with the energy of motion
enter the swing history. In the tuning runs, weaker columns taken while a
walker entered the edge of a slot's beam had 10% envelopes of down to -22
bins. ``STILL_ENTER`` lies above the energy that the breathing of a person
lying still leaves after the clutter filter, and ``MOTION_ON`` below that of
walking. ``FALL_SWING`` of 15 bins (1.5 m/s) separates most falls from
walking. ``CAND_TIMEOUT`` of 150 hops (0.48 s) returns a candidate to MOTION
when its energy stays above ``STILL_ENTER``, because a faller's energy drops
soon after the recession, while a walker can stay in the held slot's beam for
longer. ``DEFAULT_SPAN`` of 8 bins and a range gate of 12 bins cover one body,
so the parts of one body seldom claim slots of their own. Their figures are
given in the README under Measured results.

Field limits
~~~~~~~~~~~~

A value written outside a field's stated range is stored as the nearest legal
value, and a read returns the stored value. This applies to REANCHOR, CLUTTER,
MAX_DET, BIRTH, DEATH, DEFAULT_SPAN, GUARD, TRAIN, PEAK, SPAN and ANGLE (ANGLE
is clamped to -C/2 to C/2-1). RAMP_TOL must be below RAMP_SPACING / 2 minus N
times the sample interval, and the interval between consecutive strobes must
be at least the minimum spacing given under Timing. Outside these limits the
block keeps running and keeps its outputs well formed, but data may be lost
and the LATE bit may be set.

Shadow and active sets
~~~~~~~~~~~~~~~~~~~~~~

Every register marked shadowed has a shadow copy, which APB writes and reads,
and an active copy, which the block uses. The active set is loaded from the
shadow set in two cases:

* when the run starts (the cycle ``STATUS.RUNNING`` rises), and
* when the timeline opens the window of the first ramp slot of a hop (hop 1
  onward), or, if re-anchoring resolves that slot before its window opens, in
  the cycle of the re-anchoring strobe.

An APB write whose access phase completes in a load cycle is not part of that
load. It joins the next one.

Each hop uses exactly one set, the set loaded for it: the run-start load for
hop 0 and the load at the opening of its first slot for every later hop. All
per-chirp parameters of a ramp (the clutter shift) and all per-hop parameters
of a hop (tracker, features, events, manual slots and the gap limit) come from
that set, whenever the work is done. A threshold rewritten in the middle of
hop h therefore takes effect from hop h+1 in every unit, at any ramp spacing.
The ramp spacing and tolerance are used as described under Chirp timeline.

Manual slot settings of hop h take effect at the track-table swap of hop h+1,
and those loaded at the run start take effect for hop 0.

Access timing
~~~~~~~~~~~~~

A write takes effect at the end of its access-phase cycle. A read returns the
value that a register holds in its setup-phase cycle, so a read whose setup
phase follows the access phase of a write returns the written value. In
``STATUS``, RUNNING and START_PENDING are the exception (see Run control).

Status bits and counters
~~~~~~~~~~~~~~~~~~~~~~~~

Every event that sets a bit of ``ERR_STATUS`` or ``IRQ_STATUS`` has a set
cycle U, which Status and errors gives for each bit relative to its cause at
the ports. The bit is set at the end of cycle U, so a read whose setup phase
is in cycle U + 1 or later returns it. An error is counted in ``ERR_COUNT`` at
the end of the same cycle.

Writing 1 to a bit of ``ERR_STATUS`` clears the bit and its ``ERR_COUNT``,
and writing 1 to a bit of ``IRQ_STATUS`` clears that bit. A W1C write whose
access phase is in cycle w clears the events whose set cycle is below w. An
event with a set cycle of w or later is kept, so its bit stays set or is set
again, and a counter cleared by the write counts it from 0. A W1C write in the
set cycle of an error therefore leaves the bit set and the counter at 1.

An error class can have at most one error in a cycle, because a cycle handles at
most one strobe, one sample set, one window close, one end of an acquisition,
one completed slow-time sample, one release, one record entry and one column
entry. A counter therefore adds 1 for every error and stays at 65535 once it
gets there. One cause can count in several classes, as a re-anchoring strobe
counts as EARLY and REANCHOR. Only EVT_DROP can have two errors in one cycle,
a record dropped at its entry and a hop dropped for lack of a pending-hop
entry (see Below the minimum spacing). The hop's error then has a set cycle
one later, so both are counted.


Run control
-----------

Writing 1 to ``CTRL.ENABLE`` requests a run. The run starts in the first cycle
in which the request is present and ``STATUS.BUSY`` is low; until then
``STATUS.START_PENDING`` is high. When the run starts, the active set loads,
the hop number returns to 0, the timeline waits for its anchor, every clutter
background is marked for seeding, every ring fill count, centroid, feature
history and event state is cleared, and the track table is rebuilt from the
manual slot settings with every generation number advanced.

A ``STATUS`` read returns RUNNING and START_PENDING as they stand in its
access-phase cycle. A read whose access phase is the start cycle therefore
returns RUNNING high and START_PENDING low, and the next read already sees
every effect of the start. BUSY and ANCHORED are those of the setup-phase
cycle, as for every other register.

ANCHORED rises at the end of the cycle of the anchoring strobe, so a read
whose setup phase is in the next cycle or later returns it high. It is low in
every read that returns RUNNING low, so it reads 0 from the first read after a
stop, and after a start it stays low until a new strobe anchors the timeline.
``HOP`` also reads 0 while the run is stopped. ``LAST_HOP`` keeps its value
across a stop and a start, until the next release or a reset.

Writing 0 to ``CTRL.ENABLE`` stops the run in the next cycle. Acquisition
stops at once, and a ramp in acquisition is dropped. Every slot resolved
before the stop is still read out and processed to the end, but no hop-end
event follows, so no records are released for the unfinished hop. Records of
a hop that ended before the stop, even in the last cycle of the run, are
still released at their release time. ``STATUS.BUSY`` stays high until every
unit is idle. Records and columns already in the output FIFOs stay there.

``STATUS.BUSY`` is high while any chirp, slow-time sample, column or decision
of the block is in progress, including records waiting for their release
time, and is low otherwise. It does not depend on the output FIFOs. During a
run it follows that work within three cycles of each change, and only its
fall after a stop is exact.

Busy after a stop
~~~~~~~~~~~~~~~~~

Let the write that stops the run have its access phase in cycle w. BUSY is
high until the work queued at the stop has ended, and it falls in the last of
these cycles:

* w + 2, if an acquisition was in progress in cycle w, counting one whose
  accepted strobe is in cycle w,
* d + 1 for every gap slot and d + 10 for every complete chirp resolved in
  cycle w or earlier, where d is the cycle in which the slot reaches the
  beamformer (d + 10 is a + 4N + K_CLUT + 9 for a chirp admitted in cycle a),
* v(m) + 2 for every slow-time sample m whose last ramp was resolved in cycle w
  or earlier,
* Y(h) for every hop with a tracker run,
* X(h) + 4S + 2 for every hop whose hop-end event is in cycle w or earlier, or
  F(h) for such a hop that found no free pending-hop entry.

The quantities d, a, v, F, Y and X are those given under Below the minimum
spacing, and they follow the same rules after the stop. BUSY then stays low
until the next start. A read whose setup phase is in the cycle in which BUSY
falls or later returns it low.

At or above the minimum spacing, none of these cycles lies more than
L_DEC + 4S - 1 cycles after w: 5,151 cycles in the large build and 2,439 in
the small build. A stop in the cycle of a hop-end event reaches this worst
case, because the release of that hop is then the last of them. Below the
minimum spacing, the slots, samples and hops that wait at the stop can make
BUSY fall later, by as much as they are late.


Chirp timeline
--------------

The timeline assigns every ramp to a ramp slot. Slot k belongs to hop
floor(k / R) and slow-time sample floor(k / NUM_TX), and uses TX k mod NUM_TX.
Within a hop the slow-time sample index runs from 0 to 15. The ring index of
a slow-time sample is its sample number (16 x hop + sample) modulo 128.

Let SP and TOL be the ramp spacing and tolerance of the active set. The
expected time of slot 0 is the cycle of the anchoring strobe. For k of 1 or
more, the expected time E(k) is the cycle of slot k-1's accepted strobe plus
SP if slot k-1 accepted one, and E(k-1) + SP otherwise. The window of slot k
runs from cycle E(k) - TOL to cycle E(k) + TOL inclusive. E(k) and the window
edges are fixed when the window opens, from the set in force before any load
in that cycle.

Anchoring
~~~~~~~~~

After the run starts, the timeline is unanchored. The first strobe with TX
index 0 anchors it: the strobe is accepted as slot 0 and ``STATUS.ANCHORED``
rises. Strobes with TX index 1 and sample sets before the anchor are ignored
and counted nowhere.

Strobes and slots
~~~~~~~~~~~~~~~~~

Each strobe is handled in its own cycle as follows.

#. Any acquisition in progress ends. Its slot becomes a gap (CUT_SHORT).
#. If the strobe lies in the window of the oldest unresolved slot k, and slot
   k has not yet seen a strobe, then with TX index k mod NUM_TX the strobe is
   accepted and acquisition of slot k begins. With another TX index slot k
   becomes a gap (WRONG_TX), no acquisition begins, and the strobe then takes
   part in re-anchoring as a stray strobe does. It is not counted as EARLY.
#. Otherwise the strobe is stray (EARLY) and takes part in re-anchoring.

A slot whose window closes (the cycle after E(k) + TOL) without a strobe
becomes a gap (MISSING) in that cycle.

An acquisition takes the first N sample sets after the strobe cycle. It ends
as a complete chirp in the cycle of its N-th sample set. It is cut short, and
its slot becomes a gap (CUT_SHORT), by any strobe and by the closing of the
window of the next slot, whichever comes first. A front end that stops in the
middle of a ramp therefore never stalls the timeline.

Acquisition needs one of the two chirp banks. A bank is busy from the cycle
after the strobe that starts its acquisition until the cycle of the chirp's
last bank read (see Below the minimum spacing). The bank of an acquisition that
is cut short is free from the cycle of the cut. An accepted strobe takes bank 0
if it is free and bank 1 otherwise. If no bank is free, the slot becomes a gap
(OVERRUN). The strobe still re-centres the
timeline, no acquisition begins, and the ramp's sample sets are discarded and
counted as STRAY.

A sample set that arrives while the timeline is anchored and no acquisition
is in progress is discarded and counted as STRAY. In a cycle with both a
strobe and a sample set, the sample set is taken first, by the acquisition in
progress (which it may complete) or as STRAY, and the strobe is handled after
it. A sample set is therefore never part of the ramp whose strobe shares its
cycle.

Re-anchoring
~~~~~~~~~~~~

Stray strobes and wrong-TX strobes (those that made their slot a WRONG_TX
gap) that follow each other at the ramp spacing form a run. Such a strobe at
cycle u with TX index x extends the run whose last strobe was at cycle u' with
TX index x' when abs(u - (u' + SP)) <= TOL and x = (x' + 1) mod NUM_TX. Only the
latest run is kept. A stray or wrong-TX strobe that does not extend it starts
a new run of length 1 in its place, and an accepted strobe ends the run.

When a run reaches the length given by ``REANCHOR``, the timeline re-anchors
on its last strobe. The re-anchoring applies to the oldest unresolved slot k
after the strobe's own WRONG_TX gap, if it made one, so for a wrong-TX strobe
in the window of slot j it is slot j+1. If the TX index of slot k matches,
slot k accepts the strobe; otherwise slot k becomes a gap (REANCHOR) and slot
k+1 accepts it. Expected times then follow from this strobe. A stray
re-anchoring strobe counts as EARLY as well as REANCHOR, and a wrong-TX one
as WRONG_TX and REANCHOR. No re-anchoring takes place in a cycle in which
the queue limit holds (see Below the minimum spacing).

Slots skipped while the front end was off the timeline were already gaps
(MISSING or WRONG_TX), so later chirps keep their slow-time positions. A front
end that restarts its TX sequence on the ramp grid, so that every strobe
comes in a window with the other TX index, is therefore re-acquired on the
REANCHOR-th strobe of its new sequence. Each of these strobes leaves a
WRONG_TX gap in the slot whose window it fell in, and the next slot accepts
the last of them. Strobes in the cycle in which the run starts are ignored.

Gaps
~~~~

A gap keeps its slot. It writes nothing to the chirp path, the backgrounds,
the channel vectors or the hop power. A slow-time sample is a gap if any of
its ramps is a gap; in the large build a sample with exactly one gap ramp also
counts as PAIR_GAP. For a gap sample every slot's ring receives a zero sample
with its gap flag set. A hop with no complete slow-time sample receives no
tracker update. A hop with at least one is tracked whether or not its last
sample is a gap.

The hop-end event of hop h is the cycle in which the last slot of hop h is
resolved: the cycle of its N-th sample set for a complete chirp, or the cycle
in which it became a gap. Its time is written T_end(h).


Signal processing
-----------------

This section fixes every scaling and rounding of the data path. Arithmetic is
exact on integers unless a rounding is named. Two rounding functions are
used, for an integer v and a shift k of 1 or more:

* RNE(v, k), convergent rounding of v / 2^k: q = floor(v / 2^k) and
  r = v - q 2^k; the result is q + 1 if r > 2^(k-1), or if r = 2^(k-1) and q
  is odd, and q otherwise.
* SAT(v, w), saturation of v to the w-bit two's complement range.

Complex values are pairs of integers, and products of complex values are
formed exactly before any rounding.

Constant tables
~~~~~~~~~~~~~~~

Every table is a constant of the RTL computed from these formulas, where
round() rounds half away from zero (no value of these tables lies on a tie):

* Range window, n = 0 to N-1: W(n) = round(32768 sin^2(pi n / N)), unsigned.
* Column window, n = 0 to 127, in floating form: G(0) = 0 and z(0) = 0, and
  for n from 1 to 127, z(n) is the smallest integer of 0 or more for which
  G(n) = round(2^(15 + z(n)) sin^2(pi n / 128)) is at least 32768. Every
  G(n) of n above 0 then lies from 32768 to 65535, z(n) lies from 0 to 11,
  and G(n) 2^-(15 + z(n)) is SciPy's periodic Hann window to 16 significant
  bits.
* FFT twiddles for size M: T_M(m) = round(16384 cos(2 pi m / M)) +
  j round(-16384 sin(2 pi m / M)).
* Steering weights, angle bin a from -C/2 to C/2-1 and channel n:
  A(a, n) = round(16384 cos(phi)) + j round(16384 sin(phi)) with
  phi = -2 pi a (n - (C - 1)/2) / C. The phase reference is the array
  centre, so a change of angle bin does not step the phase of a still
  target.
* TX1 correction for velocity bin v from -64 to 63:
  K(v) = round(16384 cos(2 pi v / 256)) + j round(16384 sin(2 pi v / 256)).

Ingest
~~~~~~

For each lane l of a complete chirp with samples s(n), n = 0 to N-1:

* The clip flag of lane l is set if any s(n) equals -2048 or 2047.
* The mean is mu = RNE(sum of s(n), log2 N).
* The windowed sample is x(n) = RNE((s(n) - mu) W(n), 12), which lies in
  16 bits without saturation.

Frame 0 is the complex sequence x0(n) + j x1(n) (lanes 0 and 1), frame 1 is
x2(n) + j x3(n).

Range FFT
~~~~~~~~~

Each frame z(n) is transformed by the N-point FFT F_N defined below, giving
Z(k) in 24-bit two's complement. F_M of a sequence of length M with data
width w (the width of the input, 16 for the range FFT) is:

* M = 2: outputs y(0) + y(1) and y(0) - y(1) at width w + 1.
* M of 4 or more: a radix-2^2 step, then four F_(M/4) of width w + 2.
  For n3 = 0 to M/4 - 1:

  - a = y(n3) + y(n3 + M/2), b = y(n3 + M/4) + y(n3 + 3M/4),
    c = y(n3) - y(n3 + M/2), d = y(n3 + M/4) - y(n3 + 3M/4);
  - H(0, 0) = a + b, H(0, 1) = a - b, H(1, 0) = c - j d, H(1, 1) = c + j d;
  - G(k1, k2)(n3) = H(k1, k2) if M = 4, and otherwise
    RNE(H(k1, k2) T_M(n3 (k1 + 2 k2)), 14) with each part rounded on its own.
    The data width stays w + 2 (the result never overflows it).

  Output k = k1 + 2 k2 + 4 k3 is output k3 of F_(M/4) applied to G(k1, k2).

For M = 512 the final radix-2 step at width 24 is scaled: its outputs are
RNE(y(0) + y(1), 1) and RNE(y(0) - y(1), 1), each part on its own, so Z keeps
24 bits. For M = 256 and M = 128 no stage is scaled, and the data width after
the last stage is 16 + log2 M.

The Hann window guarantees that no stage overflows: after s stages every value
is a sum of 2^s windowed samples whose window weights add up to 2^(s-1).

The two lanes of a frame are separated for k = 0 to B - 1, with Z(N) = Z(0):

* Lane a: Xa(k) = RNE(Zr(k) + Zr(N-k), 1) + j RNE(Zi(k) - Zi(N-k), 1)
* Lane b: Xb(k) = RNE(Zi(k) + Zi(N-k), 1) + j RNE(Zr(N-k) - Zr(k), 1)

Lane a of frame f is channel 4t + 2f and lane b is channel 4t + 2f + 1, where
t is the chirp's TX. Range bin k of every channel is 24-bit complex.

Clutter filter
~~~~~~~~~~~~~~

Each range bin r of each channel c has a background G(c, r), a complex value
with 34-bit parts that carry 10 fractional bits. For an input x (24-bit
complex) and the chirp's shift s:

* On the first complete chirp of each TX after the run starts (the seed
  chirp), G = 1024 x and the output is y = 0.
* On every later chirp, y = SAT(x - floor(G / 1024), 24) and
  G = G + floor((1024 x - G) / 2^s), each part on its own, with floor as an
  arithmetic shift.

The output y of every bin and channel of the chirp replaces that bin's entry
in the channel-vector memory. The per-hop summed power of range bin r is
P(r) = sum over the hop's complete chirps and their channels of
yr^2 + yi^2, an unsigned 56-bit value. The first complete chirp of a hop
starts the sum, and a hop with no complete chirp has no defined power. The
chirps of a hop cut short by a stop count for no hop of the next run, whose
hop 0 starts its own sum.

Beamforming
~~~~~~~~~~~

For every slow-time sample m and every slot i, live or not, the beamformer
forms one ring sample q. Let the slot's table entry give range start r0, span
L (1 to 8), angle bin a and generation g, and let v be the slot's stored
centroid (velocity bins, initially 0). The channel coefficients are

* w(n) = A(a, n) for channels n below 4, and for every channel of the small
  build;
* w(n) = RNE(A(a, n) K(v), 14), each part on its own, for channels 4 to 7 of
  the large build.

The TX1 ramp lags the TX0 ramp by half a slow-time period, so a target at
velocity bin v is rotated by exp(-j 2 pi v / 256) on channels 4 to 7, which
K(v) removes. The sum alternates sign with the absolute range bin, because
neighbouring bins of a Hann-windowed target have opposite sign:

  acc = sum over r from r0 to r0 + L - 1 (r below B) of (-1)^r sum over n of
  w(n) y(n, r)

and q = SAT(RNE(acc, 17), 24), each part on its own. Bins at or beyond B add
nothing. For a gap sample q = 0 and the gap flag is set.

q is written to the slot's ring at the sample's ring index, with its gap
flag. Every slot is written at every slow-time sample, so each ring holds
consecutive samples by construction.

Each slot keeps, for its current generation:

* a fill count, the number of ring writes since the generation began,
  saturating at 128;
* its centroid v, which the features of each valid column replace.

A new generation (see Track table) clears both before the first write of the
new generation. A centroid from a column of an older generation is ignored.

Spectrogram column
~~~~~~~~~~~~~~~~~~

After the last slow-time sample of hop h, every slot i gets a column from the
128 ring samples of sample numbers 16h - 112 to 16h + 15, oldest first,
c(0) to c(127). Samples older than the fill count (index j below 128 minus the
fill count) are taken as zero.

The column is scaled from its windowed samples, so that a column keeps its
resolution wherever its energy lies under the window. The windowed samples
are v(j) = c(j) G(j) 2^(11 - z(j)), each part on its own and exact, which is
c(j) sin^2(pi j / 128) in units of 2^-26. For an integer a, let wd(a) be the
bit length of a for a of 0 or more and the bit length of -a - 1 for negative
a, so that a fits in wd(a) + 1 bits of two's complement. With K the largest
wd of the 256 parts of v(0) to v(127), the column exponent is
e = max(0, K - 14), from 0 to 35, and the transform input is

* x(j) = v(j) for e = 0, and
* x(j) = RNE(v(j), e) for e above 0, each part on its own.

Every part of x(j) lies from -2^14 to 2^14, 16-bit complex. The spare bit
keeps the transform from overflowing whatever the shape of the column. The
128-point FFT F_128 gives X(k), with 23-bit parts.

With E_in = sum over j of abs(x(j))^2 (exact), the column shift is
s = max(0, bitlen(E_in) - 24), from 0 to 12, and the column bin is
P(k) = Xr(k)^2 + Xi(k)^2 for s = 0 and P(k) = RNE(Xr(k)^2 + Xi(k)^2, s)
otherwise, a 32-bit unsigned value that never reaches 2^32. The column scale
is g = 2e + s - 52, from -52 to 30, and P(k) 2^g approximates
abs(DFT of c(j) sin^2(pi j / 128))^2.

A scatterer approaching the sensor moves its energy to FFT bins just below
128, one receding to bins just above 0. The velocity bin v of FFT bin k is
(-k) mod 128 read as a 7-bit two's complement number, from -64 to 63, so
positive velocity is approach and negative velocity is recession, and FFT bin
64 is v = -64. A fall away from a sensor mounted above the occupant gives
negative velocity. Columns are presented and analysed in velocity order, v
from -64 to 63, that is FFT bin (-v) mod 128.

Parseval bound. Every column satisfies
abs(2^s sum P(k) - 128 E_in) <= 2^-10 (128 E_in) + 2^9 sqrt(128 E_in) +
2^(s + 7) + 2^13. The bound covers the twiddle quantization (three rounded
twiddle stages), the rounding of each twiddle product and the rounding of
P(k).

The gap count of a column is the number of its samples, among those not
taken as zero, that carry the gap flag. A column is valid when the slot is
live, its fill count is 128, and its gap count is at most ``GAP_LIMIT``. An invalid column is still
computed and streamed, and its features are neutral.

Features
~~~~~~~~

For each column, with P(v) in velocity order:

* S0 = sum of P(v), exact.
* Energy codes. For an exact unsigned value Q and the column scale g, let p
  be the bit position of Q's leading one and L = p + g + 17. The energy code
  is 0 if Q = 0 or L < 0, and otherwise 512 L + mant, where mant is the nine
  bits of Q below the leading one (shifted left with zero fill if p < 9).
  L lies below 128. Codes never decrease as Q 2^g grows, and they are
  compared as unsigned numbers. The total energy code is the
  code of S0, and the band energy codes are the codes of the sum of P(v) over
  velocity bins v from the band's low to its high edge, inclusive (empty if
  low > high).
* The column is below the floor when its total energy code is below
  ``FLOOR``.
* If the column is invalid, below the floor, or S0 = 0, the centroid, spread,
  both envelopes and the history entry are zero. Otherwise:

  - sh = max(0, bitlen(S0) - 17), Q(v) = floor(P(v) / 2^sh), and
    S0' = sum Q(v), S1 = sum v Q(v), S2 = sum v^2 Q(v).
  - Centroid c16 = sign(S1) floor(16 abs(S1) / S0'), in 1/16 bin.
  - Spread d16 = max(0, floor(16 S2 / S0') - floor(c16^2 / 16)), the variance
    in 1/16 bin^2, saturated to 65535.
  - With the exact running sum C(v) of P from -64 up to v, the 10% envelope
    is the smallest v with 10 C(v) >= S0, and the 90% envelope the smallest v
    with 10 C(v) >= 9 S0, each 63 if there is none.
  - The history entry is the 10% envelope.

* The slot's history holds the entries of its last 16 columns, newest first.
  A valid column pushes its entry (zero below the floor). An invalid column
  leaves the history unchanged. A new generation clears it to zeros. The swing
  is max(0, -min(history)), from 0 to 64 bins.
* The centroid sent back to the beamformer is RNE(c16, 4) clamped to -64 to
  63, from each valid column.

Events
~~~~~~

Each slot has an event state, a candidate timer and a stillness count. They
change once per hop from the slot's features, and only for a valid column of
a live slot. An invalid column changes nothing. A slot that is not live is in
MONITOR with both counters zero, and a new generation returns it there. With
E the total energy code and SW the swing:

.. list-table::
   :header-rows: 1

   * - State
     - Condition, in order
     - Next state
   * - MONITOR (0)
     - E >= MOTION_ON
     - MOTION
   * - MOTION (1)
     - SW >= FALL_SWING; else E < MOTION_OFF
     - CANDIDATE (timer 0); MONITOR
   * - CANDIDATE (2)
     - E < STILL_ENTER; else timer + 1 >= CAND_TIMEOUT; else
     - STILL_CHECK (count 0); MOTION; CANDIDATE with timer + 1
   * - STILL_CHECK (3)
     - E >= STILL_EXIT; else E < STILL_ENTER and count + 1 >= STILL_HOPS;
       else E < STILL_ENTER
     - MOTION; ALARM; STILL_CHECK with count + 1
   * - ALARM (4)
     - E >= MOTION_ON
     - MOTION

A hop in STILL_CHECK with STILL_ENTER <= E < STILL_EXIT holds the count. An
alarm is raised only on the STILL_CHECK to ALARM transition, so there is no
alarm without a candidate fall followed by stillness. A slow slump whose
swing stays below ``FALL_SWING`` never becomes a candidate and is not a fall.

A slow slump to the floor counts as a non-fall activity, so an alarm on it is
a false alarm. The block recognizes a fall by a fast recession followed by
stillness, and a slump is as slow as sitting or lying down, so alarming on it
would mean alarming on those too. Software that must report a person who
stays on the floor can follow the slot's energy and position over time.

A slot in CANDIDATE, STILL_CHECK or ALARM is held (see Tracker).

The fields of ``SLOT_STATE`` and ``ALARM_SLOTS`` change at the end of the
cycles below, where b is the cycle of the swap (the cycle in which the
beamformer starts the hop's first slow-time sample) and f is the cycle in which
the slot's feature set leaves (see Status and errors). A read whose setup
phase is in b + 1 or f + 3 returns the new value.

.. list-table::
   :header-rows: 1

   * - Fields
     - End of cycle
   * - LIVE, MANUAL, generation, range start, span and angle
     - b
   * - Event state, HELD and the slot's ``ALARM_SLOTS`` bit
     - f + 2 of the slot's decision, one cycle before ALARM and CANDIDATE are
       set, and b when the swap gives the slot a new generation or leaves it
       not live

A slot that a swap renews or leaves not live returns to MONITOR at that swap,
so from then on ``SLOT_STATE`` reads MONITOR with HELD 0 and the slot's
``ALARM_SLOTS`` bit is clear. The swap of hop h is in cycle F(h - 1) + 4 or
later (see Below the minimum spacing), after every decision and the tracker's
association step of hop h - 1 and before every decision of hop h. Neither the
records nor the held flags that the tracker reads therefore depend on this
clearing.


Track table
-----------

The track table gives each slot its live flag, manual flag, generation, range
start, span and angle. The beamformer reads it and it changes at one point
only: the swap, in the cycle in which the beamformer starts the first
slow-time sample of a hop. The swap for hop h+1 waits until the tracker has
finished with hop h, the column engine has read every ring for hop h and the
centroids of hop h have been returned. At the run start the table is built
directly for hop 0.

The table for hop h+1 is formed from hop h's per-hop set:

* A slot with MANUAL set is live and manual, with the set's range start,
  span and angle.
* With TRACK_EN set, every other slot takes the tracker's result for hop h.
  With TRACK_EN clear, every other slot is free (not live).
* A slot that is not live has range start 0, span 1 and angle 0. The
  beamformer still writes its ring with these values.

A slot's generation number (8 bits, wrapping) advances at a swap when the
slot is born, dies, changes between manual and tracked, or is manual with a
changed range start, span or angle. It also advances for every slot at the
run start. Every unit clears its own state of a slot on a new generation, so a
reused or reprogrammed slot never sees samples, centroids, histories or event
states of its predecessor.

Tracker
~~~~~~~

The tracker runs once per hop on the hop's summed power, off the decision
path. It runs for every hop whose set has TRACK_EN and that has at least one
complete slow-time sample, whatever its other samples are. It is skipped for
a hop with no complete slow-time sample, and with TRACK_EN set the tracked
slots then keep their state. A slot that is manual in a hop's set is free in
the tracker's state after that hop, with its hit, miss and shadow counts at
zero, and so is every tracked slot of a hop with TRACK_EN clear, whatever its
gaps. A slot whose MANUAL is cleared, and every tracked slot once TRACK_EN is
set again, therefore starts free, and only a birth makes it live.

* CA-CFAR, smallest of. For each range bin r, the leading cells are the bins
  r - GUARD - TRAIN to r - GUARD - 1 and the lagging cells the bins
  r + GUARD + 1 to r + GUARD + TRAIN, each counting only bins that exist
  (0 to B - 1). Let n_lead and n_lag be the numbers of cells and Z_lead and
  Z_lag their sums of P. Bin r is detected when r >= MIN_RANGE and at least
  one side s with n_s > 0 has 16 n_s P(r) > SCALE Z_s. This compares P(r)
  with the smaller of the two side means, so a second occupant on one side
  does not mask the first. Bins below MIN_RANGE are never detected, but
  their power still counts as training cells and as neighbours.
* Peaks. A detected bin is a peak when P(r) > P(r - k) and
  P(r) >= P(r + k) for every k from 1 to PEAK, with a missing bin taken
  as 0. The MAX_DET largest peaks are kept, in order of decreasing power and
  the lower bin first on equal power.
* Angles. For each kept peak at bin r the channel vector y(n, r) is read as
  it stands at the hop end, where the group of each TX holds the hop's latest
  complete chirp of that TX (gaps write nothing), and
  D(a) = abs(sum over n of A(a, n) y(n, r))^2 is formed exactly for every angle
  bin a. The first angle a1 is the a with the largest D(a), the lowest a on
  equal values. Angle bin a is a local maximum when D(a) > D(a - 1) and
  D(a) >= D(a + 1), where the neighbours of the end bins wrap around (the
  bin below -C/2 is C/2 - 1 and the bin above C/2 - 1 is -C/2). The second
  angle a2 is the local maximum other than a1 with the largest D(a), the
  lowest a on equal values. It is kept when it exists, SECOND is not 0 and
  16 D(a2) >= SECOND D(a1).
* Detections. Each kept peak gives the detection (r, a1), followed by
  (r, a2) when a2 is kept. Detections are numbered in this order over the
  peaks in their kept order, so there are at most 2 MAX_DET. Two occupants
  in one range bin therefore give two detections when their angle bins are
  not neighbours and the weaker one has at least SECOND / 16 of the
  stronger one's beam power.
* Slots taking part are the tracked slots that are live or tentative.
  Detection d is in the gate of slot i when abs(r_d - r_i) <= range gate and
  abs(a_d - a_i) <= angle gate, with r_i = r0 + floor(L / 2) the slot's centre
  bin. Its distance is abs(r_d - r_i) + abs(a_d - a_i). Gates are taken from the
  slots' state before this run's update.
* Association. Each slot in slot order picks the gated detection at the
  smallest distance, the lower detection index on equal distances. A held
  slot picks only among the gated detections whose range bin lies within its
  span (r0 to r0 + L - 1), because its occupant is taken to lie still there.
  A detection picked by several slots goes to the nearest of them, the lower
  slot on equal distances. A slot that picked a detection that went to
  another slot is shadowed. A slot that picked nothing coasts.
* Update. An assigned live slot that is not held moves to the detection: its
  centre becomes r_d, its range start max(0, r_d - floor(L / 2)) and its
  angle a_d, and its miss count and shadow count are cleared. A held slot
  keeps its position, its miss count and its shadow count, but still takes
  its detection. A shadowed live slot that is not held keeps its position
  and its miss count, because its occupant is taken to be hidden in the
  other slot's detection. It adds one to its shadow count instead and dies
  when the shadow count reaches 8 DEATH. A coasting live slot that is not
  held adds one to its miss count, keeps its shadow count and dies when the
  miss count reaches DEATH.
* Counts. A count reaches its limit when its new value is at least the limit,
  with DEATH from the set of the hop that the tracker runs for, so a lower
  DEATH acts at once on counts that are already past it. The miss count is 4
  bits and the shadow count 7 bits wide, and neither wraps, because neither
  can pass 15 and 120 (8 DEATH at DEATH = 15). A claimed slot starts with a
  hit count of 1 and miss and shadow counts of 0. The shadow count bounds how
  long a slot can stay on another slot's detection. Without it, a weaker
  occupant who walks into a stronger one's peak at the same angle and out
  again leaves a slot that keeps picking the stronger occupant's detection and
  never dies, and whose gate keeps the weaker occupant's own detection from
  claiming a slot. The limit follows DEATH, so it has no register field of its
  own.
* Birth. An assigned tentative slot adds one to its hit count and becomes
  live when the count reaches BIRTH. A tentative slot that is not assigned
  (shadowed or coasting) is freed. In detection order, each detection that
  is assigned to no slot, lies in the gate of no slot taking part and lies
  within the range gate and angle gate of no detection that claimed a slot
  earlier in this run (abs(r_d - r_c) <= range gate and abs(a_d - a_c) <= angle
  gate) claims the lowest free tracked slot as tentative with a hit count of
  1, while free slots remain. A detection inside a gate never claims a slot,
  so the other peaks of one occupant's body do not start tracks of their
  own. A slot freed by this run's update may be claimed in the same run.
  With BIRTH = 1 the claimed slot is live at once, and a live slot that died
  and was claimed again in one run gets a new generation. A tentative slot
  has span DEFAULT_SPAN and moves to its detection like a live slot.

The association step for hop h waits for the event decisions of hop h, and
the held flags are those after hop h's decisions. The tracker's result for hop
h applies from the swap of hop h+1.


Output streams
--------------

Event records
~~~~~~~~~~~~~

Every hop yields S records, one for each slot in slot order, whether the slot
is live or not. A record is four 64-bit beats, and ``tlast`` is high on the
fourth beat of every record.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [31:0]
     - Hop number
   * - 0
     - [35:32], [43:36]
     - Slot, generation
   * - 0
     - [46:44]
     - Event state after this hop
   * - 0
     - [47], [48], [49]
     - Live, column valid, below floor
   * - 0
     - [50], [51], [52], [53]
     - Alarm entered, candidate entered, released late, manual
   * - 0
     - [63:56]
     - Range start
   * - 1
     - [15:0], [31:16], [47:32]
     - Total, band 0 and band 1 energy codes
   * - 1
     - [54:48]
     - Column scale g, signed
   * - 1
     - [63:56]
     - Gap samples in the column window
   * - 2
     - [11:0]
     - Centroid c16, signed
   * - 2
     - [31:16]
     - Spread d16
   * - 2
     - [39:32], [47:40]
     - 10% and 90% envelopes, signed velocity bins
   * - 2
     - [54:48]
     - Swing
   * - 2
     - [59:56], [63:60]
     - Angle bin (signed), span
   * - 3
     - [11:0]
     - Candidate timer in CANDIDATE, stillness count in STILL_CHECK, else 0
   * - 3
     - [15:12]
     - Clip flags of the hop's chirps, ORed, lane i in bit 12 + i

Unlisted bits are zero. Energies, envelopes, centroid, spread and swing are
those of the hop's column. For an invalid column every one of these fields
and the below-floor flag are zero.

Spectrogram columns
~~~~~~~~~~~~~~~~~~~

Every hop yields one column for each live slot, in slot order. A column is
130 beats of 32 bits, with ``tlast`` on the last, and its beats follow
without gaps while ``tready`` is high.

.. list-table::
   :header-rows: 1

   * - Beat
     - Content
   * - 0
     - Hop number
   * - 1
     - [3:0] slot, [11:4] generation, [12] live, [13] valid, [22:16] column
       scale g (signed), [31:24] gap samples
   * - 2 to 129
     - P in velocity order, v = -64 first

FIFOs and drops
~~~~~~~~~~~~~~~

The record FIFO holds 64 beats (two hops of the large build) and the column
FIFO holds 2,048 beats (large build) or 512 beats (small build). An item (a
record of 4 beats or a column of 130 beats) enters its FIFO whole or not at
all, in its entry cycle e. Let B(e) be the number of beats of the items kept
before it, less the beats transferred on the stream in cycles before e. The
item is kept when B(e) plus its length is at most the size of the FIFO, and
dropped otherwise. A beat transferred in cycle e itself does not make room for
the item. A dropped item sets EVT_DROP or SPEC_DROP with the set cycle e + 1,
and its counter advances by 1. Nothing in the block waits for a sink, so a
stalled sink never changes the decisions, the timing or the other stream.

.. list-table::
   :header-rows: 1

   * - Item
     - Entry cycle e
     - First beat on the stream if the FIFO is empty
   * - Record of slot s of hop h
     - X(h) + 2 + 4s
     - e + 1
   * - Column of live slot s of hop h
     - V(h) + 436 + 128s
     - e + 4

X(h) and V(h) are given under Below the minimum spacing. A kept record is
written in cycles e to e + 3 and a kept column by cycle e + 127, before the
next entry to the same FIFO.

For a hop released on time, X(h) = T_end(h) + L_DEC - 3, so record s enters in
cycle T_end(h) + L_DEC - 1 + 4s. When the last slot of the hop is a complete
chirp admitted in cycle T_end(h) + 2 and the beamformer is idle when it
arrives, as at or above the minimum spacing,
V(h) = T_end(h) + 4N + K_CLUT + S (8C + 8) + 25. Column s then enters
in cycle T_end(h) + 3,130 + 128s in the large build and T_end(h) + 1,603 +
128s in the small build.

A reset empties both FIFOs, and the items they held are lost, including one
whose beats are partly transferred. B then counts only items kept after the
reset. A stop leaves both FIFOs as they are.


Status and errors
-----------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - MISSING
     - A slot's window closes without a strobe
   * - 1
     - EARLY
     - A stray strobe arrives
   * - 2
     - WRONG_TX
     - A strobe in a slot's window has the wrong TX index
   * - 3
     - CUT_SHORT
     - An acquisition is cut short
   * - 4
     - OVERRUN
     - An accepted strobe finds no free chirp bank
   * - 5
     - STRAY
     - A sample set arrives outside any acquisition while anchored
   * - 6
     - REANCHOR
     - The timeline re-anchors
   * - 7
     - PAIR_GAP
     - A slow-time sample has exactly one gap ramp (large build)
   * - 8
     - CLIP
     - A complete chirp has a clipped lane
   * - 9
     - LATE
     - A hop's records are released after their release time
   * - 10
     - EVT_DROP
     - A record is dropped
   * - 11
     - SPEC_DROP
     - A column is dropped

``IRQ_STATUS`` bits are set by: HOP_DONE when a hop's records are released,
ALARM when any slot enters ALARM, CANDIDATE when any slot enters CANDIDATE,
and ERROR when any ``ERR_STATUS`` bit other than CLIP is set by an error.

The set cycle U of each bit (see Status bits and counters) follows from its
cause at the ports. T_end(h), X(h) and V(h) are given under Timing and Below
the minimum spacing.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set cycle U
   * - MISSING
     - Window of a slot closes in cycle c, which is E(k) + TOL + 1 unless the
       queue limit held the window
     - c + 1
   * - EARLY, WRONG_TX, OVERRUN, REANCHOR
     - Strobe in cycle u
     - u + 1
   * - CUT_SHORT
     - Strobe or window close that cuts the acquisition, in cycle c
     - c + 1
   * - STRAY
     - Sample set in cycle u
     - u + 1
   * - PAIR_GAP
     - TX1 slot of the sample resolved in cycle r
     - r + 1
   * - CLIP
     - N-th sample set of the chirp in cycle t0
     - t0 + 2
   * - LATE
     - Late hop h
     - X(h) + 1
   * - EVT_DROP
     - Record dropped at entry cycle e
     - e + 1
   * - EVT_DROP
     - Hop h without a free pending-hop entry
     - T_end(h) + 2, or T_end(h) + 3 when a record is dropped in cycle
       T_end(h) + 1
   * - SPEC_DROP
     - Column dropped at entry cycle e
     - e + 1
   * - HOP_DONE
     - Release of hop h, whether its records are kept or dropped
     - X(h) + 1
   * - ALARM, CANDIDATE
     - Decision of slot s of hop h, whose feature set leaves in cycle
       f = V(h) + 593 + 128s
     - f + 3
   * - ERROR
     - Any error but CLIP
     - U of the error

``LAST_HOP`` takes the hop number of a release at the end of cycle X(h), one
cycle before HOP_DONE is set.

``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered, so in cycle
c + 1 it shows both registers as they are in cycle c. It rises in cycle U + 2
after a set with U, and it changes in cycle w + 2 after a write of
``IRQ_ENABLE`` or a W1C write of ``IRQ_STATUS`` whose access phase is in cycle
w. For a hop released on time into an empty record FIFO, with HOP_DONE clear
and enabled, ``irq`` rises in the cycle in which the hop's first record beat
is presented.


Timing
------

All latencies are in cycles of ``clk``. They hold at any sample interval
while the run is at or above the minimum spacing, that is, while every
interval between consecutive strobes is at least the minimum spacing given
below. Such an interval can be
up to ``RAMP_TOL`` shorter than ``RAMP_SPACING``, so ``RAMP_SPACING`` must be
at least the minimum spacing plus ``RAMP_TOL`` for the latencies to be exact.
With ``RAMP_SPACING`` at the large build's minimum, for example, a chirp whose
strobe comes early can wait up to ``RAMP_TOL`` cycles for its channel-vector
group, and its chirp latency grows by that wait.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Formula
     - Large build
     - Small build
     - Target
   * - Chirp latency: last sample to last clutter output of the chirp
     - 4N + K_CLUT, K_CLUT in [0, 100]
     - 2,048 to 2,148
     - 1,024 to 1,124
     - 2,600 and 1,500
   * - Decision latency L_DEC: T_end(h) to the first record beat of hop h
     - 6N + 192 S + 512
     - 5,120
     - 2,432
     - 8,000 and 3,200
   * - Minimum ramp spacing at sample interval Ti cycles
     - max(N Ti + 2 TOL + 32, 2N + 64, ceil((L_DEC - 4N + 512) / NUM_TX),
       T_CV)
     - 2,761 at Ti = 1
     - 1,920 at Ti = 1
     -

The chirp latency is measured from the cycle of a complete chirp's N-th
sample set to the cycle in which the last clutter output of that chirp is
written. At or above the minimum spacing it is the same for every chirp of a
run, and K_CLUT is a constant of the RTL.

T_CV is the shortest spacing at which a ramp finds the channel-vector group
of its TX released by the slow-time sample before it, in the cycle in which
the ramp is due for admission (see Below the minimum spacing). It is
4N + K_CLUT + S (8C + 8) + 27 for a hop with TRACK_EN clear, and
4N + K_CLUT + max(S (8C + 8) + 28, Q(h) - P(h) + 15) + MAX_DET C for a hop
with TRACK_EN set, where Q(h) - P(h) is the detector time given under Below
the minimum spacing. The figures in the table take the largest legal
settings (TRACK_EN set, MAX_DET 8, GUARD 7, TRAIN 15). With TRACK_EN clear
the large build needs 2,696 cycles and the small build still 1,920.

The first beat of hop h's first record is presented on ``m_axis_evt`` in
cycle T_end(h) + L_DEC if the record FIFO is empty then, and the S records
follow without gaps while ``tready`` is high. If a hop's decisions are not
ready by then, which cannot happen at or above the minimum spacing, the hop is
released as soon as they are, its records carry the late flag and LATE is set
(see Below the minimum spacing).

Below the minimum spacing
~~~~~~~~~~~~~~~~~~~~~~~~~

Below the minimum ramp spacing, chirps can wait for their read-out, strobes
can find both chirp banks busy and decisions can miss their release time. The
rules below give the cycle of every step that decides this, so that you can
replay a run cycle by cycle and predict every OVERRUN gap and every late hop.
All times are cycles of ``clk``. K_CLUT is 38 in the small build and 45 in the
large build (``make test-top-small-static``, ``make test-top-large-eight-slots``).

*Slot queue.* Every resolved slot joins a queue in slot order, and the queue
issues at most one slot a cycle, in order. A slot resolved in cycle r can be
issued from cycle r + 2. The clutter filter keeps the descriptor of every
issued slot until the slot reaches the beamformer in cycle d (see Beamformer),
and it has room for eight. A slot can therefore be issued in cycle i only if
fewer than eight slots issued before cycle i have d >= i. A gap is issued in
the first cycle in which it is at the head and this holds. A complete chirp of
TX x whose N-th sample set is in cycle t0 is admitted to read-out (issued) in
the first cycle a >= t0 + 2 in which it is at the head, the clutter filter has
room for it and all of the following hold:

* the previous read-out has ended, a >= a' + 2N + 1 for the previous admission
  a',
* the channel-vector group of TX x is free in cycle a. The admission of a
  TX x chirp takes the group for the chirp's slow-time sample, and only the
  release (below) of that same sample frees it again, or for the TX0 group
  the issue of a TX1 gap of that sample (below). A release in cycle a frees
  the group in time for an admission in cycle a. Both groups are free when
  the run starts.
* for the first chirp admitted in hop h, the tracker does not hold the
  hop-power bank of parity h mod 2 in cycle a.
* for a chirp of a hop later than a hop g with a tracker run, a >= H(g), the
  end of the channel-vector hold of hop g (see Tracker).

A chirp admitted in cycle a reads its bank in cycles a + 1 to a + 2N, so the
bank is busy until cycle a + 2N and free from a + 2N + 1. The chirp's last
channel vector is written in cycle a + 4N + K_CLUT - 2.

*Queue limit.* No window opens and no re-anchoring takes place in cycle t
while either of these holds:

* eight or more slots resolved before cycle t have not been issued before
  cycle t,
* five or more slow-time samples whose last ramp was resolved before cycle t
  have not started in the beamformer before cycle t (b(m) >= t, see
  Beamformer).

A window held in this way opens in the first cycle in which neither of them
holds, but not before the second cycle after the slot before it became a
MISSING or WRONG_TX gap. It still closes in cycle E(k) + TOL + 1, or in the
cycle after it opens if that is later. Strobes before it opens are EARLY, and
a strobe in the cycle in which it opens lies in the window.

While the timeline is held, only the acquiring slot and a window that is
already open can still resolve, so at most four consecutive slots resolve
after the last cycle that is not held. The sample count keeps the
beamformer's queue of eight samples from overflowing. Those four slots are
four samples in the small build and two in the large build, so no more than
eight samples ever wait for the beamformer and a sample never reaches a full
queue. The first count keeps the slot queue of 16 slots from overflowing in
the same way, because fewer than eight slots wait in a cycle that is not
held. A slot that waits for room in the clutter filter holds the slots
behind it in the slot queue, where both counts bound them as they bound the
slots behind a chirp that waits for its read-out. At or above the minimum
spacing neither count reaches its limit, and the clutter filter never holds
more than two descriptors.

*Beamformer.* Each slot reaches the beamformer in cycle d. For a complete chirp
admitted in cycle a, d = a + 4N + K_CLUT - 1. For a gap issued in cycle i,
d = max(i + 3, d' + 1), where d' belongs to the slot before it. Slow-time
sample m is taken when its last ramp arrives, in d(m). The beamformer works
through the samples in order. Sample m starts in cycle
b(m) = max(d(m) + 1, v(m - 1)) and ends in cycle
v(m) = b(m) + S (8C + 8) + 23. The first sample of hop h (h of 1 or more)
waits for the track-table swap, and with u = max(d(m) + 1, v(m - 1)) it starts
in

  b(m) = max(max(u + 1, R(h - 1) + 1, F(h - 1) + 2) + 1, Y(h - 1)) + 1

where R, F and Y are defined below. V(h) denotes v of the last sample of hop h.

*Channel-vector release.* A release pulses in cycle v(m) + 1 for every sample
m, live or gap, except for the last sample of a hop with a tracker run, whose
release follows the tracker's reads (see Tracker). Each release belongs to
its sample m and frees only a group taken for sample m. A release of a gap
sample therefore frees the group of a chirp of that sample (the live TX1 ramp
of a pair whose TX0 ramp is a gap), and a release of an older sample never
frees a group whose chirp the beamformer has still to read. The tracker reads
the latest complete chirp of each TX, which can belong to a sample released
earlier when the hop's last sample is a gap. The hold of Tracker keeps every
chirp of a later hop from writing before those reads end. A group is thus
never written before the last read of the chirp it held before.

In the large build a TX1 gap makes its sample a gap, whose channel vectors
neither the beamformer nor the tracker reads. A TX1 gap of sample m issued in
cycle i therefore also frees the TX0 group taken for sample m, for an
admission from cycle i + 1. The release of sample m at v(m) + 1 still pulses
and frees nothing. This keeps a TX0 chirp from waiting for the beamformer
pass of a gap that resolved late, as when the next strobe cuts a TX1 ramp
short.

*Columns and features.* The column engine reads the rings of hop h until
R(h) = V(h) + 4 + 128 S. The feature set of slot s of hop h leaves in cycle
V(h) + 593 + 128 s, the last one in F(h) = V(h) + 465 + 128 S.

*Tracker.* The tracker runs for hop h when TRACK_EN is set in the hop's set and
the hop has at least one complete slow-time sample. For such a hop, with D
the d of the hop's last ramp and D_c the d of its last complete chirp:

* the hop power is complete in P(h) = max(D + 2, D_c + 11), which is D + 11
  when the last ramp is a complete chirp, and the tracker holds the
  hop-power bank of parity h mod 2 in cycles P(h) + 1 to P(h) + B + 2,
* the detector ends in Q(h) = P(h) + B + max(GUARD + TRAIN, 7) + 18,
* the angle step starts in G(h) = max(V(h) + 1, Q(h) + 1) and, with k kept
  peaks (at most MAX_DET), ends its reads in G(h) + 1 for k = 0 and in
  G(h) + k C + 3 otherwise. The release of the hop's last sample pulses in the
  cycle after.
* the channel-vector hold of hop h is in force in cycles T_end(h) + 1 to
  H(h) - 1, with H(h) = max(P(h), v(n)) + 1 where n is sample 14 of hop h,
  the second-last. No chirp of a later hop is admitted while it is in force,
  and such a chirp can be admitted from cycle H(h).
* the table for hop h + 1 is ready from Y(h) = F(h) + 17 S + 40.

For a hop without a tracker run, no bank or channel vector is held, the
release of the last sample follows the general rule, and Y(h) = 0.

The hold ends before the tracker's reads do. A chirp admitted in cycle a
writes its first channel vector in cycle a + 2N + K_CLUT - 1. The tracker's
reads of hop h end at most max(S (8C + 8) + 23, B + 40) + 8C + 3 cycles after
H(h), which is 666 cycles in the large build and 203 in the small build, so a
chirp admitted in H(h) or later writes after them. When the last sample is
complete, its release comes after H(h) and already keeps the chirps of the
next hop waiting, so the hold binds only for a hop whose last sample is a
gap. At or above the minimum spacing it never delays an admission, including
when the strobe of the next hop's first ramp cuts the last ramp short or
re-anchors the timeline.

*Release.* The hop-end event of hop h takes one of two pending-hop entries in
cycle T_end(h) + 1. An entry is free again in the cycle of its hop's last
record beat, X(h) + 4 S, and can be taken in that same cycle. If no entry is
free, the hop has no records and EVT_DROP is set. The release of hop h starts
in

  X(h) = max(T_end(h) + L_DEC - 3, F(h) + 3, X(h') + 4 S + 1)

where h' is the hop released before it. The first beat of the hop is presented
in cycle X(h) + 3 if the record FIFO is empty. The hop is late when
X(h) > T_end(h) + L_DEC - 3. Its records then carry the late flag and LATE
is set.

These rules hold while each hop's swap comes before the next hop-end event
and fewer than 128 slow-time samples have been issued and not yet released,
because a release names its sample by the hop number modulo 8 and the sample
index.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A W1C write whose access phase is in the set cycle of an error: the bit
  stays set and its counter reads 1 (see Status bits and counters).
* A write of ``IRQ_ENABLE`` and a status set in one cycle: ``irq`` shows both
  from the second cycle after it.
* An APB write to a shadow register in a load cycle joins the next load.
* A strobe and a sample set in one cycle: the sample set is taken first (see
  Strobes and slots).
* A sample set, a window close and a strobe in one cycle: the sample set is
  handled first, then the window close, then the strobe. An N-th sample set
  in the close cycle therefore completes the chirp.
* Two peaks of equal power: the lower bin comes first among the kept peaks,
  and so among the detections (see Tracker).
* A detection inside the gate of a slot that dies in the same tracker run:
  the gate still keeps the detection from claiming a slot.
* Two slots picking one detection: the nearer slot wins, then the lower slot.
* Writing ``CTRL.ENABLE`` to 0 in the cycle in which a pending start would
  take effect cancels the start.
* A stop in the cycle of a hop-end event: the hop's records are released, and
  BUSY falls L_DEC + 4S - 1 cycles later at or above the minimum spacing.
* A beat transferred in the entry cycle of an item: it does not make room
  for the item (see FIFOs and drops).
* A record dropped at its entry and a hop without a pending-hop entry in one
  cycle: both are counted, the hop one cycle later.
* A reset while a sink is stalled: both FIFOs are emptied.


Observation points
------------------

Testbenches may probe these signals by hierarchical name below ``brk_rsp``.
The ``chirp_done`` wires are wires of ``brk_rsp`` itself. The others are
ports of the checkers bound into the clutter filter (``u_clutter.u_checker``)
and the beamformer (``u_bf.u_bf_checker``), so they exist when the checkers of
``rtl/brk_checkers.f`` are compiled in. They are part of this specification,
so their names and timing are kept stable.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``obs_cv_valid``, ``obs_cv_addr``, ``obs_cv_data``
     - 1, log2(C B), 48
     - A clutter output y is written to the channel-vector memory at address
       channel x B + bin, real part in bits 23:0
   * - ``obs_hp_valid``, ``obs_hp_bank``, ``obs_hp_addr``, ``obs_hp_data``
     - 1, 1, log2 B, 56
     - A hop-power word is written; the bank is the hop number modulo 2 and
       the last write of a bin in a hop holds P(r)
   * - ``chirp_done_valid``, ``chirp_done_desc``
     - 1, 52
     - A slot's chirp-path work is complete: one cycle after its last
       ``obs_cv`` write for a complete chirp, or the gap's turn for a gap,
       which can fall among the first ``obs_cv`` writes of the next complete
       chirp
   * - ``obs_ring_valid``, ``obs_ring_addr``, ``obs_ring_data``
     - 1, log2(S) + 7, 49
     - A ring sample is written at address slot x 128 + ring index, real
       part in bits 23:0, imaginary part in bits 47:24, gap flag in bit 48

The chirp descriptor ``chirp_done_desc`` holds the hop number in bits 31:0,
the slow-time sample within the hop in bits 35:32, the TX in bit 36, the gap
flag in bit 37, the gap cause in bits 40:38 (0 none, 1 MISSING, 2 WRONG_TX,
3 CUT_SHORT, 4 OVERRUN, 5 REANCHOR), the clip flags in bits 44:41, the
clutter shift in bits 48:45, first and last ramp of the hop in bits 49 and
50, and in bit 51 whether the slow-time sample is a gap on its last ramp (0
on the other ramp of a large-build sample). The chirp latency is measured to the cycle of a complete chirp's last
``obs_cv_valid``.
