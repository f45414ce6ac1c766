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
   * - Layout of the large build (``make pnr``)
     - Not run
     - Only ``brk_regs`` of the large build was laid out
       (``doc/layout.rst``). The other units were not run in the time that
       the layouts had on a shared machine.
   * - Layout of ``brk_track``, small build
     - Not run
     - The unit is laid out in three pieces (``brk_track_angle``,
       ``brk_track_cfar`` and the rest), which were not run in the time
       that the layouts had. Its layout, timing and equivalence are not
       known.
   * - Layout of ``brk_clutter``, small build
     - Missed target
     - After two attempts the router leaves violations on M4 and M5 at the
       pin edges of the register-file macros: 1,228 with the macros in
       columns (the best), and 3,481 with each pin edge moved midway between
       two M5 power straps. The unit has 14 register files of 212 pins on
       one edge. Timing was not reached, because extraction refuses a layout
       with shorts. ``doc/layout.rst`` describes the macro columns.
   * - Equivalence of the units laid out in pieces
     - Not proved
     - The joined routed pieces of ``brk_stft`` were not proved equal to
       the RTL: the check ended without an answer (exit 2, no relation
       found between the registers), as the check of the joined pieces
       against the whole unit's RTL with the hints of a synthesis that kept
       ``brk_fft_sdf`` apart. A separate check proved the joined routed
       pieces equal to that synthesized netlist register by register, but
       the step from the RTL to the synthesized netlist ended without an
       answer within its 400 s budget. The pieces of ``brk_rfft`` were proved.
   * - Hold timing
     - Measured in layout only
     - Synthesis does not time hold. Layout repairs and times it at the fast
       corner for every unit it lays out (``doc/layout.rst``). The units that
       are not laid out have no hold figure.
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
