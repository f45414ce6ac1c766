#!/usr/bin/env python3
"""Registers, cells and macros of each unit from its synthesis log."""

import re
import sys
from pathlib import Path

SUMMARY = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+)")
MACRO = re.compile(r"^\s+(\d+)\s+[0-9.]+\s+(fake\w+)\s*$")


def read_log(log):
    """Return cells, registers, area and macro counts, or stop on a missing figure."""
    if not log.is_file():
        sys.exit(f"missing synthesis log: {log}")
    text = log.read_text()
    found = SUMMARY.findall(text)
    if len(found) != 1:
        sys.exit(f"{log}: expected one cell summary, found {len(found)}")
    cells, registers, area = found[0]
    # Count the macros of the whole hierarchy once, where the log also lists each module
    if "=== design hierarchy ===" in text:
        text = text.split("=== design hierarchy ===", 1)[1]
    macros = {}
    for line in text.splitlines():
        match = MACRO.match(line)
        if match:
            macros[match.group(2)] = macros.get(match.group(2), 0) + int(match.group(1))
    return int(cells), int(registers), float(area), macros


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: unit_table.py SYNTH_DIR BUILD UNIT...")
    synth_dir = Path(sys.argv[1])
    build = sys.argv[2]
    units = sys.argv[3:]

    # Print one row a unit and the sum
    print(f"{'unit':<14} {'registers':>10} {'cells':>10} {'area':>10}  macros")
    total_cells = 0
    total_registers = 0
    total_area = 0.0
    for unit in units:
        cells, registers, area, macros = read_log(synth_dir / f"{build}-{unit}" / "synth.log")
        total_cells += cells
        total_registers += registers
        total_area += area
        listed = ", ".join(f"{count} x {name}" for name, count in sorted(macros.items())) or "none"
        print(f"{unit:<14} {registers:>10,} {cells:>10,} {area:>10,.0f}  {listed}")
    print(f"{'sum':<14} {total_registers:>10,} {total_cells:>10,} {total_area:>10,.0f}")


if __name__ == "__main__":
    main()
