#!/usr/bin/env python3
"""Merge Verilator coverage data and report RTL line and branch coverage"""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

BUILDS = ("small", "large")
ARMS = ("if", "else", "cond_then", "cond_else", "case")
RTL_FILE = re.compile(r"^rtl/brk_\w+\.v$")
GOAL = 90.0
POINT_KINDS = ("testbench", "property")
TB_COVER = re.compile(r"tb: cover (.+) (\d+)")


class Coverage:
    """Line and branch hits of the RTL sources, merged over instances and runs."""

    def __init__(self):
        self.lines = defaultdict(int)
        self.branches = defaultdict(int)
        self.covers = defaultdict(int)
        self.points = 0

    def add_file(self, path):
        with open(path, encoding="latin-1") as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if number == 1 and text.startswith("# SystemC::Coverage"):
                    continue
                match = re.fullmatch(r"C '(.*)' (\d+)", text)
                if not match:
                    raise SystemExit(f"cov_report: {path}:{number}: unparsed line")
                self.add_point(match.group(1), int(match.group(2)), path, number)

    def add_point(self, keys, count, path, number):
        fields = dict(item.split("\x02", 1) for item in keys.split("\x01") if "\x02" in item)
        for key in ("f", "l", "page", "o"):
            if key not in fields:
                raise SystemExit(f"cov_report: {path}:{number}: point without '{key}'")
        page = fields["page"].split("/")[0]
        if page == "v_user":
            self.covers[fields["o"]] += count
        if not RTL_FILE.match(fields["f"]):
            return
        kind = fields["o"]
        if page == "v_line":
            for line in expand(fields.get("S", fields["l"])):
                key = (fields["f"], line)
                self.lines[key] = max(self.lines[key], count)
            if kind == "case":
                self.add_branch(fields, count)
        elif page == "v_branch":
            self.add_branch(fields, count)
        else:
            return
        self.points += 1

    def add_branch(self, fields, count):
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["o"])
        self.branches[key] = max(self.branches[key], count)


def expand(spans):
    """Source lines of a point, from a list such as '100,102-127'."""
    result = []
    for part in spans.split(","):
        first, _, last = part.partition("-")
        result.extend(range(int(first), int(last or first) + 1))
    return result


def read_exclusions(path):
    """Entries of file, kind, source text and reason; every field is required."""
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|", 3)]
        if len(fields) != 4 or not all(fields):
            raise SystemExit(f"cov_report: {path}:{number}: need file | kind | text | reason")
        words = fields[1].split()
        kind = words.pop(0)
        arm = words.pop(0) if words and words[0] in ARMS else None
        build = words.pop(0) if words and words[0] in BUILDS else None
        if kind not in ("line", "branch", "both") or words or (arm and kind == "line"):
            raise SystemExit(f"cov_report: {path}:{number}: kind must be line, branch or both, "
                             f"then an optional branch arm and build")
        entries.append({"file": fields[0], "kind": kind, "arm": arm, "build": build,
                        "text": fields[2], "reason": fields[3], "where": f"{path.name}:{number}",
                        "lines": [], "dropped": 0})
    for entry in entries:
        source = Path(entry["file"])
        if not source.exists():
            raise SystemExit(f"cov_report: {entry['where']}: {entry['file']} does not exist")
        entry["lines"] = match_lines(source.read_text().splitlines(), entry["text"])
        if not entry["lines"]:
            raise SystemExit(f"cov_report: {entry['where']}: no line of {entry['file']} "
                             f"matches '{entry['text']}'")
    return entries


def match_lines(source, text):
    """Lines picked by a text, a range 'first .. last' or the rule '@twiddle'."""
    if text == "@twiddle":
        return unread_twiddles(source)
    if " .. " in text:
        first, last = text.split(" .. ", 1)
        lines, inside = [], False
        for number, line in enumerate(source, 1):
            inside = inside or first in line
            if inside:
                lines.append(number)
                if last in line and (len(lines) > 1 or first == last):
                    inside = False
        return lines
    return [number for number, line in enumerate(source, 1) if text in line]


def unread_twiddles(source):
    """Table entries of each size M that no radix-2^2 step reads, and the defaults.

    The step reads T_M(n3 (k1 + 2 k2)) for n3 below M/4, so only addresses
    n3, 2 n3 and 3 n3 are ever read.
    """
    lines, size = [], None
    for number, line in enumerate(source, 1):
        header = re.search(r"SIZE == (\d+)", line)
        if header:
            size = int(header.group(1))
            read = {step * n3 for n3 in range(size // 4) for step in range(4)}
        entry = re.match(r"\s*\d+'d(\d+):", line)
        if size and entry and int(entry.group(1)) not in read:
            lines.append(number)
        if size and line.strip().startswith("default:"):
            lines.append(number)
    return lines


def apply_exclusions(coverage, entries, build):
    """Drop excluded lines and branches; an entry that drops nothing is stale.

    An entry for one build applies to that build's figures only, because the
    other build takes the branch.
    """
    for entry in entries:
        if entry["build"] not in (None, build):
            continue
        for line in entry["lines"]:
            if entry["kind"] in ("line", "both"):
                entry["dropped"] += coverage.lines.pop((entry["file"], line), None) is not None
            if entry["kind"] in ("branch", "both"):
                for key in [k for k in coverage.branches if k[0] == entry["file"] and k[1] == line
                            and entry["arm"] in (None, k[3])]:
                    del coverage.branches[key]
                    entry["dropped"] += 1


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(items):
    per_file = defaultdict(lambda: [0, 0])
    for key, count in items.items():
        per_file[key[0]][0] += count > 0
        per_file[key[0]][1] += 1
    return per_file


def report(name, coverage, out, files_in_build):
    """Print the per-file and total figures of one build; return the totals."""
    lines, branches = tally(coverage.lines), tally(coverage.branches)
    print(f"\n{name}: RTL line and branch coverage")
    print(f"  {'file':<28} {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        line_hit, line_all = lines.get(path, (0, 0))
        branch_hit, branch_all = branches.get(path, (0, 0))
        total = [total[0] + line_hit, total[1] + line_all,
                 total[2] + branch_hit, total[3] + branch_all]
        mark = "" if min(percent(line_hit, line_all), percent(branch_hit, branch_all)) >= GOAL else "  <"
        print(f"  {Path(path).name:<28} {line_hit:>6}/{line_all:<6} {percent(line_hit, line_all):6.1f}  "
              f"{branch_hit:>6}/{branch_all:<6} {percent(branch_hit, branch_all):6.1f}{mark}")
    print(f"  {'total':<28} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):6.1f}  "
          f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):6.1f}")
    for path in sorted(files_in_build - set(lines) - set(branches)):
        print(f"  {Path(path).name:<28} no coverage points (constant or not instantiated)")

    # List what is missed with its source text
    out.mkdir(parents=True, exist_ok=True)
    missed = [(path, line, "line") for (path, line), count in coverage.lines.items() if count == 0]
    missed += [(path, line, f"branch {kind}")
               for (path, line, column, kind), count in coverage.branches.items() if count == 0]
    sources = {}
    with open(out / f"{name}_missed.txt", "w") as handle:
        for path, line, kind in sorted(missed):
            if path not in sources:
                sources[path] = Path(path).read_text().splitlines()
            text = sources[path][line - 1].strip() if line <= len(sources[path]) else ""
            handle.write(f"{path}:{line}: {kind}: {text}\n")
    return total


def read_points(path):
    """Cover points of the test plan as (kind, name) pairs; every field is required."""
    points = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 2 or fields[0] not in POINT_KINDS or not fields[1]:
            raise SystemExit(f"cov_report: {path}:{number}: need testbench or property | name")
        if tuple(fields) in points:
            raise SystemExit(f"cov_report: {path}:{number}: {fields[1]} is listed twice")
        points.append(tuple(fields))
    if not points:
        raise SystemExit(f"cov_report: {path} lists no cover point")
    return points


def testbench_hits(data):
    """Sum the testbench's cover counts over the logs of the coverage runs."""
    hits, logs = defaultdict(int), 0
    for path in sorted(data.glob("*/*.log")):
        logs += 1
        for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if not text.startswith("tb: cover "):
                continue
            match = TB_COVER.fullmatch(text.rstrip())
            if not match:
                raise SystemExit(f"cov_report: {path}:{number}: unparsed cover line")
            hits[match.group(1)] += int(match.group(2))
    if logs == 0:
        raise SystemExit(f"cov_report: no run log in {data}, so no cover point can be counted")
    return hits, logs


def check_points(points, testbench, properties, logs):
    """Print every cover point with its hits; return the points never hit.

    A cover property in the data but not in the list must be hit as well.
    """
    listed = {name for kind, name in points if kind == "property"}
    wanted = points + [("property", name) for name in sorted(properties) if name not in listed]
    print(f"\ncover points, hits over every run ({logs} run logs)")
    missed = []
    for kind, name in wanted:
        count = (testbench if kind == "testbench" else properties).get(name, 0)
        note = "" if (kind, name) in points else "  (not in the list)"
        print(f"  {kind:<10} {name:<28} {count:>10}{'  <' if count == 0 else ''}{note}")
        if count == 0:
            missed.append(f"{kind} {name}")
    extra = sorted(set(testbench) - {name for kind, name in points if kind == "testbench"})
    if extra:
        print("  counted by the testbench, not in the list: " + ", ".join(extra))
    return missed


def build_files(build):
    listing = Path(f"rtl/brk_{build}.f")
    if not listing.exists():
        raise SystemExit(f"cov_report: {listing} is missing")
    return {line.strip() for line in listing.read_text().splitlines()
            if RTL_FILE.match(line.strip())}


def check_runs(data, tests, known):
    """Check the recorded result of each test's coverage runs; return the failures.

    A test without a run, or with a run that failed, fails the check unless the
    known issues list it as a failing test.
    """
    results = defaultdict(list)
    for path in data.glob("*/*.status"):
        test = path.name.rsplit("-", 1)[0]
        results[test].append((path, path.read_text().strip()))
    failures = []
    for test in tests:
        runs = results.get(test, [])
        bad = [f"{path.with_suffix('.log')}: {verdict}" for path, verdict in runs if verdict != "pass"]
        if runs and not bad:
            continue
        listed = f"test-{test}" in known
        reason = "; ".join(bad) if bad else "no coverage run recorded"
        print(f"cov_report: {test}: {reason}" + (", listed as a failing test" if listed else ""))
        if not listed:
            failures.append(test)
    print(f"cov_report: {len(tests)} tests with coverage runs, {len(failures)} failed")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--exclude", type=Path, required=True)
    parser.add_argument("--points", type=Path, required=True, help="cover points of the test plan")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--runs", help="tests whose recorded coverage runs must have passed")
    parser.add_argument("--known", type=Path, help="known issues, for the failing tests")
    args = parser.parse_args()

    if args.runs is not None and args.known is None:
        parser.error("--runs needs --known")
    failed_runs = []
    if args.runs is not None:
        sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
        from run_tests import known_failures
        failed_runs = check_runs(args.data, args.runs.split(), known_failures(args.known))

    entries = read_exclusions(args.exclude)
    points = read_points(args.points)
    common = sorted((args.data / "common").glob("*.dat"))
    merged = Coverage()
    totals = {}
    for build in BUILDS:
        runs = sorted((args.data / build).glob("*.dat"))
        if not runs:
            raise SystemExit(f"cov_report: no coverage data for the {build} build in {args.data}")
        print(f"cov_report: {build} build, {len(runs)} runs of its own and {len(common)} "
              f"without a build", flush=True)
        coverage = Coverage()
        for path in runs + common:
            coverage.add_file(path)
            merged.add_file(path)
        if coverage.points == 0:
            raise SystemExit(f"cov_report: the {build} data holds no RTL points")

        # Keep a merged data file for annotation
        args.out.mkdir(parents=True, exist_ok=True)
        subprocess.run(["verilator_coverage", "--write", str(args.out / f"{build}.dat"),
                        *map(str, runs + common)], check=True, stdout=subprocess.DEVNULL)
        apply_exclusions(coverage, entries, build)
        totals[build] = report(build, coverage, args.out, build_files(build))

    apply_exclusions(merged, entries, None)
    totals["both builds"] = report("both", merged, args.out,
                                   build_files("small") | build_files("large"))
    testbench, logs = testbench_hits(args.data)
    missed_points = check_points(points, testbench, merged.covers, logs)

    # Check that every exclusion still removes a point somewhere
    stale = [entry for entry in entries if entry["dropped"] == 0]
    print(f"\nexclusions: {len(entries)} entries from {args.exclude}")
    for entry in entries:
        scope = " ".join(word for word in (entry["kind"], entry["arm"], entry["build"]) if word)
        print(f"  {entry['file']} ({scope}, {entry['dropped']} points): {entry['reason']}")
    for entry in stale:
        print(f"cov_report: {entry['where']} excludes no coverage point")

    print("\nsummary")
    below = []
    for name, (line_hit, line_all, branch_hit, branch_all) in totals.items():
        lines, branches = percent(line_hit, line_all), percent(branch_hit, branch_all)
        verdict = "meets" if min(lines, branches) >= GOAL else "is below"
        if min(lines, branches) < GOAL:
            below.append(name)
        print(f"  {name:<12} lines {lines:5.1f}%  branches {branches:5.1f}%, {verdict} the "
              f"{GOAL:.0f}% goal")
    print(f"missed lines and branches are listed in {args.out}/*_missed.txt")

    # Fail on every unmet part, each named
    failures = []
    if below:
        failures.append(f"below the {GOAL:.0f}% goal: " + ", ".join(below))
    if missed_points:
        failures.append("cover points never hit: " + ", ".join(missed_points))
    if stale:
        failures.append(f"{len(stale)} stale exclusions")
    if failed_runs:
        failures.append("coverage runs failed: " + ", ".join(failed_runs))
    for failure in failures:
        print(f"cov_report: FAIL, {failure}")
    if not failures:
        print("cov_report: PASS, both builds meet the goal and every cover point is hit")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
