# Track table and tracker

FREE, TENTATIVE, LIVE = "free", "tentative", "live"


class Entry:
    def __init__(self, live=0, manual=0, generation=0, range_start=0, span=4, angle=0):
        self.live = live
        self.manual = manual
        self.generation = generation
        self.range_start = range_start
        self.span = span
        self.angle = angle

    def copy(self):
        return Entry(self.live, self.manual, self.generation, self.range_start, self.span,
                     self.angle)

    def position(self):
        return (self.range_start, self.span, self.angle)


class TrackSlot:
    def __init__(self):
        self.kind = FREE
        self.range_start = 0
        self.span = 4
        self.angle = 0
        self.misses = 0
        self.hits = 0
        self.claimed = False

    def centre(self):
        return self.range_start + self.span // 2

    def move(self, r_d, a_d):
        self.range_start = max(0, r_d - self.span // 2)
        self.angle = a_d


def cfar_peaks(power, p):
    bins = len(power)
    power = [int(v) for v in power]
    detected = []
    for r in range(bins):
        cells = [r + sign * d for d in range(p["guard"] + 1, p["guard"] + p["train"] + 1)
                 for sign in (-1, 1)]
        cells = [c for c in cells if 0 <= c < bins]
        n = len(cells)
        z = sum(power[c] for c in cells)
        if n > 0 and 16 * n * power[r] > p["scale"] * z:
            left = power[r - 1] if r > 0 else 0
            right = power[r + 1] if r + 1 < bins else 0
            if power[r] > left and power[r] >= right:
                detected.append(r)
    detected.sort(key=lambda r: (-power[r], r))
    return detected[:p["max_det"]]


def best_angle(y_re, y_im, r, a_re, a_im):
    channels = len(a_re)
    best = None
    for row, a in enumerate(range(-channels // 2, channels // 2)):
        acc_re = sum(int(a_re[row][n]) * int(y_re[n][r]) - int(a_im[row][n]) * int(y_im[n][r])
                     for n in range(channels))
        acc_im = sum(int(a_re[row][n]) * int(y_im[n][r]) + int(a_im[row][n]) * int(y_re[n][r])
                     for n in range(channels))
        value = acc_re * acc_re + acc_im * acc_im
        if best is None or value > best[0]:
            best = (value, a)
    return best[1]


def track_hop(slots, tracked, held, power, y_re, y_im, steer, p):
    """One tracker run. slots: TrackSlot list (updated in place); tracked: slot is not manual."""
    peaks = cfar_peaks(power, p)
    detections = [(r, best_angle(y_re, y_im, r, steer[0], steer[1])) for r in peaks]

    # Each taking-part slot picks its nearest gated detection
    choice = {}
    for i, slot in enumerate(slots):
        if not tracked[i] or slot.kind == FREE:
            continue
        best = None
        for d, (r_d, a_d) in enumerate(detections):
            dr = abs(r_d - slot.centre())
            da = abs(a_d - slot.angle)
            if dr <= p["gate_range"] and da <= p["gate_angle"]:
                if best is None or dr + da < best[0]:
                    best = (dr + da, d)
        if best is not None:
            choice[i] = best

    # A detection picked twice goes to the nearer slot, then the lower slot
    owner = {}
    for i in sorted(choice):
        distance, d = choice[i]
        if d not in owner or distance < choice[owner[d]][0]:
            owner[d] = i
    assigned = {i: d for d, i in owner.items()}

    # Update live and tentative slots
    for i, slot in enumerate(slots):
        if not tracked[i] or slot.kind == FREE:
            continue
        if i in assigned:
            r_d, a_d = detections[assigned[i]]
            if slot.kind == LIVE:
                if not held[i]:
                    slot.move(r_d, a_d)
                    slot.misses = 0
            else:
                slot.hits += 1
                slot.move(r_d, a_d)
                if slot.hits >= p["birth"]:
                    slot.kind = LIVE
                    slot.misses = 0
        elif slot.kind == LIVE:
            if not held[i]:
                slot.misses += 1
                if slot.misses >= p["death"]:
                    slot.kind = FREE
        else:
            slot.kind = FREE

    # Unassigned detections claim free tracked slots
    for d, (r_d, a_d) in enumerate(detections):
        if d in owner:
            continue
        free = [i for i, slot in enumerate(slots) if tracked[i] and slot.kind == FREE]
        if not free:
            break
        slot = slots[free[0]]
        slot.claimed = True
        slot.kind = TENTATIVE
        slot.hits = 1
        slot.misses = 0
        slot.span = p["default_span"]
        slot.move(r_d, a_d)
        if slot.hits >= p["birth"]:
            slot.kind = LIVE
    return detections
