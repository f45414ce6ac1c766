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
   * - Layout of ``brk_clutter``, large build
     - Missed target
     - After two attempts the router leaves violations at the pin edges of
       the register files: 4,111 with the 52 register files in nine columns
       (the best), and 7,467 with every pin edge at one offset from the
       routing tracks. Extraction refuses a layout with shorts, so no timing
       exists. The routed netlist was proved equal to the RTL. Every other
       unit of the large build meets setup and hold at both corners with no
       router violation or unrouted net and was proved equal to its RTL
       (``doc/layout.rst``).
   * - Layout of ``brk_clutter``, small build
     - Missed target
     - After two attempts the router leaves violations on M4 and M5 at the
       pin edges of the register-file macros: 1,228 with the macros in
       columns (the best), and 3,481 with each pin edge moved midway between
       two M5 power straps. The unit has 14 register files of 212 pins on
       one edge. Timing was not reached, because extraction refuses a layout
       with shorts. ``doc/layout.rst`` describes the macro columns.
   * - Hold timing
     - Measured in layout only
     - Synthesis does not time hold. Layout repairs and times it at the fast
       corner for every unit it lays out (``doc/layout.rst``). ``brk_clutter``
       has no hold figure in either build, because its layouts did not
       route.
   * - Envelopes of a flat cumulative spectrum
     - Weakness
     - The envelopes are found on exact sums of the column bins, so they
       differ from float64 only through the bins' own error. Where the
       cumulative power stays within that error of the 10% or 90% level over
       two bins or more, an envelope can still land more than one bin from
       float64. ``make model-envelope-margin`` measures this on the full
       columns of every case in ``dv/tests/cases``: the bins moved the
       cumulative power by up to 3.3 parts in 10^5 of the total, float64
       crossed a level by as little as 1.8 parts in 10^5, and all 1,218
       envelopes equalled float64. The smallest margin lies below the largest
       error, so a case with a flatter cumulative power could miss.
   * - False alarms per 50 non-fall activities on the evaluation set
     - Missed target
     - Two attempts have been made, each with reset values chosen on the
       tuning set and one ``make detect`` run of the evaluation set. The
       first gave 3.3 false alarms per 50 in the small build and 23.8 in the
       large build, with 44 of 44 falls alarmed. The second, with ``FLOOR``
       at ``MOTION_ON`` and ``CAND_TIMEOUT`` at 150 hops, gave 1.7 (2 in 60)
       and 10.7 (9 in 42) against at most 1, with 26 of 26 and 17 of 18 falls
       alarmed. Its false alarms came from a lie on bed in the small build
       and from a walk, a lie on bed, a bend and a slow slump in the large
       build, and their traces have not been analysed. The false alarms of
       the tuning runs started as a candidate on a walker whose swing reached
       ``FALL_SWING``, and the held slot then counted the stillness of the
       place the walker left (the weaknesses below).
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
   * - Bound on ``STATUS.BUSY`` after a stop
     - Test gap
     - No assertion bounds the time from a stop to the fall of ``BUSY``,
       because below the minimum spacing the drain time of the slot queue
       depends on its contents. The register tests poll ``BUSY`` after
       every stop, and stops from T_end - 1 to T_end + 3 around a hop end
       were run, the last two only in a copy of the register test.
   * - Drops at the edge of a sink stall
     - Test gap
     - The model decides which records and columns the FIFOs drop under a
       stall window, but it refuses to guess where an item enters near a
       window edge with the FIFO nearly full, because the specification does
       not fix that entry cycle. No case checks the exact fill of a draining
       FIFO, and stall windows are not combined with a reset.
   * - Status clear in the cycle of a hardware set
     - Test gap
     - The specification gives the outcome of a W1C write that meets a
       hardware set in one cycle, but not the cycle in which each error sets
       its bit, so it can be checked only with internal probes (the unit test
       ``test-regs``). The top-level cases keep every clear at least 2,300
       cycles from an event.
   * - Unstated outcomes in the specification
     - Weakness
     - The specification does not say what ``STATUS.ANCHORED`` reads while
       the run is stopped, nor which error classes can see more than one
       error in one cycle ("several errors of one class in one cycle count
       once"), and it gives the ``irq`` delay after a status change but not
       after a write of ``IRQ_ENABLE`` (two cycles in the RTL). No test
       depends on these.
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
   * - Shadow limit against long merges
     - Weakness
     - A shadowed slot dies after 8 DEATH shadowed runs, 64 at the reset
       DEATH of 8. Two walkers that share one peak for longer lose the
       hidden walker's track, and it is born again with a new generation
       once its peak returns. In the full-length crossings (``make
       model-full-length``) the longest stretch of one slot between two
       assignments was 56 shadowed runs in the small build and 60 in the
       large build, counted with a copy of the model that logs the shadow
       count. A slower crossing, or a DEATH below 8, can therefore end a
       walker's track during the merge.
   * - Angle resolution of the small build
     - Weakness
     - The four-channel angle step cannot separate two occupants about 1.4
       angle bins apart in one range bin. Their beams merge into one peak
       near angle 0 and there is no second local maximum, so only shadowing
       keeps the second slot alive while they share the bin. In the
       full-length crossing (``make model-full-length``) both tracks survive,
       but each slot leaves its own walker for 11 to 18 hops around the
       crossing.
