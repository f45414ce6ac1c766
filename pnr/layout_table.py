#!/usr/bin/env python3
"""Layout results table

Reads the reports of each layout folder (build/pnr/BUILD-UNIT, or
BUILD-UNIT-PIECE for a unit laid out in pieces) and prints one row per layout,
with the equivalence result of its unit. Exits 1 when a report or a line of it is missing or does not
parse, or when a layout misses a check.
"""

import re
import sys
from pathlib import Path

CHECK_KEYS = ["cells", "macros", "area", "core_area", "utilization", "signal_nets", "unrouted_nets"]
SLACK_KEYS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]


class ReportError(Exception):
    pass


def read_checks(path):
    """Parse the per-corner checks written after the final report."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 4 and words[0] == "slack":
            key = (words[1], words[2])
        elif len(words) == 2 and words[0] in CHECK_KEYS:
            key = words[0]
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        try:
            values[key] = float(words[-1])
        except ValueError:
            raise ReportError(f"{path}:{number}: not a number in '{line}'")
    for key in CHECK_KEYS + SLACK_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no line for {key}")
    return values


def read_route_violations(log):
    """Take the router's last violation count."""
    if not log.is_file():
        raise ReportError(f"missing {log}")
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count from the router")
    return int(counts[-1])


def read_equivalence(root, name):
    """Exit status of the unit's equivalence run, 0 only when proved."""
    status = root / "equiv" / "-".join(name.split("-")[:2]) / "status"
    if not status.is_file():
        raise ReportError(f"missing {status}")
    match = re.fullmatch(r"exit (\d+)\s*", status.read_text())
    if not match:
        raise ReportError(f"{status}: cannot parse")
    return int(match.group(1))


def main():
    if len(sys.argv) < 3:
        print("usage: layout_table.py PNR_DIR LAYOUT...")
        return 2
    root = Path(sys.argv[1])
    header = ["Layout", "Cells", "Macros", "Area um2", "Util %", "WC setup", "WC hold",
              "BC setup", "BC hold", "DRC", "Unrouted", "Equivalence"]
    rows = []
    failures = []
    for name in sys.argv[2:]:
        folder = root / name
        nickname = name.replace("-", "_")
        print(f"reading {folder}", file=sys.stderr)
        try:
            checks = read_checks(folder / "reports" / "asap7" / nickname / "base" / "6_checks.rpt")
            violations = read_route_violations(folder / "logs" / "asap7" / nickname / "base" / "5_2_route.log")
        except ReportError as error:
            failures.append(f"{name}: {error}")
            rows.append([name] + ["-"] * (len(header) - 1))
            continue
        try:
            equivalence = read_equivalence(root, name)
        except ReportError as error:
            failures.append(f"{name}: {error}")
            equivalence = None
        slacks = [checks[key] for key in SLACK_KEYS]
        rows.append([name, f"{int(checks['cells']):,}", f"{int(checks['macros'])}",
                     f"{checks['area']:,.0f}", f"{checks['utilization']:.1f}"]
                    + [f"{slack:+.1f}" for slack in slacks]
                    + [str(violations), str(int(checks["unrouted_nets"])),
                       {0: "proved", None: "missing"}.get(equivalence, f"exit {equivalence}")])
        if min(slacks) < 0:
            failures.append(f"{name}: negative slack")
        if violations:
            failures.append(f"{name}: {violations} router DRC violations")
        if checks["unrouted_nets"]:
            failures.append(f"{name}: {int(checks['unrouted_nets'])} unrouted nets")
        if equivalence not in (0, None):
            failures.append(f"{name}: equivalence not proved (exit {equivalence})")

    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print(f"PASS all {len(rows)} layouts")
    return 0


if __name__ == "__main__":
    sys.exit(main())
