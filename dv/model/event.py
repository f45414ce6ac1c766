# Fall event state machine

MONITOR, MOTION, CANDIDATE, STILL_CHECK, ALARM = range(5)
HELD_STATES = (CANDIDATE, STILL_CHECK, ALARM)


def step(state, timer, count, energy, swing, p):
    """One valid column of a live slot. Returns (state, timer, count)."""
    if state == MONITOR:
        if energy >= p["motion_on"]:
            return MOTION, 0, 0
        return MONITOR, 0, 0
    if state == MOTION:
        if swing >= p["fall_swing"]:
            return CANDIDATE, 0, 0
        if energy < p["motion_off"]:
            return MONITOR, 0, 0
        return MOTION, 0, 0
    if state == CANDIDATE:
        if energy < p["still_enter"]:
            return STILL_CHECK, 0, 0
        if timer + 1 >= p["cand_timeout"]:
            return MOTION, 0, 0
        return CANDIDATE, timer + 1, 0
    if state == STILL_CHECK:
        if energy >= p["still_exit"]:
            return MOTION, 0, 0
        if energy < p["still_enter"] and count + 1 >= p["still_hops"]:
            return ALARM, 0, 0
        if energy < p["still_enter"]:
            return STILL_CHECK, 0, count + 1
        return STILL_CHECK, 0, count
    if state == ALARM:
        if energy >= p["motion_on"]:
            return MOTION, 0, 0
        return ALARM, 0, 0
    raise ValueError(f"bad event state {state}")
