# Read-out, beamformer and release timing below the minimum spacing

from common import ModelError

# Clutter latency of each build and the queue depths of the specification
K_CLUT = {"small": 38, "large": 45}
QUEUE_LIMIT = 8
BF_QUEUE = 8
PENDING_HOPS = 2


class Pace:
    """Cycle of every read-out, beamformer pass and release, slot by slot.

    Slots arrive in slot order as the timeline resolves them. A complete
    chirp's admission to read-out is fixed as soon as it is resolved, so the
    timeline can ask when its chirp bank is free again.
    """

    def __init__(self, build, hop_set):
        self.build = build
        self.hop_set = hop_set
        self.k_clut = K_CLUT[build.name]
        self.pass_cycles = build.slots * (8 * build.channels + 8) + 23
        self.slots = {}
        self.last_issue = None
        self.last_admit = None
        self.last_admit_tx = {}
        self.last_admit_sample = {}
        self.last_d = None
        self.releases = []
        self.sample_d = {}
        self.b = {}
        self.v = {}
        self.hop_v = {}
        self.overwrites = []

    # Slot queue
    def add(self, slot, cycle):
        """Issue one resolved slot. Returns the admission cycle of a complete chirp."""
        k = slot.k
        earliest = cycle + 2 if self.last_issue is None else max(cycle + 2, self.last_issue + 1)
        if slot.gap:
            issue = earliest
            d = issue + 3 if self.last_d is None else max(issue + 3, self.last_d + 1)
        else:
            issue = self._admit(slot, earliest)
            d = issue + 4 * self.build.n + self.k_clut - 1
        self._check_queue(k, cycle)
        self.slots[k] = (cycle, issue)
        self.last_issue = issue
        self.last_d = d
        if slot.tx == self.build.num_tx - 1:
            self._sample(slot.hop, slot.sample, d)
        return None if slot.gap else issue

    def _admit(self, slot, earliest):
        build = self.build
        params = self.hop_set(slot.hop).per_hop()
        if params["track_en"]:
            raise ModelError(f"hop {slot.hop}: the read-out timing with the tracker running is "
                             f"not modelled")
        admit = earliest
        if self.last_admit is not None:
            admit = max(admit, self.last_admit + 2 * build.n + 1)

        # A release after the previous admission of this TX
        previous = self.last_admit_tx.get(slot.tx)
        if previous is not None:
            later = [r for r in self.releases if r > previous]
            if not later:
                raise ModelError(f"hop {slot.hop} sample {slot.sample} TX {slot.tx}: no release "
                                 f"follows the previous admission of the TX")
            admit = max(admit, later[0])

            # A release from an older sample lets the chirp overwrite vectors still to be
            # read. The expected ring keeps the older chirp's own vectors, as required.
            sample = self.last_admit_sample[slot.tx]
            if admit <= self.v.get(sample, admit):
                self.overwrites.append((slot.hop, slot.sample, slot.tx, admit, self.v[sample]))
        self.last_admit = admit
        self.last_admit_tx[slot.tx] = admit
        self.last_admit_sample[slot.tx] = 16 * slot.hop + slot.sample
        return admit

    def _check_queue(self, k, cycle):
        waiting = [j for j, (resolved, issued) in self.slots.items() if resolved < cycle and issued >= cycle]
        if len(waiting) + 1 >= QUEUE_LIMIT:
            raise ModelError(f"slot {k} at cycle {cycle}: {len(waiting)} slots wait for issue, so the "
                             f"queue limit may hold a window")

    # Beamformer passes, one slow-time sample at a time
    def _sample(self, hop, sample, d):
        m = 16 * hop + sample
        self.sample_d[m] = d
        before = self.v.get(m - 1)
        start = d + 1 if before is None else max(d + 1, before)
        if sample == 0 and hop > 0:
            if hop - 1 not in self.hop_v:
                raise ModelError(f"hop {hop}: the previous hop has no beamformer timing")
            v_last = self.hop_v[hop - 1]
            columns_read = v_last + 4 + 128 * self.build.slots
            features = v_last + 334 + 128 * self.build.slots
            start = max(start + 1, columns_read + 1, features + 2) + 2
        self.b[m] = start
        self.v[m] = start + self.pass_cycles
        self.releases.append(self.v[m] + 1)
        waiting = [j for j, taken in self.sample_d.items() if taken <= d and self.b[j] > d]
        if len(waiting) > BF_QUEUE:
            raise ModelError(f"sample {m}: the beamformer queue holds {len(waiting)} samples")
        if sample == 15:
            self.hop_v[hop] = self.v[m]

    # Release of a hop's records
    def features_done(self, hop):
        return self.hop_v[hop] + 334 + 128 * self.build.slots

    def swap(self, hop):
        return self.b.get(16 * hop)

    def releases_of(self, t_end):
        """{hop: (start of release, late)} for the completed hops, in hop order."""
        build = self.build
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
