# Whole-block transaction model

import numpy as np

import event
import feat
import stft
from bf import Beamformer
from caseio import read_adc, read_apb, read_case
from clutter import Clutter
from common import K_CLUT_MAX, Build, ModelError, steering
from fifo import COLUMN_DELAY, RECORD_DELAY, Sink, run_fifo
from ingest import ingest
from regs import IRQ_ALARM, IRQ_CANDIDATE, IRQ_HOP_DONE, RegisterFile, StatusBits
from rfft import range_profiles
from slot_reads import SlotLog
from timeline import Timeline
from track import FREE, LIVE, Entry, TrackSlot, cfar_peaks, track_hop


class SlotState:
    """Per-slot state kept across hops by the beamformer, features and events."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.fill = 0
        self.centroid = 0
        self.history = [0] * 16
        self.state = event.MONITOR
        self.timer = 0
        self.count = 0


class Run:
    """One run, from the cycle the run starts to its stop."""

    def __init__(self, model, start, stop, hops):
        self.model = model
        self.options = model.options
        self.build = model.build
        self.adc = model.adc
        self.regs = model.regs
        self.status = model.status
        self.start = start
        self.stop = stop
        self.hops = hops
        self.requested = None
        self.fall = None

    def log(self, text):
        print(f"model: {text}", flush=True)

    def run(self):
        build = self.build
        budget = int(self.options["budget"]) if "budget" in self.options else None
        latency = self.options.get("bank_free_latency")
        self.timeline = Timeline(build, self.regs, self.adc, self.status,
                                 None if latency is None else int(latency), "paced" in self.options)
        self.cv = {}
        self.hop_power = {}
        self.clutter = Clutter(build)
        self.chirps_done = 0
        if self.timeline.pace is not None:
            self.timeline.pace.kept_peaks = self._kept_peaks
        self.timeline.run_until(self.hops, budget, self.stop, self.start)
        self.slots = self.timeline.resolved_slots(self.hops)
        self.completed_hops = [h for h in range(self.hops) if h in self.timeline.t_end]

        # Release times follow the beamformer when the case is paced
        self.plan = {}
        if self.timeline.pace is not None:
            t_end = {h: self.timeline.t_end[h] for h in self.completed_hops}
            self.plan = self.timeline.pace.releases_of(t_end)
            late = [h for h in self.plan if self.plan[h][1]]
            self.log(f"paced read-out: {len(late)} hops released late {late}")
            for hop, sample, tx, owner, wait in self.timeline.pace.waits:
                self.log(f"paced read-out: hop {hop} sample {sample} TX {tx} waits {wait} cycles "
                         f"for the release of sample {owner % 16} of hop {owner // 16}")
            for hop, sample, tx, held, wait in self.timeline.pace.hold_waits:
                self.log(f"paced read-out: hop {hop} sample {sample} TX {tx} waits {wait} cycles "
                         f"for the channel-vector hold of hop {held}")
        self.log(f"timeline resolved {len(self.slots)} ramp slots, "
                 f"{len(self.completed_hops)} of {self.hops} hops completed")
        self._chirp_path()
        self._hops()
        self.fall = self.busy_fall()
        return self

    def busy_fall(self):
        """Cycle in which BUSY falls after the stop, from the paced times, or None."""
        pace = self.timeline.pace
        if pace is None or self.stop is None or self.timeline.truncated:
            return None
        build = self.build
        w = self.stop - 1
        falls = []

        # An acquisition in progress at the stop
        if self.timeline.acq is not None:
            falls.append(w + 2)

        # Every resolved slot on its way to the beamformer
        for k, slot in self.timeline.slots.items():
            falls.append(pace.slot_d[k] + (1 if slot.gap else 10))

        # Beamformer passes, tracker tables and releases
        falls += [v + 2 for v in pace.v.values()]
        falls += [pace.table_ready(h) for h in pace.tracker_hops]
        falls += [self.plan[h][0] + 4 * build.slots + 2 for h in self.completed_hops]
        # With nothing queued there is no fall to time
        return max(falls, default=None)

    # Ingest, range FFT and clutter for every complete chirp
    def _chirp_path(self):
        self._chirps_until(len(self.slots))
        limit = len(self.slots)
        self.cv = {k: vectors for k, vectors in self.cv.items() if k < limit}
        complete = [s for s in self.slots if not s.gap]
        self.hop_power = {h: p for h, p in self.hop_power.items()
                          if any(s.hop == h for s in complete)}
        if complete:
            self.log(f"chirp path processed {len(complete)} complete chirps")

    def _chirps_until(self, end):
        """Process the complete chirps of slots below end, in slot order, once each."""
        build = self.build
        slots = [self.timeline.slots[k] for k in range(self.chirps_done, end)]
        self.chirps_done = max(self.chirps_done, end)
        complete = [s for s in slots if not s.gap]
        if not complete:
            return
        samples = np.stack([self.adc.samples[s.first_sample:s.first_sample + build.n]
                            for s in complete])
        y_re_all, y_im_all = range_profiles(ingest(samples, build.n))
        for index, slot in enumerate(complete):
            shift = self.timeline.hop_set(slot.hop).clutter_shift
            y_re, y_im = self.clutter.chirp(slot.tx, y_re_all[index], y_im_all[index], shift)
            self.cv[slot.k] = (y_re, y_im)
            power = (y_re * y_re + y_im * y_im).sum(axis=0)
            if slot.hop in self.hop_power:
                self.hop_power[slot.hop] += power
            else:
                self.hop_power[slot.hop] = power

    def _kept_peaks(self, hop):
        """Peaks the tracker keeps for hop, from the hop power of its complete chirps."""
        self._chirps_until((hop + 1) * self.build.ramps_per_hop)
        return len(cfar_peaks(self.hop_power[hop], self.timeline.hop_set(hop).per_hop()))

    def _sample_vectors(self, m):
        """Channel vectors of slow-time sample m, or None for a gap sample."""
        build = self.build
        ks = [m * build.num_tx + t for t in range(build.num_tx)]
        if any(k not in self.cv for k in ks):
            return None
        y_re = np.concatenate([self.cv[k][0] for k in ks], axis=0)
        y_im = np.concatenate([self.cv[k][1] for k in ks], axis=0)
        return y_re, y_im

    def _hop_end_vectors(self, h):
        """Channel vectors at the end of hop h: each TX group holds its TX's latest complete chirp."""
        build = self.build
        first = h * build.ramps_per_hop
        groups = []
        for tx in range(build.num_tx):
            ks = [k for k in range(first + tx, first + build.ramps_per_hop, build.num_tx)
                  if k in self.cv]
            if not ks:
                return None
            groups.append(self.cv[ks[-1]])
        y_re = np.concatenate([group[0] for group in groups], axis=0)
        y_im = np.concatenate([group[1] for group in groups], axis=0)
        return y_re, y_im

    def _initial_table(self, params):
        table = []
        for cfg in params["slots"]:
            generation = (self.model.generations[len(table)] + 1) & 0xFF
            if cfg["manual"]:
                table.append(Entry(live=1, manual=1, generation=generation,
                                   range_start=cfg["range_start"], span=cfg["span"],
                                   angle=cfg["angle"]))
            else:
                table.append(Entry(live=0, manual=0, generation=generation, range_start=0, span=1,
                                   angle=0))
        return table

    def _next_table(self, table, params):
        """Swap: the table for the next hop from this hop's set and tracker result."""
        new_table = []
        for i, (old, cfg) in enumerate(zip(table, params["slots"])):
            entry = old.copy()
            reborn = False
            if cfg["manual"]:
                entry.live, entry.manual = 1, 1
                entry.range_start, entry.span, entry.angle = cfg["range_start"], cfg["span"], cfg["angle"]
                self.tracker[i] = TrackSlot()
            else:
                if not params["track_en"]:
                    self.tracker[i] = TrackSlot()
                track = self.tracker[i]
                entry.manual = 0
                entry.live = int(track.kind == LIVE)

                # A slot that died and was claimed again in one tracker run holds a new occupant
                reborn = track.claimed and entry.live and old.live
                track.claimed = False
                if entry.live:
                    entry.range_start, entry.span, entry.angle = track.range_start, track.span, track.angle
                else:
                    entry.range_start, entry.span, entry.angle = 0, 1, 0
            changed = (entry.live != old.live or reborn
                       or (entry.live and entry.manual != old.manual)
                       or (entry.manual and old.manual and entry.position() != old.position()))
            if changed:
                entry.generation = (old.generation + 1) & 0xFF
            new_table.append(entry)
        return new_table

    def _hops(self):
        build = self.build
        bf = Beamformer(build)
        steer = steering(build.channels)
        total_samples = 16 * self.hops
        self.ring_re = np.zeros((build.slots, total_samples), dtype=np.int64)
        self.ring_im = np.zeros((build.slots, total_samples), dtype=np.int64)
        self.ring_gap = np.zeros((build.slots, total_samples), dtype=np.int64)
        self.records = []
        self.columns = []
        self.release = {}
        self.ring_lines = []
        state = [SlotState() for _ in range(build.slots)]
        self.tracker = [TrackSlot() for _ in range(build.slots)]
        self.slot_log = SlotLog(build.slots)
        table = None
        params = None

        # The run start builds the table for hop 0 from the manual settings
        initial = self._initial_table(self.timeline.hop_set(0).per_hop())
        for i, entry in enumerate(initial):
            self.slot_log.table(self.start, i, entry, True)

        # A stopped run still beamforms the resolved samples of its unfinished hop
        hops = list(self.completed_hops)
        partial = {}
        unfinished = len(self.completed_hops)
        resolved = {s.k for s in self.slots}
        count = 0
        while count < 16 and all((16 * unfinished + count) * build.num_tx + t in resolved
                                 for t in range(build.num_tx)):
            count += 1
        if count and unfinished < self.hops:
            hops.append(unfinished)
            partial[unfinished] = count

        for h in hops:
            hop_params = self.timeline.hop_set(h).per_hop()

            # Swap the track table
            if table is None:
                table = [entry.copy() for entry in initial]
                for s in state:
                    s.clear()
            else:
                new_table = self._next_table(table, params)
                swap = self.timeline.pace.swap(h) if self.timeline.pace is not None else None
                for i in range(build.slots):
                    cleared = new_table[i].generation != table[i].generation
                    if cleared:
                        state[i].clear()
                    if swap is not None:
                        self.slot_log.table(swap, i, new_table[i], cleared)
                table = new_table
            params = hop_params

            # Beamform the hop's slow-time samples
            ms = list(range(16 * h, 16 * h + partial.get(h, 16)))
            vectors = [self._sample_vectors(m) for m in ms]
            good = [i for i, v in enumerate(vectors) if v is not None]
            if good:
                y_re = np.stack([vectors[i][0] for i in good])
                y_im = np.stack([vectors[i][1] for i in good])
            for i, entry in enumerate(table):
                q_re = np.zeros(len(ms), dtype=np.int64)
                q_im = np.zeros(len(ms), dtype=np.int64)
                if good:
                    r_part, i_part = bf.samples(y_re, y_im, entry.range_start, entry.span,
                                                entry.angle, state[i].centroid)
                    q_re[good], q_im[good] = r_part, i_part
                gap = np.array([0 if v is not None else 1 for v in vectors], dtype=np.int64)
                self.ring_re[i, ms] = q_re
                self.ring_im[i, ms] = q_im
                self.ring_gap[i, ms] = gap
                state[i].fill = min(128, state[i].fill + 16)
            for offset, m in enumerate(ms):
                self.ring_lines.append((h, offset, [(int(self.ring_gap[i, m]), int(self.ring_re[i, m]),
                                                     int(self.ring_im[i, m]))
                                                    for i in range(build.slots)]))

            if h in partial:
                break

            # Columns, features and events
            clip = 0
            for slot in self.slots:
                if slot.hop == h and not slot.gap:
                    clip |= slot.clip
            release = self.timeline.t_end[h] + build.l_dec
            late = 0
            if h in self.plan:
                start, late = self.plan[h]
                release = start + 3
                if late:
                    self.status.error("LATE", start + 1)
            self.release[h] = release
            # HOP_DONE is set in X(h) + 1, two cycles before the first record beat
            self.status.irq(IRQ_HOP_DONE, release - 2)
            hop_records = []
            for i, entry in enumerate(table):
                s = state[i]
                window = np.arange(16 * h - 112, 16 * h + 16)
                c_re = np.zeros(128, dtype=np.int64)
                c_im = np.zeros(128, dtype=np.int64)
                first = 128 - s.fill
                c_re[first:] = self.ring_re[i, window[first:]]
                c_im[first:] = self.ring_im[i, window[first:]]
                gaps = int(self.ring_gap[i, window[first:]].sum())
                power_fft, e, shift, _ = stft.column(c_re, c_im)
                power = stft.velocity_order(power_fft)
                g = stft.scale(e, shift)
                valid = int(entry.live and s.fill == 128 and gaps <= params["gap_limit"])
                f = feat.features(power, g, valid, params)
                alarm_entered = candidate_entered = 0
                swing = 0
                if valid:
                    s.history = [f["entry"]] + s.history[:15]
                    swing = feat.swing(s.history)
                    s.centroid = feat.returned_centroid(f["c16"])
                    before = s.state
                    s.state, s.timer, s.count = event.step(s.state, s.timer, s.count,
                                                           f["total"], swing, params)
                    alarm_entered = int(s.state == event.ALARM and before != event.ALARM)
                    candidate_entered = int(s.state == event.CANDIDATE and before != event.CANDIDATE)
                # A decision sets its bit three cycles after its feature set leaves
                decided = release
                if self.timeline.pace is not None and h in self.timeline.pace.hop_v:
                    decided = self.timeline.pace.hop_v[h] + 593 + 128 * i + 3
                self.slot_log.decision(decided - 1, i, s.state)
                if alarm_entered:
                    self.status.irq(IRQ_ALARM, decided)
                if candidate_entered:
                    self.status.irq(IRQ_CANDIDATE, decided)
                f["swing"] = swing
                hop_records.append(self._record(h, i, entry, s, f, valid, g, gaps, clip,
                                                alarm_entered, candidate_entered, late))
                if entry.live:
                    header = (i | entry.generation << 4 | entry.live << 12 | valid << 13
                              | (g & 0x7F) << 16 | (gaps & 0xFF) << 24)
                    self.columns.append((h, [h & 0xFFFFFFFF, header] + [int(p) for p in power]))
            self.records.extend((h, beats) for beats in hop_records)

            # Tracker for the next hop's table
            last = self._hop_end_vectors(h) if good else None
            if last is not None:
                held = [int(s.state in event.HELD_STATES) for s in state]
                tracked = [not cfg["manual"] for cfg in params["slots"]]
                if params["track_en"]:
                    track_hop(self.tracker, tracked, held, self.hop_power[h], last[0], last[1],
                              steer, params)
        self.model.generations = [entry.generation for entry in (table or initial)]
        self.log(f"hop engine produced {len(self.records)} records and {len(self.columns)} columns")

    def _record(self, h, i, entry, s, f, valid, g, gaps, clip, alarm_entered, candidate_entered,
                late):
        timer = s.timer if s.state == event.CANDIDATE else s.count if s.state == event.STILL_CHECK else 0
        beat0 = ((h & 0xFFFFFFFF) | i << 32 | entry.generation << 36 | s.state << 44
                 | entry.live << 47 | valid << 48 | f["below_floor"] << 49 | alarm_entered << 50
                 | candidate_entered << 51 | int(late) << 52 | entry.manual << 53
                 | (entry.range_start & 0xFF) << 56)
        beat1 = f["total"] | f["band0"] << 16 | f["band1"] << 32 | (g & 0x7F) << 48 | (gaps & 0xFF) << 56
        beat2 = ((f["c16"] & 0xFFF) | f["d16"] << 16 | (f["env10"] & 0xFF) << 32
                 | (f["env90"] & 0xFF) << 40 | f["swing"] << 48 | (entry.angle & 0xF) << 56
                 | (entry.span & 0xF) << 60)
        beat3 = (timer & 0xFFF) | (clip & 0xF) << 12
        return [beat0, beat1, beat2, beat3]


class Model:
    def __init__(self, case_dir):
        self.case_dir = case_dir
        self.options = read_case(case_dir / "case.txt")
        self.build = Build(self.options["build"])
        self.adc = read_adc(case_dir / "adc.txt")
        if self.adc.build != self.build.name:
            raise ModelError(f"adc.txt is for the {self.adc.build} build, case.txt for {self.build.name}")
        self.writes = read_apb(case_dir / "apb.txt")
        self.hops = int(self.options["hops"])
        self.reset_at = int(self.options["reset_at"]) if "reset_at" in self.options else None
        self.after_reset = []
        if self.reset_at is not None:
            self.after_reset = [w for w in self.writes if w[0] >= self.reset_at]
            self.writes = [w for w in self.writes if w[0] < self.reset_at]
        self.regs = RegisterFile(self.build, self.writes)
        self.status = StatusBits()
        self.generations = [0] * self.build.slots

    def log(self, text):
        print(f"model: {text}", flush=True)

    def _busy_until(self, run):
        """Latest cycle at which a unit of a stopped run may still be busy."""
        build = self.build
        last = [s.last_cycle for s in run.slots if not s.gap]
        busy = max(last, default=-1) + 4 * build.n + K_CLUT_MAX + 2 * (8 * build.channels + 8) * build.slots
        if run.release:
            busy = max(busy, max(run.release.values()) + 4 * build.slots)
        return busy

    def _run_segments(self, segments, start, hops_left, limit=None):
        """Model the runs of one register file until limit. Returns the hops left."""
        requested = None
        for index, (stop, restart) in enumerate(segments):
            if limit is not None and (stop is None or stop > limit):
                stop, restart = limit, None
            run = Run(self, start, stop, hops_left).run()
            run.requested = requested
            self.runs.append(run)
            hops_left -= len(run.completed_hops)
            if restart is None or hops_left <= 0:
                break

            # A start requested while BUSY is high waits for its fall
            if run.fall is None:
                if restart <= self._busy_until(run):
                    raise ModelError(f"restart at cycle {restart}: whether STATUS.BUSY is low depends "
                                     f"on timing the specification does not fix")
                begin = restart
            else:
                begin = max(restart, run.fall)
                following = segments[index + 1][0] if index + 1 < len(segments) else None
                if following is not None and following <= begin:
                    raise ModelError(f"the start requested in cycle {restart} is cancelled before "
                                     f"BUSY falls in cycle {run.fall}, which the model does not cover")
            self.log(f"run stopped at cycle {stop}, BUSY falls in cycle {run.fall}, start requested "
                     f"from cycle {restart}, restarted at cycle {begin}")
            requested, start = restart, begin
        return hops_left

    def run(self):
        self.runs = []
        hops_left = self._run_segments(self.regs.run_segments(), -1, self.hops, self.reset_at)
        if "starts" in self.options:
            # The case placed its reads and strobes for these start cycles
            want = [int(cycle) for cycle in self.options["starts"].split()]
            got = [run.start for run in self.runs[1:]]
            if want != got:
                raise ModelError(f"runs start in cycles {got}, the case expects {want}")
        self.lost_runs = 0
        self.presented_before_reset = []
        if self.reset_at is not None:
            self._check_reset()

            # A run enabled after the reset starts from reset values and zero generations
            self.lost_runs = len(self.runs)
            after = RegisterFile(self.build, self.after_reset)
            start = after.first_start(self.reset_at)
            if start is not None and hops_left > 0:
                self.log(f"run enabled again after the reset, starting at cycle {start}")
                self.regs = after
                self.status = StatusBits()
                self.generations = [0] * self.build.slots
                self._run_segments(after.run_segments(start), start, hops_left)

        # Both streams over every run
        self.records = [(h, run.release[h], run.timeline.t_end[h], beats, index)
                        for index, run in enumerate(self.runs) for h, beats in run.records]
        self.columns = [(h, run.release[h], run.timeline.t_end[h], beats, index)
                        for index, run in enumerate(self.runs) for h, beats in run.columns]
        if self._sinks_known():
            self._exact_drops()
        else:
            self._drops()
        self._status()
        return self

    def _stream_drops(self, items, capacity, stall_until, error):
        """items: (hop, first entry cycle, last entry cycle, beats). Returns the kept flags."""
        kept = []
        occupancy = 0
        ordinal = {}
        for hop, low, high, beats in items:
            ordinal[hop] = ordinal.get(hop, -1) + 1
            if high < stall_until:
                keep = occupancy + beats <= capacity
                occupancy += beats if keep else 0
                if not keep:
                    # Every dropped item counts, so give each its own cycle
                    self.status.error(error, low + ordinal[hop])
            elif low >= stall_until + occupancy:
                keep = True
            else:
                raise ModelError(f"hop {hop}: whether an item of {beats} beats fits the FIFO after "
                                 f"the stall ending at cycle {stall_until} depends on timing the "
                                 f"specification does not fix")
            kept.append(keep)
        return kept

    def _window_drops(self, items, capacity, windows, random, error):
        """Drops under sink stall windows. items: (hop, first entry cycle, last entry cycle, beats).

        The sink is ready outside the windows, every cycle or at random. An
        item is kept or dropped only when every FIFO fill that the entry
        times and the sink allow gives the same answer.
        """
        pairs = [int(v) for v in windows.split()]
        windows = sorted(zip(pairs[0::2], pairs[1::2]))
        for (first, end), (later, _) in zip(windows, windows[1:]):
            if end > later:
                raise ModelError(f"stall windows {first}:{end} and {later} overlap")
        # The sink's ready follows a window edge within two cycles, and a
        # drained FIFO takes a few more cycles to show it
        edge, slack = 2, 16

        # Count the cycles in which the sink may take a beat
        def ready_cycles(low, high):
            total = max(0, high - low)
            for first, end in windows:
                total -= max(0, min(end - edge, high) - max(first + edge, low))
            return total

        # Step past count ready cycles, as slow as the sink may be
        def drained_by(cycle, count):
            count = 4 * count + 64 if random else count + slack
            for first, end in windows:
                first, end = first - edge, end + edge
                if end <= cycle:
                    continue
                if cycle + count <= first:
                    break
                count -= max(0, first - cycle)
                cycle = end
            return cycle + count

        kept = []
        ordinal = {}
        empty_from = None
        busy_low, busy_beats = 0, 0
        for hop, low, high, beats in items:
            ordinal[hop] = ordinal.get(hop, -1) + 1
            if empty_from is None or low >= empty_from:
                busy_low, busy_beats = low, 0
            most = busy_beats
            least = max(0, busy_beats - ready_cycles(busy_low, high))
            if most + beats <= capacity:
                keep = True
            elif least + beats > capacity:
                keep = False
            else:
                raise ModelError(f"hop {hop}: whether an item of {beats} beats fits the FIFO "
                                 f"({least} to {most} beats held) depends on timing the "
                                 f"specification does not fix")
            if keep:
                busy_beats += beats
                empty_from = drained_by(high, busy_beats)
            else:
                # Every dropped item counts, so give each its own cycle
                self.status.error(error, low + ordinal[hop])
                self.log(f"hop {hop}: item {ordinal[hop]} of {beats} beats dropped ({error})")
            kept.append(keep)
        return kept

    def _sinks_known(self):
        """Both sinks follow their stall windows and stall_until alone, so every beat is known."""
        windows = any(f"{sink}_stalls" in self.options for sink in ("evt", "spec"))
        random = any(f"{sink}_backpressure" in self.options for sink in ("evt", "spec"))
        return windows and not random

    def _sink(self, sink):
        pairs = [int(v) for v in self.options.get(f"{sink}_stalls", "").split()]
        try:
            return Sink(list(zip(pairs[0::2], pairs[1::2])),
                        int(self.options.get(f"{sink}_stall_until", -1)))
        except ValueError as error:
            raise ModelError(str(error)) from error

    def _entry(self, item, column):
        """Entry cycle of a record or column: X(h) + 2 + 4s, or V(h) + 436 + 128s."""
        h, release, _, beats, index = item
        if not column:
            return release - 1 + 4 * (beats[0] >> 32 & 0xF)
        pace = self.runs[index].timeline.pace
        if pace is None or h not in pace.hop_v:
            raise ModelError(f"hop {h}: the column entry cycles need the paced read-out")
        return pace.hop_v[h] + 436 + 128 * (beats[1] & 0xF)

    def _exact_drops(self):
        """Keep or drop every item at its entry cycle against the sink's known ready."""
        build = self.build
        self.presented_before_reset = []
        streams = (("evt", self.records, False, build.evt_fifo_beats, RECORD_DELAY, "EVT_DROP"),
                   ("spec", self.columns, True, build.spec_fifo_beats, COLUMN_DELAY, "SPEC_DROP"))
        for sink, stream, column, size, delay, error in streams:
            # Items of a run before the reset that would enter after it are never formed
            entries = [self._entry(item, column) for item in stream]
            formed = [(item, entry) for item, entry in zip(stream, entries)
                      if self.reset_at is None or item[4] >= self.lost_runs or entry < self.reset_at]
            fates = run_fifo([(entry, 4 if not column else 130) for _, entry in formed], size, delay,
                             self._sink(sink), self.reset_at)
            kept = []
            for (item, entry), (fate, held, first, end) in zip(formed, fates):
                h, slot = item[0], (item[3][0] >> 32 & 0xF) if not column else item[3][1] & 0xF
                lost_run = self.reset_at is not None and item[4] < self.lost_runs
                if fate == "dropped" and not lost_run:
                    self.status.error(error, entry + 1)
                if fate != "kept":
                    self.log(f"{sink} hop {h} slot {slot}: {fate} at entry cycle {entry} "
                             f"with {held} beats held")
                # A record cut by the reset was presented, so its hop end is listed
                if not column and fate == "lost" and first < self.reset_at:
                    self.presented_before_reset.append((h, item[2], item[1]))
                kept.append(fate == "kept")
            drops = sum(1 for fate in fates if fate[0] == "dropped")
            self.log(f"{sink} stream: {kept.count(True)} items kept, {drops} dropped, "
                     f"{len(fates) - kept.count(True) - drops} lost at the reset")
            if column:
                self.columns = [item[:4] for (item, _), k in zip(formed, kept) if k]
            else:
                self.formed_records = [(item[3], k) for (item, _), k in zip(formed, kept)
                                       if self.reset_at is None or item[4] >= self.lost_runs]
                self.records = [item[:4] for (item, _), k in zip(formed, kept) if k]

    def _drops(self):
        build = self.build
        tail = 4 * build.slots
        for key in self.options:
            if (key.endswith("_stall_until") and key not in ("evt_stall_until", "spec_stall_until")
                    or key.endswith("_stalls") and key not in ("evt_stalls", "spec_stalls")):
                raise ModelError(f"case option {key} is not modelled")
        if (("evt_backpressure" in self.options or "spec_backpressure" in self.options)
                and not ("evt_stalls" in self.options or "spec_stalls" in self.options)):
            self.log("sink backpressure assumed to drain the FIFOs between hops (no drops)")

        # Items of the runs before a reset are lost with their FIFO when the sink
        # is stalled past the reset, and otherwise were streamed out before it
        self.records = self._after_reset(self.records, "evt_stall_until")
        self.columns = self._after_reset(self.columns, "spec_stall_until")

        # Records enter at their release time, columns while the hop's decisions form
        items = [(h, release, release + tail, 4) for h, release, end, _, _ in self.records]
        kept = self._sink_drops("evt", items, build.evt_fifo_beats, "EVT_DROP")
        self.formed_records = [(r[3], k) for r, k in zip(self.records, kept)]
        self.records = [r[:4] for r, k in zip(self.records, kept) if k]
        items = [(h, end, release + tail, 130) for h, release, end, _, _ in self.columns]
        kept = self._sink_drops("spec", items, build.spec_fifo_beats, "SPEC_DROP")
        self.columns = [c[:4] for c, k in zip(self.columns, kept) if k]

    def _sink_drops(self, sink, items, capacity, error):
        stall = int(self.options.get(f"{sink}_stall_until", -1))
        windows = self.options.get(f"{sink}_stalls")
        if windows is None:
            return self._stream_drops(items, capacity, stall, error)
        if stall >= 0 or self.reset_at is not None:
            raise ModelError(f"{sink}_stalls is not modelled together with a stall until a "
                             f"cycle or a reset")
        random = f"{sink}_backpressure" in self.options
        return self._window_drops(items, capacity, windows, random, error)

    def _after_reset(self, items, stall_key):
        if self.reset_at is None or int(self.options.get(stall_key, -1)) <= self.reset_at:
            return items
        lost = [item for item in items if item[4] < self.lost_runs]
        if lost:
            self.log(f"{len(lost)} items of {stall_key.split('_')[0]} stream held in the FIFO at the reset")

        # The sink was stalled from the start, so the first item released stays presented
        first = [item for item in lost if item[1] < self.reset_at][:1]
        if stall_key == "evt_stall_until":
            self.presented_before_reset = [(h, t_end, release) for h, release, t_end, _, _ in first]
        return [item for item in items if item[4] >= self.lost_runs]

    def _check_reset(self):
        """Everything the model lists must be finished before the reset, everything else lost."""
        build = self.build
        run = self.runs[-1]
        stalled = all(int(self.options.get(key, -1)) > self.reset_at
                      for key in ("evt_stall_until", "spec_stall_until"))
        for h in run.completed_hops:
            # Both sinks stalled past the reset hide a hop in decision
            if not stalled and run.timeline.t_end[h] < self.reset_at <= run.release[h] + 4 * build.slots:
                raise ModelError(f"reset at cycle {self.reset_at} falls while hop {h} is decided")
        last = [s.last_cycle for s in run.slots if not s.gap]
        latest = max(last, default=-1) + 4 * build.n + K_CLUT_MAX + 2 * (8 * build.channels + 8) * build.slots
        if last and latest >= self.reset_at:
            raise ModelError(f"reset at cycle {self.reset_at} may cut the processing of the chirp "
                             f"ending at cycle {max(last)}, which the specification does not time")

        # Ring samples of an unfinished hop wait for the swap, which waits for the last decisions
        unfinished = [s for s in run.slots if s.hop not in run.completed_hops]
        previous = max(run.completed_hops, default=None)
        if unfinished and previous is not None and self.reset_at <= run.release[previous] + 4 * build.slots:
            raise ModelError(f"reset at cycle {self.reset_at}: the ring samples of hop "
                             f"{unfinished[0].hop} wait for the decisions of hop {previous}")
        self.log(f"reset at cycle {self.reset_at}: outputs finished before it are kept, "
                 f"all status cleared")

    def _status(self):
        build = self.build
        releases = [run.release[h] for run in self.runs[self.lost_runs:] for h in run.completed_hops]
        if releases:
            self.status_cycle = max(releases) + 4 * build.slots - 1
        else:
            bound = self.runs[-1].timeline.end_bound
            self.status_cycle = bound if bound != float("inf") else 0
        self.err_status, self.err_counts, self.irq_status = self.status.final(
            self.writes, self.status_cycle)
        if self.lost_runs == len(self.runs):
            self.err_status, self.err_counts, self.irq_status = 0, [0] * len(self.err_counts), 0
