Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built or a weakness found by a test or by reasoning, with its reason. A
row of the kind "Failing test" names its make target. That test still runs in
``make test``, and its failure does not fail the run, but its pass does, so
that the row is removed once the cause is fixed. A test named in a row of any
other kind is not excused.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Item
     - Kind
     - Reason
   * - Channel-vector reads in a write cycle
     - Weakness
     - The channel vectors are kept in one-port RAM, and a write takes the
       port from a read in the same cycle. The group ownership of the
       specification keeps the reads of the beamformer and the tracker out of
       the cycles in which ``brk_clutter`` writes. The checker of
       ``brk_clutter`` asserts this (``channel_vector_no_read_during_write``)
       in every unit and top-level test, but no proof covers it, and a read
       that met a write would return the data of the previous read with no
       flag. The ownership depends on the owner check of the early release
       after a TX1 gap in ``brk_ingest_desc``, and on the tracker's hold (next
       row). ``test-top-large-cv-overrun-cut`` drives seven large-build
       samples whose TX0 ramp is an OVERRUN gap and whose TX1 ramp is cut
       short, each between live samples. In its run at seed 1, on RTL older
       than commit ``d68c101``, the assertion held, and the model kept the
       next TX0 chirp waiting for the release of the live sample before the
       gap by 273 to 1,109 cycles. Only at hop 2 sample 13 (1,109 cycles)
       would a release without the owner check have put that chirp's first
       writes inside the beamformer's pass. At the other six samples it would
       show only as an admission that differs from the model. A copy of the
       RTL whose early release skipped the owner check was run once on that
       case at seed 1. This assertion and ``a_cv_write_after_reads`` of the
       top-level checker both fired at the write into the TX0 group of hop 2
       sample 12, the live sample before the gap at sample 13.
   * - Margin of the tracker's channel-vector hold
     - Weakness
     - For a tracked hop whose last sample is a gap, ``cv_hold`` admits the
       chirps of later hops again from H(h), before the tracker has read that
       hop's channel vectors. The reads end at most 666 cycles (small build
       203) after H(h), and a chirp admitted at H(h) writes its first channel
       vector 1,068 cycles (549) after its admission, so only the pipeline
       latency keeps the write behind the reads (``doc/track.rst``,
       Channel-vector hold). The top-level checker asserts the outcome
       (``a_cv_trk_hold`` and ``a_cv_trk_hop_chirps`` in
       ``rtl/brk_rsp_checker.sv``), and no proof covers it. A later change of
       the read-out, clutter or angle latency that closes the margin would
       show only in simulation.
   * - Envelopes of a flat cumulative spectrum
     - Weakness
     - The envelopes are found on exact sums of the column bins, so they
       differ from float64 only through the bins' own error. Where the
       cumulative power stays within that error of the 10% or 90% level over
       two bins or more, an envelope can still land more than one bin from
       float64. ``make model-envelope-margin`` measures this on the full
       columns of every case in ``dv/tests/cases``. On the cases of commit
       ``eb580b2`` the bins moved the cumulative power by up to 3.3 parts in
       10^5 of the total, float64 crossed a level by as little as 1.8 parts
       in 10^5, and all 1,218 envelopes equalled float64. The smallest margin
       lies below the largest error, so a case with a flatter cumulative
       power could miss. The 39 cases added and the 61 changed since have not
       been measured.
   * - False alarms per 50 non-fall activities on the evaluation set
     - Missed target
     - Two attempts have been made, each with reset values chosen on the
       tuning set and one ``make detect`` run of the evaluation set. The
       first gave 3.3 false alarms per 50 in the small build and 23.8 in the
       large build, with 44 of 44 falls alarmed. The second, with ``FLOOR``
       at ``MOTION_ON`` and ``CAND_TIMEOUT`` at 150 hops, gave 1.7 (2 in 60)
       and 10.7 (9 in 42) against at most 1, with 26 of 26 and 17 of 18 falls
       alarmed. The false alarms of the tuning runs started as a candidate
       on a walker whose swing reached ``FALL_SWING``, and the held slot then
       counted the stillness of the place the walker left (the weaknesses
       below). Both attempts, and the tuning runs that the rows below cite,
       ran while the plant's bodies breathed along their heading. On the
       present plant, whose bodies breathe along the torso normal, the
       second attempt's values give 3.3 (4 in 60) and 9.5 (8 in 42) false
       alarms per 50, from lying on a bed in both builds and a walk and a
       slow slump in the large one, with 24 of 26 and 17 of 18 falls alarmed
       (``make detect``, ``doc/verification.rst``, Figures). Their traces
       have not been analysed.
   * - Stillness of an empty place
     - Weakness
     - STILL_CHECK counts every hop whose energy is below ``STILL_ENTER``,
       and noise alone is below it. A slot that becomes a candidate while a
       walker passes is held in place, so when the walker leaves it counts
       stillness and raises an alarm after ``STILL_HOPS``. The tuning runs
       showed this on fast walks in the large build. A lower energy bound
       would not help, because after the clutter filter a person lying still
       leaves the energy of an empty place (codes near 0x5700 for both in the
       tuning runs).
   * - Candidate again after its timeout
     - Weakness
     - A candidate that reaches ``CAND_TIMEOUT`` returns to MOTION, but its
       swing history still holds the recession, so it becomes a candidate
       again on the next hop and is held again. The timeout therefore frees a
       walker's held slot for one hop only. In the confirmation run of the
       tuning set at the reset values (``doc/verification.rst``, Detection
       figures), every timeout in ``tune-large-walk-01`` (a walk at 0.99 m/s)
       went back to CANDIDATE at once, and that scenario gave four false
       alarms. The event rules have no way to clear the history or to hold
       off a new candidate for 16 columns.
   * - Swing of fast walks and of distant falls in the large build
     - Weakness
     - On strong columns a walk at about 1 m/s reached swings of 17 to 27
       bins in the large-build tuning runs, as large as those of falls (15 to
       21 bins), probably because far from the sensor walking moves along
       the line of sight and falling mostly across it. A fall at 6.3 m
       (``tune-large-fall-beside-walker-02``) never passed 14 bins and was
       missed. No single ``FALL_SWING`` separates the two.
   * - Drops under random backpressure
     - Weakness
     - The model keeps or drops every record and column from its entry cycle
       when each sink follows its stall windows alone, and the stall-edge
       cases check this beat by beat. With random backpressure the ready
       pattern is drawn in the testbench, so the model still bounds the FIFO
       fill and refuses an item that the bounds cannot decide
       (``doc/model.rst``, Limits). The stress cases with random
       backpressure therefore use seeds on which the model decides every
       item.
   * - Set cycles of the timeline errors in the model
     - Weakness
     - The model sets MISSING, EARLY, WRONG_TX, CUT_SHORT, OVERRUN, STRAY,
       REANCHOR and PAIR_GAP in the cycle of their cause and CLIP in the
       cycle of the chirp's last sample set, one and two cycles before the
       set cycles of ``doc/interface.rst`` (Status and errors). Its final
       status is therefore wrong for a case that places a W1C write in the
       set cycle of one of these errors, or for CLIP in the cycle before it.
       No model case does, and the register cases
       (``test-regs-spec-w1c-small``, ``test-regs-spec-w1c-large``) check the
       rule from the ports.
   * - Hop without a pending-hop entry
     - Test gap
     - No test reaches a hop that finds both pending-hop entries taken, and
       the rules of the specification keep it from happening. A hop finds
       both taken only if T_end(h) - T_end(h - 2) < L_DEC + 4S - 4, which is
       5,148 cycles in the large build and 2,436 in the small build. The
       queue limit takes up a hop's last slot only while fewer than five
       samples wait for the beamformer, so samples 0 to 9 (large) or 0 to 7
       (small) of the hop have started by T_end(h), and the first sample of a
       hop starts after F(h - 1) + 4. Hence T_end(h) - T_end(h - 2) is above
       18,560 and 3,922 cycles at any ``RAMP_SPACING``. This bound was worked
       out by reading the rules and the RTL, and no proof covers it. The
       all-gap runs at a spacing of 60 cycles of both builds, the case nearest
       the bound, reached two entries taken at most. The hop's ``EVT_DROP``
       set cycle, its count beside a record dropped in the same cycle and its
       term in the fall of ``BUSY`` after a stop are specified from the RTL,
       and no test runs them. Such a hop would also get no
       ``decisions_done`` pulse (``doc/event.rst``, Overload), while the
       Decide phase of ``brk_track`` waits for one after every hop with a
       tracker run (``decided_reg``), so only a reset would end the run if
       the bound were ever broken.
   * - Re-anchoring after a held cycle
     - Weakness
     - The specification says that the timeline re-anchors when a run reaches
       the length given by ``REANCHOR`` and that no re-anchoring takes place
       in a held cycle, but not what happens when the run reaches that length
       in a held cycle and grows in later ones (``doc/design_review.rst``,
       R5-3). ``brk_ingest_timeline`` re-anchors on the first strobe in a
       cycle that is not held that leaves the run at ``REANCHOR`` strobes or
       more, and stops the run's length at 15. The specification has not been
       changed to say so, and no test drives the case.
   * - Re-anchoring load on the window slot itself
     - Test gap
     - A re-anchoring strobe that resolves the first slot of a hop as the
       window slot W, before its window opens, loads that hop's set. No unit
       or top-level test drives this case. With that load term removed from
       ``cfg_load``, ``test-ingest_small``, ``test-ingest_large``,
       ``test-top-small-reanchor``, ``test-top-large-tx-restart`` and the
       stress strobe and timeline tests of both builds still pass. The
       re-anchoring loads on W+1 and W+2 are driven.
   * - Minimum spacing at a sample interval above one
     - Weakness
     - T_CV, a term of the minimum spacing, takes the chirp's N-th sample set
       a fixed time after its strobe. With one sample set every Ti cycles that
       time varies by up to Ti - 1 cycles, so at exactly the minimum spacing a
       chirp can wait up to Ti - 1 cycles for its channel-vector group and its
       chirp latency grows by that wait (``doc/design_review.rst``, R5-4,
       found by a replay of the specification's rules, not by a test). The
       figures at Ti = 1 are not affected. Adding Ti - 1 to T_CV would close
       it, and the specification has not been changed.
   * - Formal proofs
     - Test gap
     - The ring proof of the beamformer is bounded at depth 110. The
       column-bank and read-pass proofs assume that the transform delivers
       bins in frames of 128, the spectrogram FIFO proof that its RAM returns
       the word last written at an address, the beamformer proof that no
       sample arrives while its queue holds eight, and the event proof that a
       table generation steps by one at most and that every decision carries
       the generation of the table in place. These contracts are checked in
       simulation only (``doc/formal.rst``, Contracts). The simulation copy of
       the properties (``dv/formal/brk_formal_sva.sv``) lacks the generation
       paths and renewed slots of the event proof.
   * - Restart timing in the model
     - Weakness
     - The model times the fall of ``STATUS.BUSY`` only in a paced case. In
       any other case it refuses a restart while the pipeline may still be
       busy, and ``test-top-dr-enable-restart``, which is not paced,
       therefore gives the model the enable write at a later cycle that
       yields the same outputs.
   * - Fall of ``BUSY`` below the minimum spacing
     - Test gap
     - The stop cases below the minimum spacing check only that ``BUSY``
       falls within a bound of twice a worst case (``doc/verification.rst``,
       Timeline cases). They poll ``BUSY`` from the testbench and do not
       use the model's timed reads, which give the fall of ``BUSY`` in paced
       cases. In
       ``test-top-large-desc-queue-stop`` the bound is 77,226 cycles and
       ``BUSY`` reads low 5,582 cycles after the stop, so a fall up to
       71,644 cycles later would still pass.
   * - Mutants M12 and M29
     - Weakness
     - Both are proved equivalent under an input rule, because eqy cannot
       take such a rule: M12 by SymbiYosys on a miter in which lane b follows
       lane a, and M29 by the register correspondence of Yosys with the ramp
       spacing at least the tolerance plus 2 (``dv/mutants/README.rst``).
   * - Reset of the tracker's run flags
     - Test gap
     - The reset of the run, decision and last-sample flags of ``brk_track``
       (``rtl/brk_track.v``, the block above the hop-power bank flags) with
       ``!rst_n && run_start`` for its condition passes ``test-track_small``,
       ``test-track_large``, ``test-top-small-stress-runs``,
       ``test-top-large-stress-runs`` and ``test-top-small-static-x`` at
       seed 1. The two stress cases are the only top-level cases that stop
       and restart a run with ``TRACK_EN`` set, and no top-level reset case
       sets it. Each flag is loaded at every hop-end event and read only
       after one in the same run. The decision flag is read in the Decide
       phase, the last-sample flag through the angle start, which waits for
       the hop's detector, and the run flag at the hop's last sample. A run
       starts only with ``STATUS.BUSY`` low, and the last sample of a hop
       reaches the tracker well after its hop-end event (the specification,
       Run control and Below the minimum spacing). A value left from before
       a reset or a run start is therefore never read, and no stimulus within
       these rules shows the fault at the ports. This was found by reading
       the RTL, and no proof covers it. It is not a drawn mutant.
   * - Shadow limit against long merges
     - Weakness
     - A shadowed slot dies after 8 DEATH shadowed runs, 64 at the reset DEATH
       of 8. Two walkers that share one peak for longer lose the hidden
       walker's track. It is born again with a new generation only once its
       detection lies outside the gate of every slot taking part, so a walker
       still within the range gate of the other one's slot is not tracked even
       when its own peak has returned. In the full-length crossings (``make
       model-full-length``) the longest stretch of one slot between two
       assignments was 56 shadowed runs in the small build and 60 in the large
       build, counted with a copy of the model that logs the shadow count. A
       slower crossing, or a DEATH below 8, can therefore end a walker's track
       during the merge.
   * - Angle resolution of the small build
     - Weakness
     - The four-channel angle step cannot separate two occupants about 1.4
       angle bins apart in one range bin. Their beams merge into one peak near
       angle 0 and there is no second local maximum, so only shadowing keeps
       the second slot alive while they share the bin, and for at most 8 DEATH
       runs without an assignment (64 at the reset DEATH of 8). In the
       full-length crossing (``make model-full-length``) both tracks survive,
       but the two slots leave their own walkers for 43 and 24 hops, in
       stretches of 7 to 13 hops around the crossing and one of 16 hops
       (hops 640 to 655) well after it.
   * - Lying down on a bed in the plant
     - Weakness
     - The body model lies down by blending every point from the sitting
       pose to the lying pose, so the pelvis slides 0.97 m and the head
       1.7 m along the heading, and a lie of 1.4 s moves the torso about as
       fast as a fall. A probe of such a lie through the detection runner, on
       decision rules that were tried and not adopted, became a candidate and
       alarmed. The lie-on-bed false alarms of the scenario sets may
       therefore come from the plant as much as from the rules. A lie that
       pivots about the pelvis is not modelled.
   * - Joined timing at the slow corner
     - Missed target
     - Every unit layout meets timing against its port budgets, but the routed
       units timed together (``make pnr-join BUILD=small`` and
       ``BUILD=large``, ``doc/layout.rst``, Joined timing) miss setup at the
       slow corner: -251.0 ps in the small build and -398.7 ps in the large
       one (-62.9 ps and -215.4 ps with no wire between units), so ``make
       pnr-report`` and with it ``make pnr`` fail. Hold at both corners and
       setup at the fast corner are met. The worst path in both builds runs
       from the hop-power read of ``brk_clutter`` through its bank mux and the
       rest of ``brk_track`` into the threshold compare of
       ``brk_track_cfar``. The large build also misses on ``busy`` of
       ``brk_clutter`` through ``run_start`` into the table of ``brk_track``
       (-316.8 ps) and the slot states of ``brk_event`` (-92.7 ps), on
       ``rst_n`` into ``brk_track_angle`` (-188.7 ps) and on
       ``brk_track_cfar`` into the hop-power hold of ``brk_clutter``
       (-10.0 ps). Closing it needs the hop-power read register moved from
       ``brk_clutter`` into ``brk_track_cfar`` at the same latency, the busy
       flag of ``brk_clutter`` held in one register, and a reset tree of the
       top, or a layout of ``brk_track`` whose pieces need no buffers on the
       nets they pass between each other.
   * - Wires between the unit layouts
     - Weakness
     - Each build is laid out unit by unit and the top is not laid out.
       ``make pnr-join`` times the joined block with every net between
       layouts taken as 34.7 fF for setup (a 200 um wire), without the wire's
       resistance or the buffers a layout of the top would add, and with the
       top's clock net ideal (``doc/layout.rst``, Joined timing). A route
       between units that is longer, or left without buffers, is slower than
       this, and a clock tree of the top can move the units' clocks apart.
       The joined figures hold only for a top layout within those bounds.
   * - Fast-corner timing through XOR and XNOR cells
     - Weakness
     - The fast-corner Liberty of the platform's simple RVT cells gives no
       timing for the A-to-Y arc of ``XOR2x1``, ``XOR2x2``, ``XNOR2x1`` and
       ``XNOR2x2``, and the timer passes that arc by with a warning in every
       layout and in ``make pnr-join``. Setup and hold at the BC corner are
       therefore not timed through the A pin of those cells (362 of them in
       the small build's ``brk_ingest`` layout of commit ``0161b08``). The WC corner times them.
   * - Parasitics of ``brk_regs`` in the joined timing
     - Weakness
     - When ``make pnr-join`` reads the extracted parasitics of the
       ``brk_regs`` layout, 646 loads on 527 nets in the small build and
       1,198 loads on 809 nets in the large one are not joined to their
       drivers by resistors. Those nets are timed without their wire
       resistance.
   * - Time of ``.ci/run`` on two cores
     - Weakness
     - A complete ``.ci/run`` took 18.5 minutes on 8 cores, within the half
       hour that CI aims at (``doc/verification.rst``, Continuous
       integration). From the measured CPU times the same run would take
       about 81 minutes on 2 cores, and ``top-detect-small-enables`` with its
       coverage run and the equivalence proof of mutant M33 each take 17 to 21
       minutes on any number of cores.
   * - Strobes of the top-level testbench's reads
     - Weakness
     - Unless ``+read_pwdata_change`` is given, the requester of
       ``dv/tb/tb_rsp.sv`` drives all four strobes high in every transfer,
       reads included, although APB4 requires ``s_apb_pstrb`` low in a read.
       The gate-level runs use the same testbench. The register file reads
       the strobes only in writes, and no checker asserts that they are low
       in a read, so no test fails on it.
   * - ``test-top-trk-small-cross-breathing``
     - Failing test
     - The crossing of ``top-trk-small-cross`` with the drawn breathing of
       the present body model. Records and every other output equal the
       model. Only the crossing check fails. Slot 0 (generation 2) follows
       the outbound walker up to hop 22 and is not live at hops 23 to 26, and
       from hop 27 a new generation of slot 0 follows it, so the walker is
       not followed by one live slot. The inbound walker keeps slot 1 at
       every hop. This is the tracker's behaviour on the changed breathing,
       and its cause has not been analysed beyond that.
