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
   * - Reset value of ``FLOOR``
     - Weakness
     - At its reset value (0x5000) the floor lies below the noise-only
       columns of the plant, so a sitting person's noise enters the swing
       history unless software raises ``FLOOR``. The tests set it.
   * - ``test-top-large-min-spacing``
     - Failing test
     - At the minimum ramp spacing of the large build (1,792 cycles) the
       chirp latency is not constant and a strobe of hop 0 finds no free
       chirp bank (OVERRUN). The TX0 chirp of a slow-time sample waits until
       the beamformer has released the previous sample, about 2,693 cycles
       after the previous TX0 chirp's last sample, so the RTL holds the
       chirp latency only from about that spacing. The other large-build
       tests run at 2,800 or more.
   * - Formal proofs
     - Test gap
     - The ring proof of the beamformer is bounded at depth 110
       (``doc/formal.rst``).
   * - Restart timing in the model
     - Weakness
     - The model does not time ``STATUS.BUSY`` exactly, so it refuses a
       restart while the pipeline may still be busy.
       ``test-top-dr-enable-restart`` therefore gives the model the enable
       write at a later cycle that yields the same outputs.
   * - ``test-top-small-overrun``
     - Failing test
     - After the OVERRUN gap of hop 0, sample 10, the gap's channel-vector
       release admits chirp 12 to read-out before the beamformer has read
       chirp 11, so one ring sample of hop 0 (sample 11, slot 1 at range bin
       0) is beamformed partly from chirp 12. The read-out rules of the
       specification (Timing, Below the minimum spacing) let any release
       free the channel vectors of both TX. The requirements allow no
       corrupted ring sample after an overrun.
   * - Mutants M12 and M29
     - Weakness
     - Both are proved equivalent with SymbiYosys under an input rule (lane
       b follows lane a; the ramp spacing exceeds the tolerance by at least
       2), because eqy cannot take such a rule (``dv/mutants/README.rst``).
