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
   * - Envelopes of a flat cumulative spectrum
     - Weakness
     - Where the cumulative power of a column stays within a few parts in
       10^4 of the 10% or 90% level over several bins, the envelope from the
       specification's truncated sums can land several bins from float64.
       Seen only on partly filled columns, which report no features
       (``large_trk_cross_unequal`` hop 9, 10 against 3; ``small_fall_entering``
       hop 5, 46 against 44) when the accuracy check's feature comparison
       was tried on them.
   * - Crossing of unequal occupants (``test-top-large-trk-cross-unequal``)
     - Failing test
     - The RTL matches the model, and the specification decides. While the
       walkers share a range peak, the weaker walker's own bin lies within
       ``PEAK`` (3) bins of the stronger one's peak, and its angle at that
       peak stays below ``SECOND`` (4) sixteenths of the stronger one's, so
       it has no detection for four tracker runs and its slot dies (hop 19).
       The reset ``PEAK`` and ``SECOND`` are starting values that the
       scenario set may move.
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
   * - Shadowed slots that add no misses
     - Weakness
     - A shadowed live slot adds no miss and keeps picking the detection
       nearest to it. When a weaker occupant walks into a stronger one's peak
       at the same angle and out again, its frozen slot still picks the
       stronger occupant's detection and is shadowed every run, and the
       weaker occupant's own peak lies inside that slot's gate, so it claims
       no slot. The weaker occupant is then not tracked again while the
       stronger one stays within the gate, and the frozen slot does not die.
       Found by a design review worked from the specification; no test
       shows it. A second pick for shadowed slots among the detections left
       over was tried in the model and made the small-build full-length
       crossing swap its two tracks, so it is not in the specification.
   * - Angle resolution of the small build
     - Weakness
     - The four-channel angle step cannot separate two occupants about 1.4
       angle bins apart in one range bin. Their beams merge into one peak
       near angle 0 and there is no second local maximum, so only shadowing
       keeps the second slot alive while they share the bin. In the
       full-length crossing (``make model-full-length``) both tracks survive,
       but each slot leaves its own walker for 11 to 18 hops around the
       crossing.
