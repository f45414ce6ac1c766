# Read-out, beamformer and release timing below the minimum spacing

import math

from common import ModelError

# Clutter latency of each build and the queue depths of the specification
K_CLUT = {"small": 38, "large": 45}
QUEUE_LIMIT = 8
SAMPLE_LIMIT = 5
DESCRIPTOR_ROOM = 8
BF_QUEUE = 8
PENDING_HOPS = 2
RELEASE_TAGS = 128


class Pace:
    """Cycle of every read-out, beamformer pass and release, slot by slot.

    Slots arrive in slot order as the timeline resolves them. A complete
    chirp's admission to read-out is fixed as soon as it is resolved, so the
    timeline can ask when its chirp bank is free again. kept_peaks(hop) gives
    the number of peaks the tracker keeps for a hop whose tracker runs.
    """

    def __init__(self, build, hop_set, kept_peaks=None):
        self.build = build
        self.hop_set = hop_set
        self.kept_peaks = kept_peaks
        self.k_clut = K_CLUT[build.name]
        self.pass_cycles = build.slots * (8 * build.channels + 8) + 23
        self.slots = {}
        self.gaps = {}
        self.last_issue = None
        self.last_admit = None
        self.last_d = None
        self.held_d = []
        self.slot_d = {}
        self.owner = {}
        self.sample_issue = {}
        self.sample_d = {}
        self.b = {}
        self.v = {}
        self.hop_v = {}
        self.hop_power_done = {}
        self.tracker_hops = set()
        self.release_cycle = {}
        self.gap_free = {}
        self.admitted_hops = set()
        self.waits = []
        self.queued_slots = []
        self.queued_samples = []
        self.hold_waits = []
        self.last_chirp_d = {}

    # Slot queue
    def add(self, slot, cycle):
        """Issue one resolved slot. Returns the admission cycle of a complete chirp."""
        k = slot.k
        earliest = cycle + 2 if self.last_issue is None else max(cycle + 2, self.last_issue + 1)
        earliest = max(earliest, self._room_from())
        if slot.gap:
            issue = earliest
            d = issue + 3 if self.last_d is None else max(issue + 3, self.last_d + 1)

            # A TX1 gap frees the TX0 group of its own sample for the next cycle
            m = 16 * slot.hop + slot.sample
            if slot.tx == 1 and self.owner.get(0) == m:
                self.gap_free[m] = issue + 1
        else:
            issue = self._admit(slot, earliest)
            d = issue + 4 * self.build.n + self.k_clut - 1
            self.last_chirp_d[slot.hop] = d
        self.queued_slots.append((cycle, issue))
        self.slots[k] = (cycle, issue)
        self.gaps[k] = slot.gap
        self.sample_issue.setdefault(16 * slot.hop + slot.sample, issue)
        self.last_issue = issue
        self.last_d = d
        self.slot_d[k] = d
        self.held_d.append(d)
        if slot.tx == self.build.num_tx - 1:
            self._sample(slot, d)
            m = 16 * slot.hop + slot.sample
            self.queued_samples.append((cycle, self.b[m]))
        return None if slot.gap else issue

    def _room_from(self):
        """First cycle in which fewer than eight issued slots still hold a clutter descriptor."""
        if self.last_issue is None:
            return -math.inf
        self.held_d = [d for d in self.held_d if d > self.last_issue]
        if len(self.held_d) < DESCRIPTOR_ROOM:
            return -math.inf
        return sorted(self.held_d)[len(self.held_d) - DESCRIPTOR_ROOM] + 1

    def _admit(self, slot, earliest):
        build = self.build
        admit = earliest
        if self.last_admit is not None:
            admit = max(admit, self.last_admit + 2 * build.n + 1)

        # Wait for the release of the sample that took the TX group
        owner = self.owner.get(slot.tx)
        if owner is not None:
            if slot.tx == 0 and owner in self.gap_free:
                freed = self.gap_free[owner]
            else:
                freed = self.release(owner)
            if freed > admit:
                self.waits.append((slot.hop, slot.sample, slot.tx, owner, freed - admit))
            admit = max(admit, freed)

        # Wait for the channel-vector hold of every earlier hop with a tracker run
        earlier = [hop for hop in self.tracker_hops if hop < slot.hop]
        for hop in earlier:
            if self.hold_end(hop) > admit:
                self.hold_waits.append((slot.hop, slot.sample, slot.tx, hop, self.hold_end(hop) - admit))
                admit = self.hold_end(hop)

        # The chirp's first channel-vector write must follow the tracker's reads
        if earlier:
            reads_done = self.angle_reads_done(max(earlier))
            if admit + 2 * build.n + self.k_clut - 1 <= reads_done:
                raise ModelError(f"hop {slot.hop} sample {slot.sample} TX {slot.tx}: admitted in "
                                 f"{admit}, so it writes before the tracker's reads of hop "
                                 f"{max(earlier)} end in {reads_done}")

        # Keep the first chirp of a hop off a hop-power bank the tracker holds
        if slot.hop not in self.admitted_hops:
            self.admitted_hops.add(slot.hop)
            for hop in self.tracker_hops:
                if hop % 2 == slot.hop % 2 and hop < slot.hop:
                    p = self.hop_power_done[hop]
                    bins = build.bins
                    if p + 1 <= admit <= p + bins + 2:
                        admit = p + bins + 3
        self.last_admit = admit
        self.owner[slot.tx] = 16 * slot.hop + slot.sample
        return admit

    # Queue limit on the timeline
    def forget(self, cycle):
        """Drop the slots and samples issued or started before cycle, which no later count needs."""
        self.queued_slots = [(r, i) for r, i in self.queued_slots if i >= cycle]
        self.queued_samples = [(r, b) for r, b in self.queued_samples if b >= cycle]

    def _waiting(self, cycle):
        """Slots and samples resolved before cycle that have not been issued or started before it."""
        slots = [i for r, i in self.queued_slots if r < cycle <= i]
        samples = [b for r, b in self.queued_samples if r < cycle <= b]
        return slots, samples

    def held(self, cycle):
        """Whether the queue limit keeps windows shut and re-anchoring off in cycle."""
        slots, samples = self._waiting(cycle)
        return len(slots) >= QUEUE_LIMIT or len(samples) >= SAMPLE_LIMIT

    def free_from(self, cycle):
        """First cycle from cycle on in which the queue limit does not hold, as far as known now."""
        while True:
            slots, samples = self._waiting(cycle)
            if len(slots) < QUEUE_LIMIT and len(samples) < SAMPLE_LIMIT:
                return cycle
            ends = []
            if len(slots) >= QUEUE_LIMIT:
                ends.append(sorted(slots)[len(slots) - QUEUE_LIMIT] + 1)
            if len(samples) >= SAMPLE_LIMIT:
                ends.append(sorted(samples)[len(samples) - SAMPLE_LIMIT] + 1)
            cycle = max(cycle + 1, max(ends))

    # Beamformer passes, one slow-time sample at a time
    def _sample(self, slot, d):
        hop, sample = slot.hop, slot.sample
        m = 16 * hop + sample
        self.sample_d[m] = d
        before = self.v.get(m - 1)
        start = d + 1 if before is None else max(d + 1, before)
        if sample == 0 and hop > 0:
            if hop - 1 not in self.hop_v:
                raise ModelError(f"hop {hop}: the previous hop has no beamformer timing")
            v_last = self.hop_v[hop - 1]
            columns_read = v_last + 4 + 128 * self.build.slots
            start = max(max(start + 1, columns_read + 1, self.features_done(hop - 1) + 2) + 1,
                        self.table_ready(hop - 1)) + 1
        self.b[m] = start
        self.v[m] = start + self.pass_cycles
        waiting = [j for j, taken in self.sample_d.items() if taken <= d and self.b[j] > d]
        if len(waiting) > BF_QUEUE:
            raise ModelError(f"sample {m}: the beamformer queue holds {len(waiting)} samples")
        if sample == 15:
            self.hop_v[hop] = self.v[m]

            # Run the tracker on a hop with a complete sample
            if self.hop_set(hop).per_hop()["track_en"] and self._hop_complete(hop):
                self.tracker_hops.add(hop)
                self.hop_power_done[hop] = max(d + 2, self.last_chirp_d[hop] + 11)

    def _hop_complete(self, hop):
        num_tx = self.build.num_tx
        first = hop * self.build.ramps_per_hop
        return any(not any(self.gaps.get(k, True) for k in range(start, start + num_tx))
                   for start in range(first, first + self.build.ramps_per_hop, num_tx))

    def release(self, m):
        """Cycle of the channel-vector release of sample m."""
        if m in self.release_cycle:
            return self.release_cycle[m]
        hop = m // 16
        if m % 16 == 15 and hop in self.tracker_hops:
            cycle = self.angle_reads_done(hop) + 1
        else:
            cycle = self.v[m] + 1
        self.release_cycle[m] = cycle
        return cycle

    def angle_reads_done(self, hop):
        """Cycle of the tracker's last channel-vector read for hop."""
        angle_start = max(self.hop_v[hop] + 1, self.detector_end(hop) + 1)
        peaks = self.kept_peaks(hop)
        return angle_start + 1 if peaks == 0 else angle_start + peaks * self.build.channels + 3

    def hold_end(self, hop):
        """H(hop), the first cycle after the channel-vector hold of a hop with a tracker run."""
        return max(self.hop_power_done[hop], self.v[16 * hop + 14]) + 1

    # Tracker and feature times
    def detector_end(self, hop):
        params = self.hop_set(hop).per_hop()
        return self.hop_power_done[hop] + self.build.bins + max(params["guard"] + params["train"], 7) + 18

    def features_done(self, hop):
        return self.hop_v[hop] + 465 + 128 * self.build.slots

    def table_ready(self, hop):
        if hop not in self.tracker_hops:
            return 0
        return self.features_done(hop) + 17 * self.build.slots + 40

    def swap(self, hop):
        return self.b.get(16 * hop)

    # Release of a hop's records
    def releases_of(self, t_end):
        """{hop: (start of release, late)} for the completed hops, in hop order."""
        build = self.build
        self._check_tags()
        out = {}
        previous = None
        for hop in sorted(t_end):
            if hop not in self.hop_v:
                raise ModelError(f"hop {hop}: no beamformer timing for its last sample")
            start = t_end[hop] + build.l_dec - 3
            start = max(start, self.features_done(hop) + 3)
            if previous is not None:
                start = max(start, previous + 4 * build.slots + 1)

            # Two pending-hop entries, each held until the hop's last record beat
            holding = [h for h in out if out[h][0] + 4 * build.slots > t_end[hop] + 1]
            if len(holding) >= PENDING_HOPS:
                raise ModelError(f"hop {hop}: no pending-hop entry is free, so its records would be "
                                 f"dropped, which the model does not cover")
            swap = self.swap(hop + 1)
            if swap is not None and hop + 1 in t_end and swap >= t_end[hop + 1]:
                raise ModelError(f"hop {hop + 1}: the swap comes after its hop-end event")
            out[hop] = (start, start > t_end[hop] + build.l_dec - 3)
            previous = start
        return out

    def _check_tags(self):
        # Count open samples, as a release names its sample by hop mod 8 and index
        issued = sorted(self.sample_issue)
        released = {m: self.release(m) if m in self.v else math.inf for m in issued}
        for m in issued:
            cycle = self.sample_issue[m]
            open_samples = [j for j in issued if self.sample_issue[j] <= cycle < released[j]]
            if len(open_samples) >= RELEASE_TAGS:
                raise ModelError(f"sample {m}: {len(open_samples)} samples issued and not released")
