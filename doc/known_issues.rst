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
   * - Detection figures on the scenario set (falls alarmed, false alarms per
       50 non-fall activities)
     - Not measured
     - Full-length falls and crossings run through the model
       (``make model-full-length``, outside ``make test`` for its run time),
       but the scenario set and its figures are not built.
   * - Full-length crossing of two occupants
     - Weakness
     - In both builds the tracker loses both walkers again and again with the
       reset gates and a DEATH count of 8 (``make model-full-length``). The
       RTL scenario ``test-top-large-trk-cross`` covers only about three bins
       of closing.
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
   * - Hop maxima of the beamformer
     - Weakness
     - Columns are scaled from their windowed samples, so no output depends
       on the eight hop maxima that the beamformer keeps for each slot and
       passes to the column engine. Synthesis of the whole build removes
       them, but the RTL of the beamformer, its unit synthesis and the field
       of the slot information still carry them.
   * - Reset value of ``FLOOR``
     - Weakness
     - At its reset value (0x5000) the floor lies below the noise-only
       columns of the plant, so a sitting person's noise enters the swing
       history unless software raises ``FLOOR``. The tests set it.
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
