Bracken-RSP reference model
===========================

The reference model in ``dv/model`` is a transaction-level, bit-exact Python
model of ``brk_rsp``. It was written from the interface specification alone.
It reads the stimulus of a case folder and writes the expected value of every
observation point and output stream, so the testbench can compare the RTL
against it item by item. A separate float64 check holds the spectrogram
columns to their accuracy targets.

Running the model
-----------------

A case folder holds ``adc.txt``, ``apb.txt`` and ``case.txt`` as written by the
plant. You generate the expected files with::

   python3 dv/plant/make_case.py dv/tests/cases/<name>.json build/cases/<name>
   python3 dv/model/run_model.py build/cases/<name>

The model writes its results into the same folder:

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``exp_chirps.txt``
     - One line per resolved ramp slot, with gap cause, clip flags and the
       cycle of the last sample
   * - ``exp_cv.txt``
     - The channel-vector words written by each complete chirp
   * - ``exp_hp.txt``
     - The summed power P(r) of each hop with a complete chirp
   * - ``exp_ring.txt``
     - The ring sample of every slot for every slow-time sample
   * - ``exp_columns.txt``, ``exp_records.txt``
     - The spectrogram and record streams, beat by beat
   * - ``exp_records_formed.txt``
     - Every record formed, whether it reaches the sink or not, each line
       led by 1 for a kept record and 0 for a dropped one
   * - ``exp_timing.txt``
     - T_end(h) of every completed hop
   * - ``exp_status.txt``
     - ``ERR_STATUS``, ``ERR_COUNT`` and ``IRQ_STATUS``
   * - ``exp_reads.txt``
     - For a case with ``state_reads``, each timed register read as its
       setup cycle, address and expected value (see Slot register reads)

The model prints its progress and ends with ``model: PASS``. It exits with a
non-zero status and a ``model: FAIL`` line when it cannot decide an
expected value (see Limits below), so a case that the model cannot describe
never passes. A large-build case of 20 hops takes about 5 s
(``make test-model-end-to-end``).

``python3 dv/model/decode.py <records file>`` lists a record file with named
fields, which helps when a record comparison fails.

Accuracy check
--------------

After a simulation you check the columns against float64 with::

   python3 dv/model/check_accuracy.py build/cases/<name>

The check reads ``act_ring.txt`` and ``act_columns.txt`` (and
``act_records.txt`` if present). It rebuilds each column's input from the
ring, derives the fill count from the generation in the column headers and
the records, and compares the column with SciPy's periodic Hann window and a float64 DFT. The
exponent e is recomputed from the windowed samples of the ring, and the
column shift is taken as s = g - 2e + 52 from the column scale g in the
header. It checks the following:

* the column scale g against 2e + s - 52, with s recomputed from the
  transform input,
* the Parseval bound of the specification on every column, with that shift,
* every bin within 40 dB of the column peak within 0.25 dB, on every column,
  including those whose ring is only partly filled (the first seven hops of
  a generation),
* the centroid and both envelopes within one bin of the float64 values, for
  a column whose ring is full and for the record of a valid column above the
  floor. A partly filled column is never valid, so it reports no features.

When the FIFOs drop items, the generations of the hops whose record and
column were both dropped are taken from ``exp_records_formed.txt``, and the
reported features of a valid column whose record the model expects to be
dropped are not compared. The check prints how many such columns it left
out.

``make model-envelope-margin`` runs the plant and the model on every case in
``dv/tests/cases`` and compares the envelopes of each full column with
float64 in the same way. It prints how many envelopes are off by 0, 1 or more
bins, the largest error of the column's cumulative power and the smallest
distance of the float64 cumulative power from a level where it crosses. It is
not part of ``make test``.

Case checks
-----------

``dv/model/checks/review.py`` holds the records that the testbench streamed
(``act_records.txt``) to checks listed in the scenario file. Besides the
field checks of the review cases, it has a crossing check, a minimum-range
check and a shadowed-slot check (``dv/model/checks/tracks.py``). The crossing
check places the plant's bodies at the time each hop's table is formed and
needs one live tracked slot generation on each body at every hop of a window,
on two different slots. The minimum-range check needs every live tracked slot
centred at ``MIN_RANGE`` or above, and it reruns CFAR on the streamed hop
power without ``MIN_RANGE`` to show that the case has a peak below it. The
shadowed-slot check finds in the plant's geometry the hop at which a weaker
occupant has passed through a stronger one and left it, and needs a live
tracked slot on the weaker occupant within a set number of hops after that
and to the end of the run.

Self-tests
----------

``make test`` runs the model's own tests, each also available as
``make test-model-<group>``:

.. list-table::
   :header-rows: 1

   * - Group
     - What it checks
   * - ``fft``
     - F_M against a plain recursive implementation (exactly) and numpy.fft
       (within the rounding), the constant tables, ingest and lane separation
   * - ``parseval``
     - The floating column window, the column shift and the Parseval bound
       on 600 random columns over every reachable shift (0, and 3 to 12,
       because a column that is not all zero has a transform input part of
       at least 2^13 and E_in stays below 2^36), the column scale
       2e + s - 52 against a float64 DFT, and 200 bursts in the newest
       samples within 0.25 dB of float64
   * - ``energy``
     - Energy codes of known values, the code 0 below the lowest level,
       their monotonicity in Q 2^g and their invariance when a factor of two
       moves between Q and g
   * - ``envelope``
     - Envelopes that are reached only through bins below 2^sh, single bins
       at -64, 0 and 63, and flat columns at 200 random levels
   * - ``event``
     - Every row of the event table
   * - ``release``
     - No alarm without a candidate followed by stillness, and no alarm for a
       slow slump
   * - ``timeline``
     - Missing, early, wrong-TX, cut-short and stray cases, the window edge,
       a shared strobe and sample cycle, re-anchoring, overrun and the paced
       read-out (below)
   * - ``tracker``
     - Smallest-of CA-CFAR, ``MIN_RANGE`` (bins below it still train),
       ``PEAK``, first and second angles with wrapped neighbours, two
       detections from one range bin, birth, gated births, births refused
       near the run's earlier claims, following, holding, a held slot's
       pick inside its span, shadowing, the death of a slot after 8 DEATH
       shadowed runs (a coasting run keeps the count, a held run adds
       nothing, an assigned run clears it, a lower DEATH acts at once) and
       death after DEATH misses
   * - ``stalls``
     - Drops under sink stall windows worked by hand: a record FIFO filled
       exactly, a FIFO drained after a window, a column FIFO that keeps
       three columns, and the cases the model must refuse (an item entering
       while a full FIFO may still drain, a window edge inside a column's
       entry, overlapping windows)
   * - ``end-to-end``
     - Both builds on synthetic cases with manual slots, run time, the
       accuracy check on the model's own columns and its failure on a column
       scale off by one

Modelling choices
-----------------

Where the specification leaves room, the model takes the reading below. A
test that disagrees with one of them is resolved in the specification first.

* The set that fixes E(k) and the window of slot k is the active set of hop
  floor((k - 1) / R). Stray-strobe runs use the set in force at the strobe.
* If the first slot of a hop never opens a window (it is skipped by a
  re-anchor), that hop's set loads in the cycle the slot is resolved or
  accepted.
* A WRONG_TX slot is resolved in the cycle of its strobe. A sample set in the
  cycle in which a window closes is taken before the window closes.
* A run that reaches REANCHOR in a held cycle does not re-anchor then, and
  the next strobe that extends it re-anchors if its own cycle is not held.
* PAIR_GAP is raised in the cycle the pair's second ramp is resolved, CLIP in
  the cycle of the chirp's last sample, HOP_DONE and LATE in X(h) + 1, and
  ALARM and CANDIDATE in f + 3 in a paced case and in the release cycle
  T_end(h) + L_DEC otherwise. ERROR is set by every error other than CLIP.
* A slot that is not live has range start 0, span 1 and angle 0, as the
  specification says, and the beamformer writes its ring with these values.
* Detections are numbered peak by peak, in order of falling power with the
  lower bin first, and the first angle of a peak before its second. A new
  tentative slot whose hit count of 1 reaches BIRTH is live at once.
* A record of an invalid column carries zero energies and swing, as the
  features are neutral.
* ``exp_status.txt`` holds the values at the last beat of the last record,
  presented without backpressure (T_end + L_DEC + 4S - 1). The timeline keeps
  closing empty windows after the stimulus ends, so MISSING can still advance
  after the last ramp.

Limits
------

A write of 0 to ``CTRL.ENABLE`` stops the timeline in the next cycle, and a
later write of 1 starts a new run in the cycle after it, with every generation
advanced again and the hop numbers restarting at 0. In a paced case the start
waits for the fall of ``BUSY`` (below). Strobes in the start cycle are
ignored. The stopped run still beamforms the resolved samples of its
unfinished hop. With ``reset_at`` in
``case.txt`` the model keeps what was finished before the reset and lists
nothing of that run after it. If ``CTRL.ENABLE`` is written again after the
reset, the model starts a new run from the reset values, with every
generation at 0 before the run start advances it, and the status registers
hold only what that run sets. Otherwise every status register reads zero.

When both sinks are stalled past the reset (``evt_stall_until`` and
``spec_stall_until``), the records and columns of the run before it are lost
with their FIFOs, so the reset may fall while a hop is decided. The first
record released before the reset stays presented on the stalled sink, and its
hop end is listed in ``exp_timing.txt`` for the decision latency check.

Sinks with known ready
~~~~~~~~~~~~~~~~~~~~~~

When a case gives stall windows (``evt_stalls``, ``spec_stalls``) and
neither sink has random backpressure, every beat the sinks take is known, and
``dv/model/fifo.py`` replays both FIFOs item by item. Record s of hop h enters
in X(h) + 2 + 4s and the column of live slot s in V(h) + 436 + 128s, so the
case must be paced. An item is kept when the beats already kept, less those
transferred in cycles before its entry, leave room for it, and a dropped item
sets its error bit with the set cycle e + 1. Beat j of a kept item is
presented from e + 1 + j (record) or e + 4 + j (column), after the beat
before it, and transfers in the first cycle after that in which its sink is
ready. The specification gives the first beat into an empty FIFO, and the
model takes the later beats to follow one a cycle. A reset empties both FIFOs
(``reset_at``): an item not wholly transferred before it is lost, a record cut
in this way still lists its hop end in ``exp_timing.txt``, and the new run
fills an empty FIFO. A stall until a cycle may be combined with the windows.

The model fails, rather than guessing, in these cases:

* A restart without ``paced``, or a reset, that may fall while a unit is
  still busy with the previous run. The model takes a chirp to be finished
  4N + 100 cycles after its last sample plus two beamformer passes of 8C + 8
  cycles per slot, and a hop to be finished after its last record. A paced
  case also fails when a start that waits for ``BUSY`` is cancelled. The ring samples of a hop cut by
  the reset must also not wait for the decisions of the hop before it.
* An accepted strobe that finds no surely free chirp bank while a bank's
  read-out may still run. Without ``paced`` (below) the model treats a bank
  as busy until 4N + 100 cycles after its last sample.
  ``bank_free_latency <cycles>`` in ``case.txt`` replaces that bound with an
  exact figure.
* A record or column that enters its FIFO around the end of a stalled sink
  (``evt_stall_until``, ``spec_stall_until``). Drops while the sink is
  stalled are modelled. Random backpressure is taken to drain both FIFOs
  between hops, so it drops nothing.
* A record or column whose drop under stall windows (``evt_stalls``,
  ``spec_stalls``) with random backpressure depends on timing. The model
  bounds the fill of the FIFO when an item's first beat is written: at most
  every beat kept since the FIFO was last surely empty, and at least that
  less one beat for each cycle outside the windows since then. A record
  enters in the 4S cycles from its hop's release and a column from T_end(h)
  to the same end. The FIFO is surely empty once the sink has been ready for
  as many cycles as it holds beats, plus 16, after the last entry (four times
  as many plus 64 with random backpressure), and a window edge may move the
  sink's ready by two cycles. The item is kept when the upper bound leaves
  room for it and dropped when the lower bound does not, and the model fails
  otherwise. Stall windows with random backpressure are not modelled together
  with a stall until a cycle or a reset.

The model does not produce cycle timing beyond T_end(h), the release time and
the status sampling cycle, except in a paced case. Of the register reads it
models only the timed reads below, and it does not model the ``irq`` pin.

Paced cases
-----------

With ``paced`` in ``case.txt`` the model replays the read-out, beamformer and
release rules of the interface specification (Timing, Below the minimum
spacing) slot by slot, in ``dv/model/pace.py``. It fixes each complete
chirp's admission to read-out as the chirp is resolved, so the timeline knows
the cycle in which each chirp bank is free again and predicts every OVERRUN
gap. The release of each hop follows the beamformer's end of the hop, and a
hop released after T_end(h) + L_DEC carries the late flag and sets ``LATE``.

Slots are issued in slot order, at most one a cycle. The model keeps the
cycle d in which every issued slot reaches the beamformer, and it issues no
slot, gap or chirp, before the first cycle in which fewer than eight earlier
slots have a d at or after that cycle. This is the room of the clutter
filter's descriptor queue. A gap is issued in the first cycle this allows,
and a chirp in the first cycle in which the room and its admission
conditions below all hold.

Each TX has one channel-vector group. A chirp's admission takes its TX's
group for the chirp's slow-time sample, and the chirp of that TX admitted
next waits for the release of exactly that sample. A gap takes no group, so
the live TX1 ramp of a pair whose TX0 ramp is a gap is freed by the release
of the gap sample. A TX1 gap frees the TX0 group of its own sample from the
cycle after its issue. The tracker runs for every hop with ``TRACK_EN`` and at
least one complete slow-time sample. The release of such a hop's last sample
follows the tracker's angle reads. For this the model counts the peaks the
tracker keeps from the hop power of the hop's complete chirps, which it works
out ahead of the hop engine. No chirp of a later hop is admitted before H(h),
the end of the hop's channel-vector hold, and the model fails a case in which
such a chirp would write its first channel vector before the tracker's last
read. The log names every chirp that waits for its group or for a hold.

The tracker reads the channel vectors as they stand at the hop end, the
latest complete chirp of each TX in the hop. When the hop's last sample is a
gap, these can come from different samples (in the large build, TX0 of
sample 15 and TX1 of sample 14 when only the last TX1 ramp is a gap).

In ``exp_chirps.txt`` a paced chirp reports its admission cycle less 2, the
last sample set a chirp admitted at once would have had, so the testbench's
latency monitor checks every admission exactly. A late hop adds its release
cycle to its line of ``exp_timing.txt``.

The queue limit is replayed too. Before a window opens, the model counts
the slots resolved and not yet issued and the slow-time samples resolved and
not yet started in the beamformer, and it opens the window in the first cycle
in which both counts are below their limits of eight and five, but not before
the second cycle after a MISSING or WRONG_TX gap in the window before it.
A window so held past E(k) + TOL is open in its opening cycle alone, and a
strobe in that cycle lies in it. Re-anchoring is skipped in a cycle in which either count is at its limit.
A slot that waits for room in the clutter filter has not been issued, so it
counts toward the first limit.

After a stop the model takes ``BUSY`` to fall in the last of the cycles
that Busy after a stop in the interface specification lists, from the paced
times: w + 2 for an acquisition in progress at the stop write's access phase
w, d + 1 for every resolved gap and d + 10 for every resolved chirp, v(m) + 2
for every slow-time sample, Y(h) for every hop with a tracker run and
X(h) + 4S + 2 for every hop that ended. A start requested while ``BUSY`` is
high takes place in the cycle of its fall. A run stopped with nothing queued
has no timed fall, and a case that reads ``BUSY`` after such a stop fails.

A paced case fails in the model when more than eight samples would wait for
the beamformer, when 128 or more slow-time samples are issued and not yet
released, when a hop's swap comes after its hop-end event, and when no
pending-hop entry is free for a hop.

The self-test group ``timeline`` checks the pacing against cycles worked out
by hand: the admissions of both builds at a spacing below the minimum, a gap
sample that frees nothing in the small build, a gap sample that frees the
live ramp of its pair in the large build, the release of a hop's last
sample after 0 and 3 kept peaks with the table-ready time that follows,
gaps queued behind a chirp that wait for room in the clutter filter until the
eighth slot back has reached the beamformer, a TX sequence restarted on the
ramp grid and re-acquired on the third wrong-TX strobe, the windows of gaps every 60 cycles held until the fifth sample ahead
of them has started in the beamformer, and the hold H(h) of a hop that ends
on a gap, which keeps the next hop's first chirp waiting in both builds and
its TX1 chirp in the large build. No self-test or case reaches the limit of
128 open samples, because the queue limits hold the timeline long before it.
None makes a first chirp wait for
the tracker's hold of a hop-power bank either. Worked through by hand, that
hold ends long before the next hop of the same parity starts, because the
16 NUM_TX ramp slots of the hop between take far longer than B + 2 cycles.

Slot register reads
-------------------

A case with ``state_reads FIRST LAST EVERY`` in ``case.txt`` (written by the
plant from the case's ``state_reads`` entry) gets a read of ``SLOT_STATE[0]``
with its setup phase in every EVERY-th cycle from FIRST to below LAST, each
followed three cycles later by a read of ``ALARM_SLOTS``. A read pair that
would come within four cycles of a timed write is left out. The case must be
paced, with one run and no reset, because the cycles come from the pacing.

``dv/model/slot_reads.py`` logs every change of the slot registers with the
cycle at whose end it takes effect (Events in the interface specification).
At the swap of hop h, in cycle b(16h), the live and manual flags, generation,
range start, span and angle change, and a slot with a new generation or not
live returns to MONITOR with HELD and its ``ALARM_SLOTS`` bit clear. The
event state after each decision takes effect in cycle f + 2, with
f = V(h) + 593 + 128s. A read returns the changes logged for cycles before
its setup cycle. The testbench drives the reads from ``exp_reads.txt`` and
scores them as the stream "timed reads".

Reads around starts and stops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A case with ``reads`` in ``case.txt`` (written by the plant from the case's
``reads`` entries) gets reads of ``STATUS``, ``SLOT_STATE`` and
``ALARM_SLOTS`` placed from the start cycle of a run, the access phase of its
stop or the fall of ``BUSY`` after it, and ``dv/model/timed_reads.py`` gives
their values. The case must be paced. ``STATUS`` returns RUNNING and
START_PENDING of the access-phase cycle and ``BUSY`` and ANCHORED of the
setup-phase cycle. ``BUSY`` is given after a stop and in the start cycle of a
run started after a stop, where it is low, and is masked in a line's fourth
field while a run is under way. ANCHORED is high when the access phase finds
the run running and the anchoring strobe came before the setup cycle. The
slot registers come from the slot log of the run started before the setup
cycle, whose table the run start builds at the end of its start cycle. The
model fails a read that overlaps another read or a timed write on the bus,
and a case whose ``starts`` in ``case.txt`` differ from the start cycles it
works out.
