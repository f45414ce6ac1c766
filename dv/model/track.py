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
        self.shadows = 0
        self.hits = 0
        self.claimed = False

    def centre(self):
        return self.range_start + self.span // 2

    def move(self, r_d, a_d):
        self.range_start = max(0, r_d - self.span // 2)
        self.angle = a_d


def cfar_peaks(power, p):
    """Kept peaks of the smallest-of CA-CFAR, strongest first."""
    bins = len(power)
    power = [int(v) for v in power]
    guard, train = p["guard"], p["train"]
    detected = []
    for r in range(p["min_range"], bins):
        passed = False
        for cells in (range(r - guard - train, r - guard), range(r + guard + 1, r + guard + train + 1)):
            cells = [c for c in cells if 0 <= c < bins]
            if cells and 16 * len(cells) * power[r] > p["scale"] * sum(power[c] for c in cells):
                passed = True
        if not passed:
            continue

        # Peak over PEAK bins on each side, missing bins taken as zero
        def level(c):
            return power[c] if 0 <= c < bins else 0
        if all(power[r] > level(r - k) and power[r] >= level(r + k) for k in range(1, p["peak"] + 1)):
            detected.append(r)
    detected.sort(key=lambda r: (-power[r], r))
    return detected[:p["max_det"]]


def beam_powers(y_re, y_im, r, a_re, a_im):
    """D(a) for every angle bin a from -C/2 to C/2 - 1, exact."""
    channels = len(a_re)
    values = []
    for row in range(channels):
        acc_re = sum(int(a_re[row][n]) * int(y_re[n][r]) - int(a_im[row][n]) * int(y_im[n][r])
                     for n in range(channels))
        acc_im = sum(int(a_re[row][n]) * int(y_im[n][r]) + int(a_im[row][n]) * int(y_re[n][r])
                     for n in range(channels))
        values.append(acc_re * acc_re + acc_im * acc_im)
    return values


def peak_angles(values, second):
    """First angle, and the second angle when it is kept, as signed angle bins."""
    channels = len(values)
    first = max(range(channels), key=lambda i: (values[i], -i))
    result = [first - channels // 2]

    # Local maxima with wrapped neighbours, other than the first
    local = [i for i in range(channels) if i != first
             and values[i] > values[(i - 1) % channels] and values[i] >= values[(i + 1) % channels]]
    if local and second:
        other = max(local, key=lambda i: (values[i], -i))
        if 16 * values[other] >= second * values[first]:
            result.append(other - channels // 2)
    return result


def best_angle(y_re, y_im, r, a_re, a_im):
    return peak_angles(beam_powers(y_re, y_im, r, a_re, a_im), 0)[0]


def detections_of(power, y_re, y_im, steer, p):
    """(bin, angle) of every detection in detection order."""
    result = []
    for r in cfar_peaks(power, p):
        for a in peak_angles(beam_powers(y_re, y_im, r, steer[0], steer[1]), p["second"]):
            result.append((r, a))
    return result


def track_hop(slots, tracked, held, power, y_re, y_im, steer, p):
    """One tracker run. slots: TrackSlot list (updated in place); tracked: slot is not manual."""
    detections = detections_of(power, y_re, y_im, steer, p)

    # Each taking-part slot picks its nearest gated detection
    choice = {}
    gated = set()
    for i, slot in enumerate(slots):
        if not tracked[i] or slot.kind == FREE:
            continue
        best = None
        for d, (r_d, a_d) in enumerate(detections):
            dr = abs(r_d - slot.centre())
            da = abs(a_d - slot.angle)
            if dr <= p["gate_range"] and da <= p["gate_angle"]:
                gated.add(d)

                # A held slot picks only inside its span, where its occupant lies still
                if held[i] and not slot.range_start <= r_d <= slot.range_start + slot.span - 1:
                    continue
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
        shadowed = i in choice and i not in assigned
        if i in assigned:
            r_d, a_d = detections[assigned[i]]
            if slot.kind == LIVE:
                if not held[i]:
                    slot.move(r_d, a_d)
                    slot.misses = 0
                    slot.shadows = 0
            else:
                slot.hits += 1
                slot.move(r_d, a_d)
                if slot.hits >= p["birth"]:
                    slot.kind = LIVE
                    slot.misses = 0
                    slot.shadows = 0
        elif slot.kind == LIVE and shadowed:
            # A shadowed slot dies after 8 DEATH shadowed runs, so it cannot stay on another's detection
            if not held[i]:
                slot.shadows += 1
                if slot.shadows >= 8 * p["death"]:
                    slot.kind = FREE
        elif slot.kind == LIVE:
            if not held[i]:
                slot.misses += 1
                if slot.misses >= p["death"]:
                    slot.kind = FREE
        else:
            slot.kind = FREE

    # Detections outside every gate and away from this run's claims take free tracked slots
    claims = []
    for d, (r_d, a_d) in enumerate(detections):
        if d in owner or d in gated:
            continue
        if any(abs(r_d - r_c) <= p["gate_range"] and abs(a_d - a_c) <= p["gate_angle"]
               for r_c, a_c in claims):
            continue
        free = [i for i, slot in enumerate(slots) if tracked[i] and slot.kind == FREE]
        if not free:
            break
        claims.append((r_d, a_d))
        slot = slots[free[0]]
        slot.claimed = True
        slot.kind = TENTATIVE
        slot.hits = 1
        slot.misses = 0
        slot.shadows = 0
        slot.span = p["default_span"]
        slot.move(r_d, a_d)
        if slot.hits >= p["birth"]:
            slot.kind = LIVE
    return detections
