Formal proofs
=============

The proofs in ``dv/formal/`` cover the control properties that random
simulation reaches least often: words and records that must never be lost or
split, state machines that must never skip a step, and buffers that must never
be read and written at once. Each proof puts one or two units in a small
harness, drives every input freely except where a stated contract limits it,
and keeps its history in helper registers. The harness also states the
internal invariants that induction needs, so every proof but one is unbounded
(k-induction). The beamformer proof is a bounded model check from reset.

Run every proof with ``make formal``, or one of them with ``make formal-fifo``,
``formal-event``, ``formal-regs``, ``formal-stream``, ``formal-ingest``,
``formal-stft``, ``formal-feat``, ``formal-clutter`` or ``formal-bf``. A
proof passes only when the prover reports PASS. A failed induction step, an
undecided proof, a missing prover or a run that leaves no log fails the
target. Each task writes its log and any counterexample trace to
``build/formal/<proof>_<task>/`` (``logfile.txt`` names the trace file).

Results
-------

Every proof was run with ``make formal`` on a machine with two cores, shared
with other jobs. The depth is the length of the induction in cycles, or for
``bf`` the bound of the check.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Depth
     - Time
   * - ``fifo``, task ``flops3``
     - ``brk_fifo``, DEPTH 3, WIDTH 4 (flops, pointer wrap below a power of 2)
     - 3
     - 1 s
   * - ``fifo``, task ``flops4``
     - ``brk_fifo``, DEPTH 4, WIDTH 4 (flops)
     - 3
     - 1 s
   * - ``fifo``, task ``ram``
     - ``brk_fifo``, DEPTH 8, WIDTH 513 (RAM and head queue)
     - 3
     - 3 s
   * - ``event``, tasks ``small`` and ``large``
     - ``brk_event``, both builds, with the record FIFO in its RAM form
     - 4
     - 3 s and 6 s
   * - ``regs``, tasks ``small`` and ``large``
     - ``brk_regs``, both builds
     - 3
     - 11 s and 18 s
   * - ``stream``, tasks ``beats256`` and ``beats512``
     - ``brk_feat_stream``, DEPTH_BEATS 256 and 512 (512 is the small build),
       RAM read data cut
     - 8
     - 40 s and 40 s
   * - ``ingest``, tasks ``small`` and ``large``
     - ``brk_ingest_desc`` with ``brk_ingest_readout``, both builds
     - 4
     - 14 s and 13 s
   * - ``stft``, tasks ``small`` and ``large``
     - ``brk_stft``, both builds, ``bin_valid`` and ``column_open`` cut
     - 4
     - 2 s and 2 s
   * - ``feat``, tasks ``small`` and ``large``
     - ``brk_feat``, both builds, the stream FIFO, moments, history, divider
       and energy codes cut
     - 4
     - 1 s and 1 s
   * - ``clutter``, tasks ``small`` and ``large``
     - ``brk_clutter``, both builds, the parameter FIFO output and the
       background read data cut
     - 32
     - 25 s and 15 s
   * - ``bf``, task ``bmc``
     - ``brk_bf``, small build, multiply-accumulate results and coefficients
       cut to free values
     - 110, bounded
     - 26 s to 36 s
   * - ``bf``, task ``cover``
     - the same, showing that a whole slow-time sample ends within the bound
     - 110
     - 45 s to 66 s

The ``regs`` row was measured again with ``make formal-regs`` on the RTL that
fails a transfer held through a reset, and the ``event`` row on the RTL that
clears the slot state at the swap. The ``ingest`` and ``bf`` rows were
measured before ``brk_ingest_desc`` gained the channel-vector hold and
``brk_bf_queue`` stopped dropping a push into a full queue. The whole set
takes one to five minutes.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Proof
     - What is proved
   * - ``fifo``
     - A word chosen by the prover is read out at its turn with the value it
       was written with, so no word is lost, duplicated or reordered. The count
       steps by exactly the accepted writes and reads, never exceeds DEPTH,
       ``full`` is high exactly at DEPTH and ``empty`` is high exactly at a
       count of zero, in the flop and the RAM build alike. Writes to a full
       FIFO and reads from an empty one are left free, because the FIFO drops
       them.
   * - ``event``
     - Every slot state code is legal. The held flag is high exactly while
       the state flops hold CANDIDATE, STILL_CHECK or ALARM, and, masked as
       the tracker masks it, exactly while the slot reads as one of them. The
       alarm flag is high exactly in ALARM.
       A slot is in STILL_CHECK or ALARM only after CANDIDATE and then
       STILL_CHECK in the same generation, with no return to MONITOR or
       MOTION and no swap that renews or frees the slot since. A slot that the
       track table renews or leaves not live reads as MONITOR. A record enters the FIFO as four consecutive beats or not
       at all, no beat is written to a full FIFO, the FIFO holds whole records
       only and ``m_axis_evt_tlast`` marks the fourth beat. While
       ``tvalid`` is high and ``tready`` low, ``tvalid``, ``tdata`` and
       ``tlast`` hold. ``tvalid`` is low in reset.
   * - ``regs``
     - ``s_apb_pready`` equals ``rst_n``. ``s_apb_pslverr`` is high exactly in
       the access phase of an access to an unmapped address or of one held
       through a reset, and a read of an unmapped address returns zero. The
       address map in the harness is written from the register table, not
       from the RTL decode.
       ``IRQ_STATUS`` and ``ERR_STATUS`` step as old AND NOT clear OR set, so
       a hardware set wins over a W1C clear in the same cycle, and
       ``ERR_COUNT[0]`` restarts at 1 when an error meets its clear. The run
       starts in every cycle with ``CTRL.ENABLE`` set, the run stopped,
       every bit of ``unit_busy`` low and no write of 0 to ``CTRL.ENABLE``, and in no
       other cycle, and the active sets equal the shadow sets there. The
       active sets change only in a load cycle, where they take the shadow
       sets as they stood before that cycle's write, or while a start is
       requested and the run is stopped outside the start cycle, where they
       take the shadow sets including that cycle's write. A ``STATUS`` read
       returns RUNNING and START_PENDING of its access phase, never returns
       ANCHORED without RUNNING, and a ``HOP`` read returns zero while the
       run is stopped. An access phase held through a reset completes with
       ``s_apb_pslverr`` high and read data 0, and changes no shadow field,
       ``CTRL.ENABLE``, ``IRQ_ENABLE`` or W1C bit.
   * - ``stream``
     - The FIFO holds whole columns plus the column being written, counted in
       beats, and the output beat counter stays aligned with them, so
       ``m_axis_spec_tlast`` falls on beat 130 of a column and a dropped
       column leaves no beat. A kept column always has room for its remaining
       words. ``drop`` pulses exactly after an open without room. The stream
       holds while stalled, and ``tvalid`` is low in reset. A word written to
       the RAM and chosen by the prover is not written over before it is
       read, is read at its turn, and leaves as the next two beats after
       every word written before it, low half first, with the value it was
       written with. So words leave in the order written, none lost or
       duplicated.
   * - ``ingest``
     - Descriptors follow one another in slot order from the run start (hop,
       sample, TX, first and last fields), one for each issue. A resolved slot
       chosen by the prover gets its own descriptor with its gap flag and
       cause. A read-out never starts while one is active. A bank is claimed
       from admission to the end of its read-out and is never read while it
       is being acquired. Chirps waiting in the queue hold distinct banks that
       have finished acquisition. The pipelined hop incrementer always
       presents the next hop number when it is used. The congestion flag
       of the next cycle, registered, equals the queue level of that cycle
       with its entering records reaching 8.
   * - ``stft``
     - A column opens only while a bank is free or is released in the same
       cycle. No bin is written into a bank that holds a finished column not
       yet released, or into the bank read in that cycle. Each finished
       column is held until exactly one release, oldest first, and the bank
       count equals the finished columns held plus the column being written.
       ``col_done_valid`` pulses in the cycle after the last bin of a column.
   * - ``feat``
     - Each finished column is read once: all 128 addresses in velocity order
       (64 - i), in consecutive cycles, from the bank named in its
       ``col_info``, then released in the cycle after its last read. Columns
       are read and released oldest first, only finished columns are
       released, and each release comes in the 136th cycle after the
       column's ``col_done_valid``, within the reader contract of ``stft``.
       With the ``stft`` proof this shows that a bank is never written while
       it is read and that each column is read once.
   * - ``clutter``
     - For a background word chosen by the prover, the one-port store is read
       only in the cycle after the word's lane-a point is taken, so never
       before the previous update of the word is written. Each update taken
       is written exactly once, within nine cycles of its point, and before
       the word is taken again, so none is lost or applied twice. The same
       holds for a hop-power word chosen by the prover: its bank is read 10
       cycles after the bin's lane-b point unless the chirp starts its hop,
       and written once within 16 cycles of that point. No store is read or
       written while its holding register is full, so a held write is never
       overwritten or lost. Any chirp may be a seed chirp of either TX, take
       either bank and start its hop or not, and resets and run starts come
       at any time, in mid-chirp as well.
   * - ``bf``
     - Within 110 cycles of reset, which holds the first slow-time sample
       (it ends at cycle 106 at the earliest), each slot's ring is written
       exactly once per sample, in slot order, at index slot x 128 + hop
       mod 8 x 16 + sample, no ring write falls outside a running sample and
       ``sample_valid`` follows the write of the last slot. A sample starts
       exactly when a sample is queued and either the unit is idle with no
       swap owed or ``swap_ack`` meets ``swap_req``. The datapath is cut
       because the properties do not depend on the values.

Contracts
---------

Where a harness limits its inputs, the limit is a contract of the unit next to
it.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumed
   * - ``regs``
     - An access phase follows a setup phase with the same address and
       direction, or is held through a reset with them. A write also keeps
       its data and strobes. In simulation the checker of ``brk_regs``
       asserts the hold from the setup phase to the access phase
       (``a_transfer_held`` and ``a_write_held``), but not the order of the
       phases. It checks instead that an access phase with no setup phase
       completes with ``pslverr`` high and no effect (``a_held_response`` and
       ``a_held_no_write``).
   * - ``stream``
     - A column arrives as the feature pass sends it: the open with bin 0, then
       127 more bins, with any gaps. The RAM returns the word last written at
       an address (assumed for the chosen word, because its read data is cut).
   * - ``stft``
     - Bins come in frames of 128 that open with their first bin, with any
       gaps, as the transform and power stages deliver them. The reader
       releases only finished columns, oldest first, at the latest in the
       256th cycle after their ``col_done_valid``, and reads only the oldest
       finished bank, or the next one in the cycle of a release. The ``feat``
       proof proves this contract for ``brk_feat``.
   * - ``feat``
     - The column engine sends bins in frames of 128 from reset, with any
       gaps, and pulses ``col_done_valid`` in the cycle after the last bin of
       each frame (proved for ``brk_stft`` by the ``stft`` proof).
   * - ``clutter``
     - Each chirp is 2N points in the order of the range transform, lane a
       then lane b of each bin, bins in order, frame 0 then frame 1, with no
       gap inside a chirp and any gap between chirps. The tracker does not
       read the hop-power banks (its reads are left out). The lane order is
       asserted in simulation by the checker of ``brk_clutter``, and so is
       the rule that the tracker reads a bank only while none of its words
       is owed a write and never in a cycle in which the bank is written or
       holds a write.
   * - ``event``
     - The track table holds generation 0 after reset, and a generation moves
       by at most one from one cycle to the next. Every decision carries the
       generation and live flag of the table entry in place. The checker of
       ``brk_event`` asserts both in simulation (``a_gen_step``,
       ``a_update_table``).
   * - ``bf``
     - A run starts only while the beamformer is idle, as the register file
       starts it, and no input event arrives in the start cycle or the cycle
       after it. No sample arrives while the queue holds eight, as the
       sample limit of the ingest timeline ensures. The checkers of
       ``brk_ingest`` and ``brk_bf`` assert this in simulation.
   * - ``ingest``
     - The timeline starts an acquisition only in a free bank (or in the bank
       it cuts in the same cycle) and only one at a time, aborts only the bank
       it acquires, records a chirp only after its acquisition, acquires and
       resolves nothing while the run is stopped, aborts the acquisition in
       progress in the first stopped cycle, and keeps the descriptor queue
       within 16 entries. The count of slots it resolves in a cycle equals
       the records of the next cycle. ``run_start`` comes while ``run`` is
       low, with the queue empty and no read-out or acquisition in progress.

The timeline contract is checked in simulation by ``test-formal_sva_ingest``
(below), not proved. The reader contract of ``stft`` is also asserted in simulation
by the checker of ``brk_feat`` (``rtl/brk_feat_checker.sv``). The frame
contract of both proofs is asserted in simulation at the transform output
by the checker of ``brk_stft``, whose power stages delay the valid and first
flags alike. It is not proved.

Simulation
----------

``dv/formal/brk_formal_sva.sv`` holds most of these properties as concurrent
assertions and binds them into ``brk_event``, ``brk_regs``,
``brk_feat_stream``, ``brk_ingest`` and ``brk_bf``. It has neither the
generation paths nor the renewed slots of ``event``. The beamformer
assertions hold over every sample of a test, beyond the bound of the proof.
It also asserts the ingest timeline contract on the real timeline.
``make test-formal_sva_ingest`` runs the ingest unit test with the file
added, and ``make test-formal_sva_regs-small`` and ``-large`` run the map,
meet, start, stop-at, reset, reset-held and busy parts of the register tests
of the specification with it, which reach the response map, transfers held
through a reset and every load of the active set. To run the assertions in
another test, add the file to its file list after the RTL.

The ``stream`` word order and the ``stft`` bank properties are written again
as concurrent assertions in the bound checkers ``rtl/brk_feat_checker.sv``
(a scoreboard of the words written to the FIFO's RAM against every beat, and
the release deadline of each column) and ``rtl/brk_stft_checker.sv`` (no bin
into a bank that holds a finished column or is read), so they run in every
unit and top-level test that compiles the checkers. The ``clutter`` schedule
properties are written again in ``rtl/brk_clutter_checker.sv`` for every
background and hop-power word at once.

Not proved
----------

* The RAM array behind ``brk_feat_stream`` and the frame pace of the
  transform and power stages of ``brk_stft``. Both proofs cut these and
  assume them as stated under Contracts.
* The ring invariant of ``brk_bf`` beyond the first sample after reset. An
  unbounded proof needs invariants over the multiply-accumulate pipeline,
  which were not written.
* The seed and hop-start decisions of ``brk_clutter``, because the clutter
  proof cuts the parameter FIFO output. The checker asserts the hop-start
  rule in simulation.
* The ingest timeline itself, the deadline and release timing of
  ``brk_event``, the record contents and every arithmetic result.
* The channel-vector ownership and the tracker's channel-vector hold, which
  the top-level checker asserts in simulation (``a_cv_write_after_reads``,
  ``a_cv_trk_hold``).
* ``ERR_COUNT`` counters other than class 0, which come from the same
  generate loop.
