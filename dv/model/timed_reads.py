# STATUS and slot registers read at cycles placed around run starts and stops

from common import ModelError

REG_STATUS = 0x014
REG_ALARM_SLOTS = 0x02C
REG_SLOT_STATE = 0x300
RUNNING, BUSY, ANCHORED, START_PENDING = 0, 1, 2, 3
FULL_MASK = 0xFFFFFFFF


def parse(text):
    """Read plans 'ADDR@KIND:RUN:OFFSET[..KIND:RUN:OFFSET]', separated by spaces."""
    plans = []
    for item in text.split():
        try:
            address, where = item.split("@")
            ends = [end.split(":") for end in where.split("..")]
            points = [(kind, int(run), int(offset)) for kind, run, offset in ends]
            plans.append((int(address, 16), points[0], points[-1]))
        except ValueError:
            raise ModelError(f"cannot parse the read plan {item!r}") from None
    return plans


def anchor(model, kind, index, offset):
    """A cycle placed from a run's start, stop write or fall of BUSY, or an absolute cycle."""
    if kind == "abs":
        return offset
    if index >= len(model.runs):
        raise ModelError(f"read placed at {kind} of run {index}, but {len(model.runs)} runs are modelled")
    run = model.runs[index]
    if kind == "start":
        return run.start + offset
    if run.stop is None:
        raise ModelError(f"read placed at the {kind} of run {index}, which is not stopped")
    if kind == "stop":
        return run.stop - 1 + offset
    if kind == "fall":
        if run.fall is None:
            raise ModelError(f"read placed at the fall of BUSY after run {index}, which is not timed")
        return run.fall + offset
    raise ModelError(f"unknown read anchor {kind!r}")


def status(model, setup):
    """STATUS word and compare mask of a read whose setup phase is in cycle setup."""
    access = setup + 1
    if setup < 0:
        raise ModelError(f"STATUS read at cycle {setup}, before the first run is timed")
    runs = model.runs
    running = any(r.start <= access and (r.stop is None or access < r.stop) for r in runs)
    pending = any(r.requested is not None and r.requested <= access < r.start for r in runs)

    # BUSY is exact after a stop and in the start cycle of a run started again
    mask = FULL_MASK
    current = [r for r in runs if r.start <= setup]
    if not current:
        raise ModelError(f"STATUS read at cycle {setup}, before the first run")
    run = current[-1]
    if run.stop is None or setup < run.stop:
        busy = 0
        if not (setup == run.start and run.requested is not None):
            mask &= ~(1 << BUSY)
        anchored = int(running and run.timeline.anchor_cycle is not None
                       and run.timeline.anchor_cycle < setup)
    else:
        if run.fall is None:
            raise ModelError(f"STATUS read at cycle {setup}: the fall of BUSY is not timed")
        busy = int(setup < run.fall)
        anchored = 0
    value = int(running) << RUNNING | busy << BUSY | anchored << ANCHORED | int(pending) << START_PENDING
    return value & mask, mask


def slot_registers(model, setup):
    """SLOT_STATE words and ALARM_SLOTS for a read whose setup phase is in cycle setup."""
    current = [r for r in model.runs if r.start < setup]
    if not current:
        raise ModelError(f"slot register read at cycle {setup}, before the first run start")
    run = current[-1]
    if run.timeline.pace is None:
        raise ModelError("slot register reads need the paced timing (flag paced)")
    return run.slot_log.values(setup)


def expected(model, writes):
    """Lines 'setup address value [mask]' of the planned reads, in setup order."""
    reads = []
    for address, first, last in parse(model.options["reads"]):
        low, high = anchor(model, *first), anchor(model, *last)
        reads += [(setup, address) for setup in range(low, high + 1, 2)]
    reads.sort()

    # A read holds the bus from its setup cycle until the testbench ends it two cycles
    # later. A read set up right after a timed write would drop and raise the select
    # from two task calls of the testbench in one time step, so an idle cycle follows
    # every write.
    busy = [cycle for cycle, _, _ in writes if cycle >= 0]
    for (setup, _), (after, _) in zip(reads, reads[1:]):
        if after - setup < 2:
            raise ModelError(f"reads set up in cycles {setup} and {after} overlap")
    for setup, address in reads:
        if any(setup <= w - 1 <= setup + 2 or w - 1 <= setup <= w + 1 for w in busy):
            raise ModelError(f"read of {address:03x} set up in cycle {setup} meets a timed write")

    lines = []
    for setup, address in reads:
        mask = FULL_MASK
        if address == REG_STATUS:
            value, mask = status(model, setup)
        elif address == REG_ALARM_SLOTS:
            value = slot_registers(model, setup)[1]
        elif REG_SLOT_STATE <= address < REG_SLOT_STATE + 4 * model.build.slots:
            value = slot_registers(model, setup)[0][(address - REG_SLOT_STATE) // 4]
        else:
            raise ModelError(f"timed reads of {address:03x} are not modelled")
        lines.append((setup, f"{setup} {address:03x} {value:08x}"
                      + (f" {mask:08x}" if mask != FULL_MASK else "")))
    return lines
