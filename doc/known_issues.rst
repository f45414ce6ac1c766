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
   * - Place and route (``make pnr``) with routed timing at both corners,
       hold and equivalence of the routed netlists
     - Not built
     - Synthesis and its timing (``make synth-small``, ``make synth-large``)
       and a gate-level run of the synthesized small build (``make
       gls-small``) are in place. Layout has not been run.
   * - Hold timing
     - Not measured
     - Synthesis does not time hold. A timing of the synthesized netlists at
       ideal clocks showed about -42 ps at the fast corner on direct
       register-to-register shifts and on macro pins, which layout repairs
       with delay cells. No routed figure exists yet.
   * - False alarms per 50 non-fall activities on the evaluation set
     - Missed target
     - ``make detect`` gave 3.3 in the small build and 23.8 in the large
       build against at most 1, while 44 of 44 falls were alarmed (all
       146 scenarios). Most false alarms start as a candidate on a
       walker, or on one of several slots on one body in the large build,
       whose swing reaches ``FALL_SWING``. The held slot then counts the
       stillness of the place the walker left or of the person at rest.
   * - Full-length crossing of two occupants
     - Weakness
     - In both builds the tracker loses both walkers again and again with the
       reset gates and a DEATH count of 8 (``make model-full-length``). The
       RTL scenario ``test-top-large-trk-cross`` covers only about three bins
       of closing.
   * - Crossing over ten range bins, large build
       (``test-top-large-trk-cross-long``)
     - Failing test
     - The RTL matches the model. The tracker keeps one detection for each
       range peak, so while the two walkers share a peak (hops 13 to 20) only
       the stronger one is detected, and the outbound walker's slot coasts and
       dies. The case check needs one live slot generation on each walker
       from hop 6 to hop 29.
   * - Held slot with ``MAX_DET`` at its reset value
       (``test-top-r2-held-miss``)
     - Failing test
     - The RTL matches the model. Slot 0 of this case is born on the residue
       at range bin 0. With ``MAX_DET`` 8 that residue is detected again at
       hop 8 and clears the slot's miss count, so the slot is still live at
       hops 14 and 15, where the case expects its death.
   * - Residue at range bin 0
     - Weakness
     - The lane mean is removed before the range window, so a moving
       occupant leaves a varying residue at range bin 0 that the clutter
       filter does not cancel. CFAR can detect it and a free slot can be born
       on it. There is no minimum-range setting for the tracker. The tracker
       scenarios keep MAX_DET near the number of occupants.
   * - Accuracy of partly filled columns
     - Weakness
     - The 0.25 dB target is checked on columns whose ring holds a full
       window. Partly filled columns are invalid and are held to the Parseval
       bound only; held to the dB target as a trial, one 16-sample column of
       ``test-top-large-eight-slots`` missed by 0.498 dB.
   * - Fall entering the column window (``test-top-small-fall-entering``)
     - Failing test
     - The RTL matches the model. A fall that starts at hop 10 puts its
       energy into the newest samples of the window, under the outer taper.
       The full columns of hops 10 and 11 miss the 0.25 dB target by 0.287 dB
       (v = 18) and 0.394 dB (v = -61) against float64.
   * - Accuracy of energy only at the window edges
     - Weakness
     - Synthetic columns whose energy lies only under the outer taper of the
       window can miss 0.25 dB, because the windowed samples there keep few
       bits. No plant scenario has shown it since the column shift was added.
   * - Energy codes of very small columns
     - Weakness
     - The code clamps p + g + 17 at zero, so for values with p + g + 17
       below zero the code is the mantissa alone and the order of codes is
       not kept. Real columns stay above that range by estimate; it has not
       been checked exhaustively.
   * - Scenarios of the evaluation set on the RTL
       (``test-top-detect-small-fall``, ``test-top-detect-small-sit``,
       ``test-top-detect-small-enables``, ``test-top-detect-large-fall``,
       ``test-top-detect-large-bend``)
     - Failing test
     - The model holds the new reset values of ``CLUTTER``, ``TRACK``,
       ``GATE``, ``FLOOR``, ``MOTION``, ``STILL`` and ``FALL`` and the
       smallest-of CFAR tracker, and the RTL of this tree holds neither, so
       records differ from the first tracked hop.
   * - Stillness of an empty place
     - Weakness
     - STILL_CHECK counts every hop whose energy is below ``STILL_ENTER``,
       and noise alone is below it. A slot that becomes a candidate while a
       walker passes is held in place, so when the walker leaves it counts
       stillness and raises an alarm after ``STILL_HOPS``. The tuning runs
       showed this on fast walks in the large build.
   * - Formal proofs
     - Test gap
     - The ring proof of the beamformer is bounded at depth 110. The
       column-bank and read-pass proofs assume that the transform delivers
       bins in frames of 128, and the spectrogram FIFO proof assumes that
       its RAM returns the word last written at an address. Both contracts
       are checked in simulation only (``doc/formal.rst``).
   * - Restart timing in the model
     - Weakness
     - The model does not time ``STATUS.BUSY`` exactly, so it refuses a
       restart while the pipeline may still be busy.
       ``test-top-dr-enable-restart`` therefore gives the model the enable
       write at a later cycle that yields the same outputs.
   * - Mutants M12 and M29
     - Weakness
     - Both are proved equivalent with SymbiYosys under an input rule (lane
       b follows lane a; the ramp spacing exceeds the tolerance by at least
       2), because eqy cannot take such a rule (``dv/mutants/README.rst``).
