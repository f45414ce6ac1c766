"""Register map and field encoders for test cases"""

OFFSETS = {
    "ID": 0x000, "BUILD": 0x004, "VERSION": 0x008, "CTRL": 0x010,
    "STATUS": 0x014, "HOP": 0x018, "LAST_HOP": 0x01C, "IRQ_STATUS": 0x020,
    "IRQ_ENABLE": 0x024, "ERR_STATUS": 0x028, "ALARM_SLOTS": 0x02C,
    "RAMP_SPACING": 0x100, "RAMP_TOL": 0x104, "REANCHOR": 0x108,
    "CLUTTER": 0x10C, "TRACK": 0x110, "CFAR": 0x114, "GATE": 0x118,
    "BAND": 0x11C, "FLOOR": 0x120, "MOTION": 0x124, "STILL": 0x128,
    "FALL": 0x12C, "STILL_HOPS": 0x130, "GAP_LIMIT": 0x134, "DETECT": 0x138,
}

# Field positions and widths by register
FIELDS = {
    "TRACK": {"track_en": (0, 1), "max_det": (4, 4), "birth": (8, 4),
              "death": (12, 4), "default_span": (16, 4)},
    "CFAR": {"guard": (0, 4), "train": (4, 4), "scale": (8, 8)},
    "GATE": {"range": (0, 8), "angle": (8, 4)},
    "BAND": {"band0_low": (0, 8), "band0_high": (8, 8),
             "band1_low": (16, 8), "band1_high": (24, 8)},
    "MOTION": {"on": (0, 16), "off": (16, 16)},
    "STILL": {"enter": (0, 16), "exit": (16, 16)},
    "FALL": {"swing": (0, 7), "timeout": (16, 12)},
    "DETECT": {"min_range": (0, 8), "peak": (8, 4), "second": (12, 4)},
    "SLOT_CFG": {"manual": (0, 1), "range_start": (8, 8), "span": (16, 4),
                 "angle": (24, 4)},
}


def address(name):
    """Byte offset of a register name such as SLOT_CFG3 or ERR_COUNT5."""
    if name.startswith("SLOT_CFG"):
        return 0x200 + 4 * int(name[8:])
    if name.startswith("SLOT_STATE"):
        return 0x300 + 4 * int(name[10:])
    if name.startswith("ERR_COUNT"):
        return 0x040 + 4 * int(name[9:])
    return OFFSETS[name]


def encode(name, value):
    """A register value from an integer or from a dictionary of fields."""
    if isinstance(value, int):
        return value & 0xFFFFFFFF
    if isinstance(value, str):
        return int(value, 0) & 0xFFFFFFFF
    kind = "SLOT_CFG" if name.startswith("SLOT_CFG") else name
    word = 0
    for field, number in value.items():
        lsb, width = FIELDS[kind][field]
        word |= (int(number) & ((1 << width) - 1)) << lsb
    return word
