# Output FIFO entry and drops under a known sink

import bisect

# First beat on the stream after the entry cycle, FIFO empty
RECORD_DELAY = 1
COLUMN_DELAY = 4


class Sink:
    """A sink that is ready in every cycle from stall_until on, except in its stall windows."""

    def __init__(self, windows=(), stall_until=-1):
        self.windows = sorted(windows)
        self.stall_until = stall_until
        self.starts = [first for first, _ in self.windows]
        for (first, end), (later, _) in zip(self.windows, self.windows[1:]):
            if end > later:
                raise ValueError(f"stall windows {first}:{end} and {later} overlap")

    def next_ready(self, cycle):
        """First cycle at or after cycle in which the sink is ready."""
        cycle = max(cycle, self.stall_until)
        index = bisect.bisect_right(self.starts, cycle) - 1
        while 0 <= index < len(self.windows):
            first, end = self.windows[index]
            if first <= cycle < end:
                cycle = end
            elif cycle < first:
                break
            index += 1
        return cycle


def run_fifo(items, size, delay, sink, reset_at=None):
    """Replay one FIFO.

    items are (entry cycle, beats) in entry order. An item is kept when the
    beats of the items kept before it, less the beats transferred in cycles
    before its entry, leave room for it. Beat j of a kept item is presented
    from its entry cycle plus delay plus j, after the beat before it, and
    transfers in the first cycle after that in which the sink is ready. A
    reset empties the FIFO, so an item not wholly transferred before it is
    lost. Returns one (fate, B at entry, first presented cycle, last beat
    cycle) per item, fate "kept", "dropped" or "lost".
    """
    out = []
    transfers = []
    kept_beats = 0
    last = None
    cleared = False
    for entry, beats in items:
        if reset_at is not None and not cleared and entry >= reset_at:
            # Cut every beat at or after the reset and start empty
            for index, (fate, held, first, end) in enumerate(out):
                if fate == "kept" and end >= reset_at:
                    out[index] = ("lost", held, first, end)
            transfers, kept_beats, last, cleared = [], 0, None, True
        held = kept_beats - bisect.bisect_left(transfers, entry)
        if held + beats > size:
            out.append(("dropped", held, None, None))
            continue
        kept_beats += beats
        first = None
        for beat in range(beats):
            earliest = entry + delay + beat
            if last is not None:
                earliest = max(earliest, last + 1)
            if beat == 0:
                first = earliest
            last = sink.next_ready(earliest)
            transfers.append(last)
        out.append(("kept", held, first, last))
    if reset_at is not None and not cleared:
        for index, (fate, held, first, end) in enumerate(out):
            if fate == "kept" and end >= reset_at:
                out[index] = ("lost", held, first, end)
    return out
