#!/usr/bin/env python3
"""Layout results table

Reads the reports of each layout folder (build/pnr/BUILD-UNIT, or
BUILD-UNIT-PIECE for a unit laid out in pieces) and prints one row per layout,
with the equivalence result of its unit, then the joined timing of each build
(build/pnr/join-BUILD). Exits 1 when a report or a line of it is missing or
does not parse, when a layout misses a check, and when a joined timing is
missing, older than a layout of its build, leaves out a layout or has
negative slack.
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


JOIN_KEYS = [("slack", corner, kind) for corner, kind in SLACK_KEYS] + \
            [("crossing", corner, kind) for corner, kind in SLACK_KEYS] + \
            [("no_wire", corner, "setup") for corner in ("WC", "BC")] + [("top_nets",), ("piece_nets",), ("glue_nets",), ("wire_load",)]


def read_join(folder, layouts, root):
    """Parse the joined timing of a build and check that it covers every layout."""
    path = folder / "join.rpt"
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 4 and words[0] in ("slack", "crossing", "no_wire"):
            key = tuple(words[:3])
        elif len(words) == 2 and words[0] in ("top_nets", "piece_nets", "glue_nets", "wire_load"):
            key = (words[0],)
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        try:
            values[key] = float(words[-1])
        except ValueError:
            raise ReportError(f"{path}:{number}: not a number in '{line}'")
    for key in JOIN_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no line for {' '.join(key)}")

    # Every layout of the build, each read once, none newer than the timing
    listing = folder / "layouts.txt"
    if not listing.is_file():
        raise ReportError(f"missing {listing}")
    joined = [line.split()[1] for line in listing.read_text().splitlines() if line.strip()]
    missing = sorted(set(layouts) - set(joined))
    if missing:
        raise ReportError(f"{path}: leaves out {' '.join(missing)}")
    for name in set(joined):
        spef = root / name / "results" / "asap7" / name.replace("-", "_") / "base" / "6_final.spef"
        if not spef.is_file():
            raise ReportError(f"missing {spef}")
        if spef.stat().st_mtime > path.stat().st_mtime:
            raise ReportError(f"{path}: older than the layout {name}")
    return values


def print_table(header, rows):
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))


def main():
    if len(sys.argv) < 3:
        print("usage: layout_table.py PNR_DIR LAYOUT...")
        return 2
    root = Path(sys.argv[1])
    header = ["Layout", "Cells", "Macros", "Area um2", "Util %", "WC setup", "WC hold",
              "BC setup", "BC hold", "DRC", "Unrouted", "Equivalence"]
    rows = []
    failures = []
    names = [name for name in sys.argv[2:] if not name.startswith("join-")]
    joins = [name for name in sys.argv[2:] if name.startswith("join-")]
    for name in names:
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

    print_table(header, rows)

    # Joined timing of each build, over all paths and over those that cross a unit boundary
    join_header = ["Joined", "Paths", "WC setup", "WC hold", "BC setup", "BC hold", "Top nets", "Piece nets", "Wire fF"]
    join_rows = []
    for name in joins:
        build = name[len("join-"):]
        print(f"reading {root / name}", file=sys.stderr)
        try:
            values = read_join(root / name, [layout for layout in names if layout.startswith(build + "-")], root)
        except ReportError as error:
            failures.append(f"{name}: {error}")
            join_rows.append([name, "-"] + ["-"] * (len(join_header) - 2))
            continue
        for group, label in (("slack", "all"), ("crossing", "crossing")):
            slacks = [values[(group, corner, kind)] for corner, kind in SLACK_KEYS]
            join_rows.append([name, label] + [f"{slack:+.1f}" for slack in slacks]
                             + [f"{int(values[('top_nets',)]):,}", f"{int(values[('piece_nets',)]):,}",
                                f"{values[('wire_load',)]:.1f}"])
            if min(slacks) < 0:
                failures.append(f"{name}: negative slack on {label} paths")
        join_rows.append([name, "no wire", f"{values[('no_wire', 'WC', 'setup')]:+.1f}", "-",
                          f"{values[('no_wire', 'BC', 'setup')]:+.1f}", "-", "-", "-", "-"])
    if joins:
        print()
        print_table(join_header, join_rows)

    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print(f"PASS all {len(rows)} layouts and {len(joins)} joined timings")
    return 0


if __name__ == "__main__":
    sys.exit(main())
