Design review
=============

The architecture was reviewed before design work from the requirements and
the plan alone. Concrete cases were worked through it, and each fault that a
case could show was reported. A second review of the plan added the
cases R2-1 to R2-5. The table keeps each failing case, its severity, the fix
now in the specification, and the test or run that covers it. Every test
named here runs in ``make test`` and passes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Enable is cleared just after a hop's last ramp and set again at once.
       The admitted chirp reaches the clutter filter after the restart, seeds
       the new run, adds to the new hop 0's power and raises a cleared fill
       count, and its hop-end event releases old records into the new run.
     - Serious
     - A start takes effect only when the pipeline is idle (``STATUS.BUSY``
       low, ``START_PENDING`` while waiting).
     - ``test-top-dr-enable-restart`` (stop two cycles after a hop's last
       sample, restart at once), ``test-top-small-enable``
   * - DR-2
     - An occupant falls and lies still. The background absorbs the body,
       CFAR stops detecting it, and the death counter frees the slot during
       the stillness check, so the fall is missed or a newcomer inherits the
       check.
     - Serious
     - A slot in CANDIDATE, STILL_CHECK or ALARM is held: the tracker keeps
       its position and never kills or reuses it.
     - ``test-top-large-fall-held`` (both slots held through stillness,
       alarm), ``test-top-large-held-fade`` (a held slot that CFAR no longer
       detects, alarm), ``test-track_large`` (held slots)
   * - DR-3
     - A slot with an empty or partly filled ring gives total energy 0, a 0/0
       centroid and envelopes at the most negative bin, which reads as a
       fast negative swing followed by stillness, so an empty slot alarms.
     - Serious
     - A column is valid only with a full window of the slot's generation.
       Invalid columns give neutral features and never move the state. Zero
       energy gives zero velocity.
     - ``test-top-dr-partial-ring`` (a slot made live mid-run stays neutral
       until its window is full), ``test-feat_large``
   * - DR-4
     - Large build, TX0 ramp of a slow-time sample missing, TX1 ramp good. The
       beamformer combines the previous sample's TX0 vectors with this TX1
       chirp and writes an unflagged sample with up to pi of phase error.
     - Serious
     - A slow-time sample is a gap when either ramp is a gap (PAIR_GAP). A hop
       whose last sample is a gap gets no tracker update.
     - ``test-top-dr-tx0-missing``, ``test-top-large-pair-gap``
   * - DR-5
     - The timeline anchored on the last accepted strobe, so after one
       missing strobe every later strobe fell outside its window. A
       restarted sequence or a front end that stops mid-ramp stalled the
       timeline for good.
     - Serious
     - The timeline free-runs on the spacing and is re-centred by each
       accepted strobe. Any strobe or the close of the next window cuts an
       acquisition short. Agreeing stray strobes re-anchor it.
     - ``test-top-small-faults``, ``test-top-small-reanchor``,
       ``test-ingest_large``
   * - DR-6
     - The track table was swapped at the hop-end event while the beamformer
       also waited for the pending table. Two swap points made the model
       unwritable and lost a column or beamformed with the next hop's
       geometry.
     - Serious
     - One swap point, when the beamformer starts a hop's first sample,
       gated on the tracker's, the column engine's and the centroids' work
       of the previous hop.
     - ``test-top-dr-slot-reprogram``, ``test-top-small-slot-move``,
       swap handshake assertions in ``rtl/brk_bf_checker.sv``
   * - DR-7
     - A slot reused by a weak newcomer kept the previous occupant's swing
       history, event state, hop maxima and TX1 centroid, giving a false
       candidate fall, lost precision and a phase error.
     - Serious
     - A per-slot generation number advances on birth, death and
       reprogramming, and every unit clears its own state of the slot.
     - ``test-top-dr-slot-reprogram``, ``test-top-trk-small-reuse``,
       ``test-bf_large``
   * - DR-8
     - At one sample set every 30 cycles a large-build hop is 491,520 cycles,
       so an RTL fall scenario of 160 hops is far beyond any test budget.
     - Serious
     - RTL tests drive one sample set a cycle with a short ramp spacing, and
       full-length scenarios run through the model.
     - Every top-level test drives one sample set a cycle and has a cycle
       watchdog; full-length runs go through the model
       (``make model-full-length``)
   * - DR-9
     - With two column banks the third column overwrites the one the feature
       pass is still reading.
     - Minor
     - Three column banks.
     - ``test-top-large-eight-slots`` (all slots live, columns back to
       back) with the bank assertions of ``rtl/brk_stft_checker.sv``
   * - DR-10
     - A 40-bit hop-power word needs a pre-shift that zeroes lanes near the
       noise floor.
     - Minor
     - 56-bit hop-power words.
     - ``test-clutter_large`` and the hop-power comparison of every
       top-level test
   * - DR-11
     - At short ramp spacing the hop-end event reached the tracker, features
       and events after the next hop's load, so a mid-hop threshold write
       applied to its own hop.
     - Minor
     - Each hop uses the set loaded for it, carried with its hop-end event.
     - ``test-top-small-thresholds``, ``test-top-dr-thresholds-short`` (at
       the minimum spacing, writes in the load cycle)
   * - R2-1
     - One scatterer at the centre of a slot's span. Hann-windowed range bins
       next to the peak have opposite sign, so the span sum A - A/2 - A/2
       cancels the target.
     - Serious
     - The span sum alternates sign with the absolute range bin.
     - ``test-top-r2-centre-span`` (ring gain against a float64 coherent
       sum)
   * - R2-2
     - A candidate fall, then a front-end outage. Every sample is a zero gap,
       the columns have zero energy, the stillness timer runs out and an
       alarm is raised without any observation.
     - Serious
     - A column with more gap samples than ``GAP_LIMIT`` is invalid.
     - ``test-top-r2-outage``
   * - R2-3
     - A still target between two angle bins. With steering phase referenced
       to channel 0, each change of angle bin steps the ring phase by up to
       157 degrees and spreads a single Doppler line.
     - Serious
     - Steering weights are referenced to the array centre.
     - ``test-top-r2-angle-change``, ``test-top-r2-large-angle-change``
   * - R2-4
     - A person sits still. Receiver noise is flat over the column, its 10%
       envelope is near -5 m/s and enters the swing history, so a later arm
       movement looks like a fall.
     - Serious
     - Columns below ``FLOOR`` give zero centroid and envelopes and push zero
       into the history.
     - ``test-top-r2-sit-arm``
   * - R2-5
     - The tracker read the held flags while the event unit was still
       deciding the hop, so a slot entering candidate fall in the hop its
       miss limit was reached was killed.
     - Serious
     - The tracker's association for hop h waits for hop h's decisions and
       uses the held flags after them.
     - ``test-top-r2-held-miss`` (a ``DETECT`` write stops all detections
       from hop 6, so both slots reach ``DEATH`` 4 in hop 9, in which slot 0
       enters candidate fall. Slot 1 dies there and slot 0 only after it
       leaves ALARM), ``test-track_large``

Review of the tracker, column scaling and release changes
---------------------------------------------------------

Three later changes to the architecture were reviewed in the same way, from
their specification text alone: the smallest-of CFAR with the minimum range,
peak width, second angle, shadowed slots and gated births of the tracker,
the column exponent taken from the windowed samples, and the channel-vector
groups released only by their own sample. No RTL or model code was read and
no test was run for these rows.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - Small build, gates at reset. Occupant Q, tracked in slot 1, walks
       inbound at angle 0 past a stronger occupant P who stands at range
       bin 40 in slot 0. While Q is within PEAK bins of P, Q's bin is no
       peak, so slot 1 is shadowed and stays at bin 44. When Q's peak comes
       back at bin 36, slot 1 still picks P's detection (distance 4 against
       8), Q's detection lies in both gates and claims nothing, and past bin
       31 no slot is free. Slot 1 stays live on P while P stays near, and Q
       is never tracked again.
     - Serious
     - A shadowed live slot that is not held counts its shadowed runs and
       dies when the count reaches 8 DEATH. Slot 1 is then free, and Q's
       detection claims it once Q is outside slot 0's gate. The full-length
       crossings of both builds still keep both tracks (``make
       model-full-length``).
     - ``test-top-trk-small-shadow`` and ``test-top-large-trk-shadow``
       (the weaker reflector tracked again 13 hops after it leaves),
       ``test-track_small`` and ``test-track_large`` (this case at bin
       level, slot 1 freed and claimed by Q)
   * - R3-2
     - Small build. P has fallen, and slot 0 is held in ALARM at bin 60.
       Caregiver Q, in slot 1, kneels at bin 63 within PEAK bins of P's
       stronger peak. The one detection (60, 0) goes to slot 1 because it is
       not held, and slot 1 moves onto P. When Q walks away, slot 1 keeps
       winning (60, 0), Q's detection at bin 64 lies in both gates, and Q is
       never tracked again.
     - Serious
     - A shared detection goes to the nearest slot, and a held slot picks
       only among the gated detections inside its own span. Slot 0 keeps
       (60, 0), slot 1 is shadowed at 63 and takes (64, 0) when Q walks away.
     - ``test-track_small``, ``test-track_large`` (directed case "held slot
       picks inside its span")
   * - R3-3
     - An occupant walks in with peaks at bins 80 and 85 at one angle. No
       slot exists before the run, so neither detection lies in a gate and
       both claim slots. Each slot keeps its own peak, and after BIRTH runs
       one occupant has two live slots, which the gate rule for births is
       meant to prevent. In the small build this takes both slots.
     - Minor
     - A detection within the range and angle gates of a detection that
       claimed a slot earlier in the same run claims nothing.
     - ``test-track_small``, ``test-track_large`` (directed case "two peaks of
       a newcomer")
   * - R3-4
     - Tracker and release changes merged, small build, TRACK_EN set,
       GUARD 0, TRAIN 1, MAX_DET 8. The T_CV formula gives 1,259 cycles, but
       with the tracker's new detector time Q(h) the next TX0 ramp is
       admitted on time only from 1,262. The formula keeps the old term
       B + GUARD + TRAIN + 36, and the two texts merge without a conflict.
     - Minor
     - The tracker term of T_CV is written through the detector time,
       Q(h) - P(h) + 15. The minimum spacings of both builds (2,761 and
       1,920) stay, because other terms bind.
     - ``test-top-large-at-min-spacing``, ``test-top-large-below-min-spacing``
   * - R3-5
     - Large build, two occupants of equal power in one range bin on angle
       bins 0 and 1. The beam powers have one local maximum that passes
       SECOND, so the tracker gives one detection, although the
       specification says that two occupants in one range bin at different
       angles give two.
     - Minor
     - The specification states that they give two detections when their
       angle bins are not neighbours and the weaker beam power is at least
       SECOND / 16 of the stronger.
     - ``test-track_large`` (directed case "two angles in one bin")

Checked and found sound: the column exponent, FFT widths and shift for an
all-zero column, a single full-scale sample at index 0 (G(0) = 0) or 127
(e = 25) and the largest exponent (e = 35, x = -2^14), the order of energy
codes across L = 0, and channel-vector ownership through a gap in a pair, a
re-anchoring gap and a restart. With the later columns and all slots live,
F(h) + 6 falls at T_end(h) + 4,189 against an L_DEC of 5,120 in the large
build and at T_end(h) + 1,894 against 2,432 in the small build, and the
large build's minimum spacing of 2,761 follows from the release rules with
eight kept peaks.

Review of the one-port clutter stores
-------------------------------------

The clutter filter's move of the background, the hop-power banks and the
channel vectors into one-port RAM with a one-word write holding register was
reviewed in the same way, from the specification and ``doc/clutter.rst``
alone. The first part covered the background store, and the second the
hop-power banks and the channel vectors. Neither found a timing fault. The
rows give the gaps in the text and in the checks that the second part found,
with the fix made since, and the cases that were worked without a fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-7
     - Hop power. The run is stopped inside hop 5 after some complete
       chirps, so no last-ramp descriptor and no ``hp_done`` follow, and a
       new run is started. The text cleared only the seed flags at a run
       start. Had the hop-start flag been decided from the last-ramp
       descriptor, the first complete chirp of the new hop 0 would have read
       bank 0, which holds hop 4's sums, and hop 0's power would have become
       P_4(r) + P_0(r). The text also did not say what clears
       ``hp_bank_busy``.
     - Minor
     - None needed in the RTL, which already works as follows. A chirp
       starts its hop's sum when it is the first complete chirp after a
       reset or a run start, or when its hop number differs from that of the
       complete chirp before it, so a stop inside any hop leaves nothing
       for the next run to add to. ``doc/clutter.rst`` now states this rule
       and defines ``hp_bank_busy``, and the specification states that a cut
       hop counts for no hop of the next run. The checker asserts the rule.
     - ``test-clutter_small``, ``test-clutter_large`` and the ``_macros``
       runs (a run stopped inside hop 1 and one stopped inside hop 0, each
       followed by a new run whose hop 0 power is compared with the model),
       ``test-top-small-stress-runs`` (stops inside hops 2, 4 and 3 of
       either parity) and ``test-top-large-stress-runs`` (stops inside hops
       2, 1 and 1, one between the two ramps of a sample), whose following
       hop 0 power and records are compared with the model
   * - R4-8
     - Hop power. The text said that the bound checker, the proof and the
       required hit of the gap-stepping run cover the background only.
       Hop-power writes wait only at gaps of 1 or 3 cycles between chirps of
       one bank, so that run could pass with no hop-power write held. At a
       hop boundary with a 1-cycle gap, the old chirp still reads and writes
       its bank up to 14 cycles after the new chirp has popped its
       parameters, and no test had to reach that case.
     - Minor
     - The checker tracks every hop-power word from its lane-b point to its
       write (read 10 cycles later unless the chirp starts its hop, one
       write 15 or 16 cycles after it, none lost). ``make formal-clutter``
       already proved this schedule for a chosen word and now also proves
       that no store is read or written while its holding register is full.
       The unit test fails unless a hop-power write is held and a hop
       boundary into each bank comes 1 cycle and 3 cycles after the last
       chirp. ``doc/clutter.rst`` and ``doc/formal.rst`` say what each
       covers.
     - ``test-clutter_small``, ``test-clutter_large`` and the ``_macros``
       runs, ``make formal-clutter``
   * - R4-9
     - Channel vectors. A read that meets a write loses the port with no
       flag, and the text named no assertion that they never meet. Large
       build below the minimum spacing: sample m - 1 is live, and both ramps
       of sample m are gaps (TX0 OVERRUN, TX1 cut short). The specification
       frees no TX0 group at the TX1 gap, because none was taken for sample
       m. A release without this owner check would let TX0 of sample m + 1
       write channels 0 to 3 from a1 + 4N + K, inside the beamformer's pass
       over sample m - 1.
     - Minor
     - The checker asserts ``channel_vector_no_read_during_write`` (no
       beamformer or tracker read in a cycle with a channel-vector write),
       ``one_channel_vector_reader``, and that the tracker reads a hop-power
       bank only while none of its words is owed a write and never while it
       is written or holds a write. ``doc/clutter.rst`` names them. The owner
       check of the early release stays as specified.
     - The assertions in every clutter and top-level test.
       ``test-top-large-stress-strobes`` has a TX1 ramp cut short after a
       live TX0 ramp. ``test-top-large-cv-overrun-cut`` drives a TX0
       OVERRUN and a TX1 ramp cut short in one sample, seven times between
       live samples, and every assertion held in its run at seed 1
   * - R4-10
     - Hop power, no fault in the schedule. Worked: a read and a write in
       one cycle (gaps of 1 and 3 cycles), gaps of 5 and 9 cycles, a hop
       boundary into the other bank, the first complete chirp of a hop with
       and without leading gaps, a hop ending on a gap, the tracker hold
       against a new hop of the same parity at and below the minimum spacing
       and after a hop of gaps, and a reset or a stop in mid-chirp with a
       held write. The tracker's hold ends before the release of the hop's
       last sample, so the admission test on the hold never binds.
       ``hp_done`` at 17 cycles after the last point equals P(h).
     - None
     - None needed
     - ``test-clutter_small``, ``test-clutter_large`` and the ``_macros``
       runs (every hop-power write compared with the model and read back),
       ``make formal-clutter``
   * - R4-11
     - Channel vectors, no fault. Worked: beamformer and tracker reads
       against the writes of the next sample's chirps at the minimum
       spacing, below it with OVERRUN gaps of TX0 and of TX1, at a hop end
       with the tracker holding both groups, with a TX1 ramp cut short, and
       after a reset or stop in mid-chirp. Every admission comes after the
       release of the last live sample before it, and its first write is at
       least 2N + K - 1 cycles later. The recomputed T_CV gives 2,696 and
       2,761 cycles in the large build, as the specification states.
     - None
     - None needed
     - ``test-clutter_small``, ``test-clutter_large`` and the ``_macros``
       runs (every channel-vector write compared with the model and read
       back). The group ownership between units is checked by
       ``channel_vector_no_read_during_write`` in the top-level tests (R4-9)
   * - R4-12
     - Background, no fault. Worked: one background word read and written
       in one cycle, chirps starting 1, 3 or 9 cycles after the previous
       one, gap and seed chirps of both TX, and back-to-back TX0 and TX1
       chirps in the large build. A held write lands in a cycle that no read
       uses, the register holds one word at a time, and the chirps of the
       two TX use disjoint words.
     - None
     - None needed
     - ``test-clutter_small``, ``test-clutter_large`` (gaps of 0 to 9
       cycles, a held background write required), ``make formal-clutter``
   * - R4-13
     - Background, no fault. Worked: a reset in mid-chirp, and a stop and
       start with updates in flight. Each word is written with both lanes
       at once, the reset drops the holding register and the seed chirp
       rewrites every word of its TX. A start waits for ``STATUS.BUSY`` to
       fall, which comes no earlier than the last background write.
     - None
     - None needed
     - ``test-clutter_small``, ``test-clutter_large`` (a reset in mid-chirp
       and runs stopped inside a hop), ``make formal-clutter`` (resets and
       run starts at any cycle)

Review of the shadow limit
--------------------------

The shadow limit of the tracker was reviewed in the same way, from the
documents alone. No RTL or model code was read and no test was run for these
rows.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-5
     - Small build, gates at reset, ``DEATH`` 8, the geometry of R3-1. Slot 1
       is frozen at bin 44 and has been shadowed on P's detection (40, 0) for
       63 runs, and Q's own detection is at (36, 0). In run 64 the shadow
       count of slot 1 reaches 64 and the slot dies. The gates are taken from
       the state before the update, so Q's detection lies in the gates of
       slot 1 (8 bins off) and slot 0 (4 bins off) and claims nothing in
       that run. Tracker and track table timing (Detector and
       association) said that the occupant hidden by the slot can claim it
       at once.
     - Minor
     - Tracker and track table timing now says that a slot freed by its
       shadow count can be claimed in the same run only by a detection
       outside every gate before the update. Q claims a slot in the first
       run in which its detection lies in no gate of a slot taking part. The
       specification already said so and is unchanged.
     - ``test-track_small``, ``test-track_large`` (directed cases "slot
       shadowed until it dies", claimed in the run of its death, and "slot
       shadowed until it dies inside a gate", claimed two runs later, when
       Q leaves slot 0's gate)
   * - R4-6
     - The specification did not say what becomes of a tracked slot's state
       across hops in which the slot is manual or ``TRACK_EN`` is clear.
       Slot 1 is tracked with a shadow count of 63 at ``DEATH`` 8, and
       ``SLOT_CFG[1].MANUAL`` is set for a few hops and cleared, or
       ``TRACK_EN`` is cleared and set. Kept, the slot comes back live at
       its old position and dies on its first shadowed run. Freed, it comes
       back free.
     - Minor
     - A slot that is manual in a hop's set, and every tracked slot of a hop
       with ``TRACK_EN`` clear, is free in the tracker's state after that
       hop with all counts at zero. A reading of ``brk_track`` and of the
       model showed that both already clear this state at the swap, so only
       the specification changed.
     - ``test-track_small``, ``test-track_large`` (directed cases "shadowed
       slot made manual" and "tracker switched off with a shadowed slot")

Review of the register file and the coverage gate
-------------------------------------------------

A review of the release RTL against the requirements found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RG-1
     - Block idle and stopped. The setup phase of a read of ``ID`` is in
       cycle c, ``rst_n`` is low from c + 1 to c + 4 with the access phase
       held, and the transfer completes in c + 5. It returned 0 with
       ``s_apb_pslverr`` low. A held read of ``CLUTTER`` returned 0, a held
       read of the unmapped word 0xFFC raised no error, a held write of 1 to
       ``CTRL`` completed without error but started no run, and a held write
       to ``RAMP_SPACING`` took effect. The setup-phase registers were
       cleared by the reset while the other writes were decoded in the
       access phase.
     - Serious
     - An access phase whose setup phase was not seen since the reset
       completes with ``s_apb_pslverr`` high, read data 0 and no effect
       (specification, Reset). The regs checker asserts it
       (``a_held_response``, ``a_held_no_write``).
     - ``test-regs-spec-reset-held-small``,
       ``test-regs-spec-reset-held-large``, ``formal-regs``, ``make
       synth-unit UNIT=brk_regs BUILD=large`` (worst slack +703.9 ps, on
       ``run_start``)
   * - CG-1
     - The coverage report printed whether each build met the 90% goal but
       failed only on a stale exclusion or a failed coverage run. A build at
       80% of its lines, or a test-plan cover point or checker cover
       property with no hit, still passed ``make coverage`` and ``make
       check``.
     - Sign-off gap
     - The report fails below 90% of the lines or branches of either build
       or of both merged, and when a cover point of
       ``dv/cov/cover_points.txt`` or a cover property in the data has no
       hit. The testbench's counts are read from the logs of the coverage
       runs.
     - ``make coverage`` and ``make check``, which end in this report. On
       seven top-level tests it failed as it must (Known issues), and the
       whole suite has not been run with it

Review of the room rule of the slot queue
-----------------------------------------

The room condition that holds a slot's issue while the clutter filter keeps
eight descriptors (TL-4) was reviewed from the requirements, the plan and the
specification alone, with a cycle-by-cycle replay of the specification's
rules written for the review. The replay ran 3,000 random runs below the
minimum spacing and 400 at or above it in both builds, with no deadlock and
never more than eight descriptors held. At the minimum spacing the clutter
filter held two descriptors at most, so the condition never binds there and
no latency changes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - Large build, ``RAMP_SPACING`` 548, ``RAMP_TOL`` 64, ``REANCHOR`` 2.
       A TX1 chirp waits for its channel-vector group while OVERRUN and
       MISSING gaps queue behind it, and a stray strobe re-anchors in the
       cycle in which a window closes. From then on ten slots are resolved
       and not issued. The specification did not state the depth of the
       slot queue, so this could not be checked against it.
     - Minor
     - The specification states that the slot queue holds 16 slots and why
       no more than eleven ever wait (Queue limit). The ingest checker
       asserts that it never holds more than 16.
     - The checker's assertion in every unit and top-level test. No test
       drives this case.
   * - R5-2
     - Large build, ``RAMP_SPACING`` 532, ``RAMP_TOL`` 5. Slot 104 waits for
       room while eight descriptors are held, the first count is 1 and the
       sample count 4, and the window of slot 105 opens. The sentence that
       came with the room rule said that the first count holds the windows
       while the clutter filter is full.
     - Minor
     - The sentence now says that the slots behind a slot waiting for room
       are bounded by both counts, as behind a chirp waiting for its
       read-out.
     - Specification only
   * - R5-3
     - Large build, ``RAMP_SPACING`` 530, ``RAMP_TOL`` 32, ``REANCHOR`` 3.
       The re-anchoring run reaches three strobes in a cycle that the queue
       limit holds, and grows while later strobes also fall in held cycles.
       The specification does not say whether a longer run re-anchors on its
       first strobe in a cycle that is not held.
     - Minor
     - None in this change, because the wording predates it. Listed
       (``doc/known_issues.rst``, Re-anchoring after a held cycle).
     - None
   * - R5-4
     - Large build, ``TRACK_EN`` with eight kept peaks, ``GUARD`` 7,
       ``TRAIN`` 15, sample sets on even cycles, strobes 2,761 cycles apart
       (the minimum spacing). The first chirp of each hop completes one
       cycle sooner after its strobe than the others and waits one cycle for
       its channel-vector group, so its chirp latency is 2,094 cycles instead
       of 2,093. With ``MAX_DET`` 7 and one sample set every five cycles the
       wait is three cycles. T_CV does not allow for the phase of the strobe
       against the sample sets.
     - Serious
     - None in this change, because the formula predates it. Listed
       (``doc/known_issues.rst``, Minimum spacing at a sample interval above
       one).
     - None

Findings of verification
------------------------

Verification of the RTL against the model found the faults below. Each was
fixed at its cause, and the test that found it now passes.

.. list-table::
   :header-rows: 1
   :widths: 6 44 30 20

   * - No.
     - Failing case
     - Resolution
     - Test
   * - V-1
     - With the power of a column under the outer taper of the window (a
       still occupant, then an arm movement in the newest hop), the column
       peak was only a few thousand units after the fixed 14-bit rounding,
       and a bin 34 dB below it was 1.0 dB off float64.
     - The column shift follows the energy of the windowed input, and the
       column carries the scale g = 2e + s (specification changed).
     - ``test-top-r2-sit-arm``, ``test-model-parseval``
   * - V-2
     - The feature pass took the shift of a column's moments from the
       previous column's exponent when the column engine signalled the end of
       the column a few cycles after its last bin. The total overflowed, and
       both envelopes fell at -14 bins.
     - The preparation of a column waits until both its sums and its column
       information are in.
     - ``test-top-small-thresholds``
   * - V-3
     - Enable cleared between a hop's end and the next hop: the tracker kept
       a table waiting for a swap that never came and reported busy forever,
       so the next start never took effect.
     - A table waiting for its swap does not count as busy.
     - ``test-top-dr-enable-restart``
   * - V-4
     - A tentative slot showed its position in the track table, so the
       beamformer and the records used it before the slot was live.
     - A slot that is not live holds range start 0, span 1 and angle 0
       (specification states it).
     - ``test-top-trk-small-two``, ``test-top-large-trk-occupants``
   * - V-5
     - A live slot that died and was claimed again in one tracker run kept
       its generation, so the newcomer inherited the swing history and event
       state.
     - The swap gives such a slot a new generation.
     - ``test-top-trk-small-reuse``
   * - V-6
     - Started from unknown register values, the column engine's frame-start
       flags were unknown while idle and reached the FFT core's control.
     - The flags are reset and qualified by their valid bit.
     - ``test-top-small-static-x``
   * - V-7
     - A reset of a single cycle in mid-traffic left the ports as specified,
       but assertions of the register, tracker, feature and column-engine
       checkers fired in the cycle after it.
     - The disable condition of a concurrent assertion reads ``rst_n`` after
       the clock edge, so an attempt that started in the reset cycle ran on.
       Each checker now also disables on ``rst_n`` as sampled by a flop.
     - ``test-regs-spec-reset-short-small``,
       ``test-regs-spec-reset-short-large``
   * - V-8
     - ``CTRL.ENABLE`` cleared with its access phase in the cycle of a hop's
       last sample set or the cycle after: the hop-end event reached the
       event unit, but the stop cleared the slot queue before the last chirp
       was admitted to read-out. The hop's feature sets never came, so no
       record left and ``STATUS.BUSY`` stayed high for good.
     - The slot queue drains after a stop, so every slot resolved before it
       is read out, and the stop aborts the bank of the acquisition it drops
       (specification states it). A stop from one cycle before to three
       cycles after the hop end was run.
     - ``test-regs-spec-stop-at-small``, ``test-regs-spec-stop-at-large``,
       ``test-regs-spec-stop-after-small``,
       ``test-regs-spec-stop-after-large``
   * - V-9
     - The register header gave the column scale g five bits
       (``BRK_EVT1_EXP_BITS``, ``BRK_SPEC1_EXP_BITS``), so software decoding
       it lost the upper two bits of its range of -52 to 30.
     - Both widths are 7, as in the specification.
     - ``test-regs-header``
   * - V-10
     - A start waiting for ``STATUS.BUSY`` to fall: one ``STATUS`` read
       returned START_PENDING with BUSY and RUNNING low, and a write of 0 to
       ``CTRL.ENABLE`` in the cycle in which RUNNING was first read, or one
       cycle earlier, left every slot generation advanced with no run. The
       start was decided in one cycle, while the units started and RUNNING
       rose in the next, and the track table was rebuilt one cycle later
       still.
     - The start cycle is the cycle after the decision. The run-start set is
       loaded at the decision, the track table is rebuilt and every unit
       starts in the start cycle, and a write of 0 in the start cycle gates
       the start off. ``STATUS`` returns RUNNING and START_PENDING as they
       stand in the access phase (specification states it).
     - ``test-regs-spec-start-small``, ``test-regs-spec-start-large``,
       ``test-regs-spec-cancel-small``, ``test-regs-spec-cancel-large``
   * - V-11
     - Large build at a spacing of 2,800: a TX1 ramp cut short by the next
       strobe became a gap only at that strobe. The gap sample's beamformer
       pass held the TX0 channel-vector group to its end, so the next TX0
       chirp waited 92 cycles for admission and its chirp latency grew,
       although a gap sample reads no channel vectors.
     - The issue of a TX1 gap frees the TX0 group taken for its own sample
       (specification, Below the minimum spacing, and the paced model). The
       channel-vector ownership checker counts the sample as read at that
       issue. T_CV is unchanged.
     - ``test-top-large-stress-strobes``, ``test-model-timeline``
   * - V-12
     - A start written two cycles after a stop in the cycle of hop 0's last
       sample set: ``BUSY`` read low from cycle F, as Busy after a stop
       gives, but a ``STATUS`` read with its access phase in F returned
       START_PENDING with RUNNING low, and the run started in F + 1. The
       start was decided in the first cycle with ``pipeline_busy`` low and
       took effect one cycle later, so an idle start also came one cycle
       after the specification's.
     - The run starts in the first cycle with ``CTRL.ENABLE`` set and
       ``pipeline_busy`` low, and a write of 0 there still cancels it. The
       selection of ``CTRL`` for a write is registered in the setup phase to
       keep the address compare off ``run_start``. RUNNING and START_PENDING
       are formed in the access phase of the read, and the active set follows
       the shadow while a start waits, so the run-start set is in place in
       the start cycle. The specification was not changed.
     - ``test-regs-spec-busy-start-small``,
       ``test-regs-spec-busy-start-large``, ``test-regs``, ``formal-regs``
   * - V-13
     - Large build at spacings of 1,100 and 1,150 cycles, with the TX0 chirp
       complete and the TX1 ramp an OVERRUN gap in hop 2 sample 5 and hop 4
       sample 8. The gap was issued one cycle after the TX0 admission and
       1,067 cycles before that chirp's first channel-vector write, and it
       freed the TX0 group as specified. The next TX0 chirp, admitted at the
       read-out limit, wrote the group during the beamformer's pass over the
       gap sample, which read no channel vectors, and the checker's
       ``a_cv_write_after_reads`` fired. The checker matched a TX1 gap only
       against the sample already written into the group. In the same run
       the hop power of hop 4 differed, because hop 5 began with a gap one
       cycle after hop 4's last complete chirp and the testbench scored the
       hop at that descriptor, from a snapshot taken after the chirp before.
     - Neither was a fault of the RTL. The checker also matches a TX1 gap
       against the TX0 admissions still waiting for their first write, and
       a chirp so marked owes the beamformer no read. The testbench scores a
       hop's power only after the snapshot that follows the hop's last
       complete chirp. A copy of the RTL whose early release skipped the
       owner check still made the assertion fire in the same test, at hop 2
       sample 12.
     - ``test-top-large-cv-overrun-cut``
   * - V-14
     - Minor. A manual slot 0 on a walker reached MOTION (``MOTION_ON`` and
       ``MOTION_OFF`` 0x6000), and ``SLOT_CFG[0]`` was written with MANUAL 0
       during hop 8, so the swap of hop 10 left the slot free with a new
       generation. ``SLOT_STATE[0]``, read every 150 cycles, returned
       0x10000210 (not live, generation 2, MOTION) from that swap until the
       slot's decision of hop 10. With slot 0 in ALARM when MANUAL was
       cleared it returned 0x10000244 (not live, HELD, ALARM), and bit 0 of
       ``ALARM_SLOTS`` stayed set for about a hop. The records were right.
       The event unit applied the rule for a new generation or a slot that
       is not live only when the slot's next feature set arrived, and drove
       the slot outputs straight from its state flops.
     - The event unit returns a slot to MONITOR with both counters zero, HELD
       clear and its ``ALARM_SLOTS`` bit clear at the end of the swap cycle
       that gives it a new generation or leaves it not live, and the
       decision stage reads that state. The specification gives the update
       cycle of every field of ``SLOT_STATE`` and ``ALARM_SLOTS`` (Events).
       The held flags that the tracker reads after each hop's decisions do
       not change, and the records do not change.
     - ``test-top-small-slot-state-swap``,
       ``test-top-large-slot-state-swap``, ``test-event_small``,
       ``test-event_large``, ``formal-event``

Faults found at the ports
-------------------------

Runs at the top-level ports found the faults below in the ingest timeline,
the beamformer's sample queue, the clutter filter's descriptor FIFO and the
tracker's run condition, and one in the register file's checker. Each was
fixed at its cause, and the specification and the model were changed with it
where the rule itself changed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TL-1
     - Large build, reset values but one manual slot, ``RAMP_SPACING`` the
       minimum plus 200, ``RAMP_TOL`` 64. Two hops of alternating ramps,
       then slot 64 gets no ramp and from slot 65 on the front end restarts
       at TX0 on the same grid. All 128 later ramps became WRONG_TX gaps,
       with no EARLY and no REANCHOR, and no chirp was accepted again. A
       strobe in a window with the wrong TX index made its slot a gap and
       never reached the stray run.
     - Serious
     - After its slot becomes a WRONG_TX gap, the strobe takes part in
       re-anchoring as a stray strobe does, without EARLY. A run it
       completes re-anchors on the next slot (specification changed,
       Strobes and slots and Re-anchoring).
     - ``test-top-large-tx-restart``, ``test-ingest_large`` (TX restart),
       ``test-ingest_small`` and ``test-ingest_large`` (wrong-TX run)
   * - TL-2
     - ``RAMP_SPACING`` 0xFFFFF, ``RAMP_TOL`` 2. After a TX0 anchor in cycle
       a, the next strobe came in a + 0x100005. No MISSING and no EARLY
       followed, the strobe was accepted as slot 1, and every later chirp
       was shifted. The window age stopped at 2^20, below the close
       age SP + TOL + 1, and the age of the stray run stopped there too.
     - Serious
     - Both ages are 23 bits and stop at 2^21, above every close and
       agreement edge. The ingest checker asserts that the window age never
       reaches the stop.
     - ``test-top-small-long-spacing``, ``test-ingest_small`` and
       ``test-ingest_large`` (long spacing)
   * - TL-3
     - Either build, every slot manual, ``RAMP_SPACING`` 60, ``RAMP_TOL`` 2,
       one TX0 ramp to anchor and then no strobes. A MISSING gap every 60
       cycles filled the beamformer's eight-sample queue faster than one
       pass, and the queue dropped the next push. That hop never got its
       column pass, and the event unit waited for it: after a stop BUSY
       stayed high and a new start left ``STATUS`` at 0xA, and without a
       stop ``LAST_HOP`` stayed 0 through six regular hops.
     - Serious
     - No window opens and no re-anchoring takes place while five or more
       slow-time samples are resolved and not yet started in the beamformer
       (specification changed, Below the minimum spacing, Queue limit). The
       queue takes every push, and the checkers assert that at most eight
       samples wait and that no push meets a full queue.
     - ``test-top-small-bf-overflow``, ``test-top-large-bf-overflow``,
       ``test-top-small-bf-overflow-stop`` and
       ``test-top-large-bf-overflow-stop`` (BUSY after the stop, then a new
       start), ``test-ingest_small`` and ``test-ingest_large`` (sample limit)
   * - TL-4
     - Large build, reset values except ``RAMP_SPACING`` 556 and
       ``RAMP_TOL`` 4, all eight slots manual (range start 10 s, span 8,
       angle 0), ramps every 556 cycles with alternating TX. The chirps
       waited for their read-out, 2N + 1 cycles apart, and the slots that
       resolved meanwhile became OVERRUN gaps issued behind them. While the
       chirp of slot 5 was still in its clutter pass, the gap of slot 13
       became the ninth descriptor in the eight-entry FIFO of
       ``brk_clutter`` and overwrote its head. No record or column left the
       block again, and after a stop ``BUSY`` stayed high until a reset.
       Every spacing from 539 to 600 cycles did the same.
     - Serious
     - ``brk_ingest`` counts the descriptors it has issued until
       ``brk_clutter`` returns each one with ``chirp_done``, and issues a slot
       only while fewer than eight are held. A slot that waits for room holds
       the slot queue, and the queue limit holds the windows (specification
       changed, Below the minimum spacing, Slot queue). The other FIFOs and
       queues of the block were then checked against the specification's
       rules by reading the RTL. Each has a room check, drops whole items with
       an error, or is bounded by those rules.
     - ``test-top-large-desc-queue``, ``test-top-large-desc-queue-chirp``
       (chirps delayed for room), ``test-top-large-desc-queue-stop`` (a stop
       while a slot waits for room, ``BUSY``, then a new start),
       ``test-ingest_small`` and ``test-ingest_large`` (clutter filter full,
       stop while full), ``formal-ingest``
   * - P-1
     - Either build, ``TRACK_EN`` with ``MAX_DET`` 2, ``BIRTH`` 2 and
       ``DEATH`` 8, one walker at 1 to 3 m, ramps at the minimum spacing
       plus 50, and no ramp in the last slot of any hop (slot 15 of 16, or
       31 or 30 of 32 in the large build). Every column holds 8 gap samples,
       below ``GAP_LIMIT`` 16, and is valid, but the tracker was skipped on
       every hop because the last sample was a gap, so no slot was ever born
       and no record or column carried the walker. With a middle ramp of
       each hop lost instead, the walker had a slot by hop 2.
     - Serious
     - The tracker runs for every hop with ``TRACK_EN`` and at least one
       complete slow-time sample, on the hop power of its complete chirps
       and the latest complete chirp of each TX. The hop-end event carries
       whether the hop has a complete sample. A channel-vector hold keeps
       every chirp of a later hop from admission until the hop power is
       complete and the beamformer has ended sample 14, which is early
       enough that nothing waits at or above the minimum spacing and late
       enough that no such chirp writes before the tracker's last read
       (specification changed, Gaps, Tracker and Below the minimum spacing).
     - ``test-top-trk-small-last-gap``, ``test-top-large-trk-last-gap``,
       ``test-top-large-trk-last-gap-hold`` (the hold below the minimum
       spacing), ``test-track_small``, ``test-track_large``,
       ``test-ingest_small``, ``test-ingest_large``
   * - P-2
     - Either build, checkers bound. After a reset, a read of ``ID`` drives
       ``pwdata`` 0 in its setup phase and 1 in its access phase, with
       ``pstrb`` 0 in both. The read returned the ID value without
       ``pslverr``, but ``a_transfer_held`` failed, because it required the
       data and strobes of every transfer to hold, reads included. APB4
       gives ``pwdata`` no value in a read, so every top-level run with such
       a requester failed at its first register read. The register-file
       proof assumed the same wider rule.
     - Minor
     - ``a_transfer_held`` checks the address and direction of every
       transfer, and ``a_write_held`` the data and strobes of a write only.
       The proof assumes the data and strobes of writes only. No RTL logic
       changed (``doc/registers.rst``, Run control).
     - ``test-regs-spec-read-data-small`` and ``-large``,
       ``test-top-small-enable-read-pwdata``,
       ``test-top-large-start-read-out-read-pwdata``, the
       ``test-regs-apb-rule-*`` runs (the narrower rule still fails each
       faulty transfer), ``formal-regs``

Timing across unit boundaries
-----------------------------

A synthesis with the nine units kept as instances, as the unit layouts see
them, found the crossing path below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - UB-1
     - Small build, units kept: the phase of ``brk_track`` through its
       ``busy``, ``pipeline_busy``, the start of ``brk_regs``, ``run_start``
       and the hop-event logic of ``brk_ingest`` back to the phase and the
       slot entries of ``brk_track``, -324 ps of slack at a period of
       1,666 ps. Large build, the APB strobe through ``run_start`` and the
       hop event to the ``cfg_reg`` of ``brk_track``, -261 ps. The
       timeline's hop end reached the tracker's registers in the same cycle.
     - Serious
     - The hop events leave ``brk_ingest`` from registers. The tracker takes
       ``run_start`` itself and the registered hop end on ``hop_end_*``, and
       keeps the cycles of ``cv_hold``, ``busy`` and the swap handshake from
       its phase in the event cycle. The event unit takes the event without
       a register of its own. No cycle changes at the ports. The paths
       through ``run_start`` still cross units in one cycle (L-1).
     - ``make pnr-join BUILD=small`` and ``BUILD=large`` (L-1),
       ``test-track_small``, ``test-track_large``, ``test-event_small``,
       ``test-event_large``, ``test-ingest_small``, ``test-ingest_large``,
       ``formal-event``, ``formal-ingest``, and every top-level test, which
       holds the port cycles to the model

Findings of layout sign-off
---------------------------

The unit-by-unit layout was checked against the requirement that the block
meets setup and hold at both corners, not only each unit. ``make pnr-join`` is
not part of ``make test``, and the rows below name the runs that cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L-1
     - Every unit layout is timed against 400 ps port budgets, so a path that
       crosses units through logic on both sides was covered only by those
       budgets. The start of a run passes from the APB ports and from
       ``pipeline_busy`` through ``brk_regs`` and ``brk_ingest`` into
       ``brk_track``, ``brk_feat`` and the other units that load a start
       state. Each unit on the path may spend 1,226 ps of the 1,626 ps, and
       only the synthesis of the flattened design timed it.
     - Serious
     - ``make pnr-join`` times the routed units of a build together under
       the top at both corners, and ``make pnr-report`` fails on their
       negative slack. On the layouts of the present RTL both builds meet
       hold at both corners and setup at the fast corner, and miss setup at
       the slow corner. The miss and its worst path are listed
       (``doc/known_issues.rst``, Joined timing at the slow corner).
     - ``make pnr-join BUILD=small`` and ``make pnr-join BUILD=large``, then
       ``make pnr-report``
   * - L-2
     - Small build, joined timing at the slow corner. After the repair of the
       descriptor hold in ``brk_ingest`` (commit ``bac8df9``) the worst setup
       slack fell from -1,224.9 ps to -1,281.6 ps, and from -526.4 ps to
       -680.1 ps with pins alone on the nets between layouts. ``run_start``
       crossed ``brk_ingest`` to ``cfg_load`` in the same cycle, so the worst
       path ran from the hop-event register of ``brk_ingest`` through
       ``busy`` of ``brk_track``, ``pipeline_busy`` and the start decode of
       ``brk_regs`` to ``run_start``, back through ``brk_ingest`` and into the
       active set of ``brk_regs``. Its length moved with each synthesis of
       ``brk_ingest``.
     - Minor
     - ``brk_ingest_timeline`` gates its events and its reset with ``run``
       alone. A start comes only while ``run`` is low, so ``run_start`` added
       nothing to that gating. ``run_start`` now reaches no output of
       ``brk_ingest`` in the same cycle, only registers.
     - ``make pnr`` on commit ``0161b08`` (27 layouts, each passing its
       checks), ``make pnr-join BUILD=small`` and ``BUILD=large``, and ``make
       pnr-report``, which fails on the joined slack as listed. Joined WC
       setup slack -850.2 ps (small) and -1,172.6 ps (large), -322.4 ps and
       -538.3 ps with pins alone.
   * - L-3
     - Joined timing at the slow corner, both builds. Most failing paths
       crossed a unit or piece boundary through logic on both sides: the
       busy look-ahead of ``brk_track`` on the hop-end event, the OR of the
       busy flags in ``brk_rsp``, the start decode of ``brk_regs`` and the
       start loads of every unit (-1,172.6 ps large, -850.2 ps small), the
       detector start formed in the ``brk_track`` rest, the channel-vector
       hold look-ahead, the renewal mask of the held flags, the re-anchoring
       load from the strobe ports, and weak output drivers, because the unit
       layouts saw no load on their outputs.
     - Serious
     - The busy flags, the hold and the held flags leave their units from
       registers, with the event-cycle terms formed in ``brk_ingest`` and
       ``brk_track``. ``brk_regs`` forms the busy OR and decodes the CTRL
       write in the setup phase. Every unit loads only its APB-visible state
       from ``run_start`` and clears the rest one cycle later.
       ``brk_track_cfar`` forms its own start, the angle read address is a
       register, ``cfg_load`` comes from registers and the strobe ports, and
       the constraints load every output with the 200 um wire. No port moves
       a cycle.
     - ``.ci/run`` on commit ``ce6e285`` with the start cases of
       ``dv/tb/start.mk``; layouts of every unit, ``make pnr-join`` and ``make
       pnr-report`` (``doc/layout.rst``, Results): WC setup -251.0 ps
       (small) and -398.7 ps (large), still listed as missed
       (``doc/known_issues.rst``).
