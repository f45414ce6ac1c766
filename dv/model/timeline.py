# Chirp timeline: strobes, windows, gaps and re-anchoring

import bisect
import math

import numpy as np

from common import K_CLUT_MAX, ModelError
from pace import Pace

CAUSE_NONE, CAUSE_MISSING, CAUSE_WRONG_TX, CAUSE_CUT_SHORT, CAUSE_OVERRUN, CAUSE_REANCHOR = range(6)
INF = math.inf


class Slot:
    def __init__(self, k, build):
        self.k = k
        self.hop = k // build.ramps_per_hop
        self.sample = (k // build.num_tx) % 16
        self.tx = k % build.num_tx
        self.gap = True
        self.cause = CAUSE_NONE
        self.clip = 0
        self.last_cycle = -1
        self.resolved = None
        self.first_sample = None
        self.admitted = None


class Timeline:
    def __init__(self, build, regs, adc, status, bank_free_latency=None, paced=False):
        self.build = build
        self.regs = regs
        self.adc = adc
        self.status = status
        self.read_out = 4 * build.n + K_CLUT_MAX if bank_free_latency is None else bank_free_latency
        self.read_out_known = bank_free_latency is not None or paced
        self.pace = Pace(build, self.hop_set) if paced else None
        self.loads = {0: -1}
        self.slots = {}
        self.t_end = {}
        self.stopped_at = None
        self.anchor_cycle = None
        self.truncated = False

    # Active sets
    def hop_set(self, hop):
        return self.regs.shadow_before(max(self.loads[hop], 0))

    def set_in_force(self, cycle):
        """Active set at cycle, before any load in that cycle."""
        hop = max(h for h, when in self.loads.items() if when < cycle)
        return self.hop_set(hop)

    def window_set(self, k):
        """Set that fixes E(k) and the window of slot k."""
        return self.hop_set((k - 1) // self.build.ramps_per_hop)

    def _load(self, k, cycle):
        hop = k // self.build.ramps_per_hop
        if k % self.build.ramps_per_hop == 0 and hop not in self.loads:
            self.loads[hop] = cycle

    # Slot resolution
    def _resolve(self, k, cycle, cause):
        slot = self.slots.setdefault(k, Slot(k, self.build))
        slot.cause = cause
        slot.gap = cause != CAUSE_NONE
        slot.resolved = cycle
        if self.pace is not None:
            slot.admitted = self.pace.add(slot, cycle)
        last = self.build.ramps_per_hop - 1
        if k % self.build.ramps_per_hop == last:
            self.t_end[slot.hop] = cycle
            if slot.hop == self.hops - 1:
                self.end_bound = min(self.end_bound, cycle + self.build.l_dec + 4 * self.build.slots - 1)
        return slot

    def _next_window(self, k, expected, cycle, after_gap=False):
        self.k_next = k
        self.e_next = expected
        window = self.window_set(k)
        self.tol_next = window.tol
        self.open_at = None

        # A window opens two cycles after a gap in the window before it at the earliest
        self.open_floor = cycle + (2 if after_gap else 1)

    def _held(self, cycle):
        return self.pace is not None and self.pace.held(cycle)

    def _window_open(self):
        """Cycle in which the window of the next slot opens, as far as known now."""
        first = max(self.e_next - self.tol_next, self.open_floor)
        return first if self.pace is None else self.pace.free_from(first)

    def _window_close_cycle(self):
        if self.open_at is None:
            return INF
        return max(self.e_next + self.tol_next + 1, self.open_at + 1)

    def _accept(self, k, cycle):
        self._load(k, cycle)
        self.run = None
        spacing = self.window_set(k + 1).spacing
        self._next_window(k + 1, cycle + spacing, cycle)

        # Pick a chirp bank
        free = [b for b, (low, high) in enumerate(self.banks) if cycle > high]
        maybe = [b for b, (low, high) in enumerate(self.banks) if low < cycle <= high]
        if free:
            bank = free[0]
        elif maybe and not self.read_out_known:
            raise ModelError(f"strobe at cycle {cycle}: whether a chirp bank is free depends on the "
                             f"read-out time, which the specification does not fix")
        else:
            self.status.error("OVERRUN", cycle)
            self._resolve(k, cycle, CAUSE_OVERRUN)
            return
        self.banks[bank] = (INF, INF)
        start = int(np.searchsorted(self.adc.sample_cycles, cycle, side="right"))
        self.acq = (k, bank, start)

    def _cut_short(self, cycle):
        k, bank, start = self.acq
        self.acq = None
        self.banks[bank] = (cycle - 1, cycle - 1)
        self.status.error("CUT_SHORT", cycle)
        self._resolve(k, cycle, CAUSE_CUT_SHORT)

    def _complete(self, cycle):
        k, bank, start = self.acq
        self.acq = None
        slot = self._resolve(k, cycle, CAUSE_NONE)
        if slot.admitted is None:
            self.banks[bank] = (cycle, cycle + self.read_out)
        else:
            # The bank is read in the 2N cycles after the chirp's admission
            last_read = slot.admitted + 2 * self.build.n
            self.banks[bank] = (last_read, last_read)
        slot.last_cycle = cycle
        slot.first_sample = start
        lanes = self.adc.samples[start:start + self.build.n]
        clipped = np.any((lanes == -2048) | (lanes == 2047), axis=0)
        slot.clip = int(sum(1 << lane for lane in range(4) if clipped[lane]))
        if slot.clip:
            self.status.error("CLIP", cycle)

    # Strobe handling
    def _strobe(self, cycle, tx):
        if not self.anchored:
            if tx == 0:
                self.anchored = True
                self.anchor_cycle = cycle
                self._accept(0, cycle)
            return
        if self.acq is not None:
            self._cut_short(cycle)
        k = self.k_next
        # A strobe lies in the window while it is open, held past E(k) + TOL or not
        if self.open_at is not None:
            if tx == k % self.build.num_tx:
                self._accept(k, cycle)
            else:
                self.status.error("WRONG_TX", cycle)
                self._load(k, cycle)
                self._resolve(k, cycle, CAUSE_WRONG_TX)
                self._next_window(k + 1, self.e_next + self.window_set(k + 1).spacing, cycle, True)
                self._join_run(cycle, tx)
            return
        self.status.error("EARLY", cycle)
        self._join_run(cycle, tx)

    def _join_run(self, cycle, tx):
        """Extend or restart the re-anchoring run with a stray or wrong-TX strobe."""
        k = self.k_next
        active = self.set_in_force(cycle)
        if (self.run is not None and abs(cycle - (self.run[0] + active.spacing)) <= active.tol
                and tx == (self.run[1] + 1) % self.build.num_tx):
            self.run = (cycle, tx, self.run[2] + 1)
        else:
            self.run = (cycle, tx, 1)
        if self.run[2] >= active.reanchor and not self._held(cycle):
            self.status.error("REANCHOR", cycle)
            if tx == k % self.build.num_tx:
                self._accept(k, cycle)
            else:
                self._load(k, cycle)
                self._resolve(k, cycle, CAUSE_REANCHOR)
                self._accept(k + 1, cycle)

    def _window_close(self, cycle):
        if self.acq is not None:
            self._cut_short(cycle)
        k = self.k_next
        self._load(k, cycle)
        self.status.error("MISSING", cycle)
        self._resolve(k, cycle, CAUSE_MISSING)
        self._next_window(k + 1, self.e_next + self.window_set(k + 1).spacing, cycle, True)

    def run_until(self, hops, budget=None, stop_cycle=None, start_cycle=-1):
        self.hops = hops
        self.loads = {0: start_cycle}
        self.end_bound = INF if budget is None else budget
        self.anchored = False
        self.acq = None
        self.run = None
        self.banks = [(-INF, -INF), (-INF, -INF)]
        self.k_next, self.e_next, self.tol_next = 0, INF, 0
        self.open_at, self.open_floor = None, start_cycle
        cycles = self.adc.sample_cycles
        n_samples = len(cycles)
        strobes = self.adc.strobes
        n = self.build.n
        r = self.build.ramps_per_hop
        d_idx = int(np.searchsorted(cycles, start_cycle, side="left"))

        # Strobes in the cycle in which the run starts are ignored
        s_idx = bisect.bisect_right([c for c, _ in strobes], start_cycle)
        stop = INF if stop_cycle is None else stop_cycle

        while True:
            # Next cycle with something to do
            t_open = self._window_open() if self.anchored and self.open_at is None else INF
            t_close = self._window_close_cycle() if self.anchored else INF
            t_strobe = strobes[s_idx][0] if s_idx < len(strobes) else INF
            if self.acq is not None:
                done_idx = self.acq[2] + n - 1
                t_sample = cycles[done_idx] if done_idx < n_samples else INF
            else:
                t_sample = cycles[d_idx] if d_idx < n_samples else INF
            cycle = min(t_open, t_close, t_strobe, t_sample, stop)
            if cycle == INF or cycle > self.end_bound:
                # Work left before the stop was not replayed past the last hop
                self.truncated = cycle != INF and cycle < stop
                break
            if cycle >= stop:
                self.stopped_at = stop
                break
            cycle = int(cycle)
            if self.pace is not None:
                self.pace.forget(cycle)

            # Window opening loads the next hop's set
            if cycle == t_open:
                self.open_at = cycle
                self._load(self.k_next, cycle)

            # Sample sets up to this cycle
            if self.acq is not None:
                d_idx = max(d_idx, int(np.searchsorted(cycles, cycle, side="left")))
            if d_idx < n_samples and cycles[d_idx] == cycle:
                if self.acq is not None:
                    if d_idx - self.acq[2] + 1 == n:
                        self._complete(cycle)
                elif self.anchored:
                    self.status.error("STRAY", cycle)
                d_idx += 1

            # Window closing, then the strobe
            if self.anchored and cycle == self._window_close_cycle():
                self._window_close(cycle)
            while s_idx < len(strobes) and strobes[s_idx][0] == cycle:
                self._strobe(cycle, strobes[s_idx][1])
                s_idx += 1

        self._pair_gaps()
        return self

    def _pair_gaps(self):
        if self.build.num_tx != 2:
            return
        for k in range(0, max(self.slots, default=-1) + 1, 2):
            pair = [self.slots.get(k), self.slots.get(k + 1)]
            if None in pair:
                continue
            if pair[0].gap != pair[1].gap:
                self.status.error("PAIR_GAP", max(pair[0].resolved, pair[1].resolved))

    def resolved_slots(self, hops):
        out = []
        for k in range(hops * self.build.ramps_per_hop):
            if k not in self.slots:
                break
            out.append(self.slots[k])
        return out
