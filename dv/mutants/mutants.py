#!/usr/bin/env python3
"""Draw, list and run the one-line RTL mutants.

draw: picks lines with shuf across the units' RTL files and applies the
first operator of the fixed list that fits each line. New rows are appended
to table.tsv, so earlier draws keep their numbers.
run: applies each mutant to its own copy of the tree and runs its killing
test, several mutants at a time.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import JobSlots, longest_first, read_times, run_jobs, run_timed  # noqa: E402
TABLE = Path(__file__).resolve().parent / "table.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

UNITS = {
    "ingest": "brk_ingest", "rfft": "brk_rfft|brk_fft", "clutter": "brk_clutter",
    "track": "brk_track", "bf": "brk_bf", "stft": "brk_stft", "feat": "brk_feat|brk_divider",
    "event": "brk_event", "regs": "brk_regs",
}

# Each unit's own test, the one its mutants must fail
UNIT_TESTS = {
    "ingest": "ingest_large", "rfft": "rfft_large", "clutter": "clutter_large",
    "track": "track_large", "bf": "bf_large", "stft": "stft_large", "feat": "feat_large",
    "event": "event_large", "regs": "regs",
}

# Fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<=!>])<(?![<=])", "<="),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\S) \+ ", " - "),
    (r"(?<=\S) - ", " + "),
    (r"(?<![&])&(?![&])", "|"),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case)\b|state|valid|_en\b|count|ready|busy|done|last|first|gap|req|ack|full|empty|release|start|run")
ARITHMETIC = re.compile(r"[-+*^]|>>|<<|\?|[<>]=?|==|!=|&|\|")
CONSTANT_ONLY = re.compile(r"^\s*[\w\[\]:+ ]+<=\s*(\{[^{}]*\{[^{}]*\}\}|[0-9]*'[bdh][0-9a-fA-F_]+)\s*;\s*$")
SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire|reg|integer|genvar|end|begin|else\s*$|\)|\(|always|initial|for\s*\()")


def unit_files():
    files = []
    for unit, pattern in UNITS.items():
        for path in sorted((ROOT / "rtl").glob("brk_*.v")):
            if re.match(rf"^({pattern})(_|\.v)", path.name):
                files.append((unit, path))
    return files


def candidates():
    rows = []
    for unit, path in unit_files():
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if not text.strip() or SKIP.match(text) or len(text) > 200:
                continue
            code = text.split("//")[0]
            if not any(re.search(pattern, code) for pattern, _ in OPERATORS):
                continue
            # Reset values are left out: their faults are weak and mostly equivalent
            if CONSTANT_ONLY.match(code):
                continue
            if CONTROL_WORDS.search(code):
                kind = "control"
            elif ARITHMETIC.search(code.split("=", 1)[-1]):
                kind = "data"
            else:
                continue
            rows.append(f"{unit}\t{kind}\t{path.relative_to(ROOT)}\t{number}")
    return rows


def mutate(text, start):
    # Apply the first operator that fits, starting from the line's own offset
    code, _, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            return new_code + ("//" + comment if comment else "")
    return None


def locate(lines, index, text):
    # Find the drawn line again, nearest first, since edits above it move it
    for distance in range(0, 200):
        for candidate in (index - distance, index + distance):
            if 0 <= candidate < len(lines) and lines[candidate].strip() == text:
                return candidate
    return None


def load():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def draw(args):
    rows = load()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [line for line in candidates() if tuple(line.split("\t")[2:4]) not in taken]
    # Draw with shuf from a fixed random source, so the draw can be repeated
    shuffled = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {args.seed})"],
                              input="\n".join(pool), capture_output=True, text=True, check=True)
    # Take the drawn lines unit by unit in turn, half of them control logic
    queues = {}
    for line in shuffled.stdout.splitlines():
        unit, kind, file, number = line.split("\t")
        queues.setdefault((unit, kind), []).append((unit, kind, file, number))
    units = []
    for line in shuffled.stdout.splitlines():
        unit = line.split("\t")[0]
        if unit not in units:
            units.append(unit)
    chosen = {"control": [], "data": []}
    wanted = {"control": args.count // 2 if args.control is None else args.control,
              "data": args.count // 2 if args.data is None else args.data}
    while any(len(chosen[kind]) < wanted[kind] and any(queues.get((u, kind)) for u in units)
              for kind in chosen):
        for unit in units:
            for kind in ("control", "data"):
                if len(chosen[kind]) < wanted[kind] and queues.get((unit, kind)):
                    chosen[kind].append(queues[(unit, kind)].pop(0))
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for unit, kind, file, number in chosen["control"] + chosen["data"]:
        text = (ROOT / file).read_text().splitlines()[int(number) - 1]
        new = mutate(text, next_id)
        if new is None:
            continue
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": file, "line": number,
                     "old": text.strip(), "new": new.strip(), "test": args.default_test.get(unit, "")})
        next_id += 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"table has {len(rows)} mutants")


def verdict(returncode, output):
    # Count only a failed check or the cycle watchdog as a kill, never a build or make error
    if returncode == 0:
        return "survived"
    if re.search(r"(?i)\bfail(ed|ure)?\b|cycle budget|watchdog|ERROR: dv/", output):
        return "killed"
    return "survived (the test stopped without a failed check)"


def copy_tree(copy):
    # Copy everything that a make target of the tree reads
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "tools", "doc", "sw", "syn", "pnr", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif source.exists():
            shutil.copy2(source, copy / item)


def run_mutant(row, work, timeout):
    """Apply one mutant to its own copy of the tree and judge it; return its lines and outcome."""
    lines = []
    copy = work / row["id"]
    copy_tree(copy)
    target = copy / row["file"]
    text = target.read_text().splitlines() if target.exists() else []
    index = locate(text, int(row["line"]) - 1, row["old"])
    if index is None:
        return [f"{row['id']}: its line is gone, not run"], "unbuilt"
    text[index] = text[index].replace(row["old"], row["new"])
    target.write_text("\n".join(text) + "\n")
    where = f"{row['id']} {row['unit']} {row['file']}:{row['line']}"
    test = row["test"]
    if test.startswith("waived:"):
        return [f"{where} waived, {test[7:].strip()}"], "waived"
    if test.startswith("equivalent:"):
        script = test[11:].strip()
        lines.append(f"{where} -> equivalence proof {script}")
        code, cpu = run_timed(["bash", str(ROOT / script), str(copy)], copy / "proof.log", None,
                              cwd=copy)
        (copy / "cpu.txt").write_text(f"{cpu:.1f}\n")
        proved = code == 0
        lines.append("   proved equivalent" if proved else
                     f"   proof failed or undecided, log {copy / 'proof.log'}")
        return lines, "killed" if proved else "survived"
    lines.append(f"{where} -> test-{test}")
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "--top-module", "brk_rsp",
                           "-f", "rtl/brk_small.f"], cwd=copy, capture_output=True, text=True)
    if lint.returncode != 0:
        return lines + ["   does not build"], "unbuilt"
    log = copy / "test.log"
    code, cpu = run_timed(["make", "--no-print-directory", f"test-{test}"], log, timeout, cwd=copy)
    (copy / "cpu.txt").write_text(f"{cpu:.1f}\n")
    if code is None:
        outcome = "survived (wall-clock limit, no kill)"
    else:
        outcome = verdict(code, log.read_text(errors="replace"))
    lines.append(f"   {outcome}")
    return lines, "killed" if outcome == "killed" else "survived"


def run(args):
    rows = [row for row in load() if not args.units or row["unit"] in args.units]
    rows = [row for row in rows if not args.only or row["id"] in args.only]
    work = ROOT / "build" / "mutants"
    results = {"killed": [], "survived": [], "unbuilt": [], "waived": []}
    slots = JobSlots(args.jobs)

    def report(row, result):
        if isinstance(result, Exception):
            print(f"{row['id']}: the runner could not run it: {result}", flush=True)
            results["survived"].append(row["id"])
            return
        lines, outcome = result
        print("\n".join(lines), flush=True)
        results[outcome].append(row["id"])

    # Run the mutants side by side, longest first, and print each as it ends
    by_name = {f"mutant-{row['id']}": row for row in rows}
    order = longest_first(list(by_name), read_times())
    run_jobs([by_name[name] for name in order], lambda row: run_mutant(row, work, args.timeout),
             report, slots)
    killed, survived = sorted(results["killed"]), sorted(results["survived"])
    waived, unbuilt = sorted(results["waived"]), sorted(results["unbuilt"])
    print(f"{len(killed)} killed or proved equivalent, {len(survived)} survived, "
          f"{len(waived)} waived, {len(unbuilt)} not run")
    if survived:
        print("survivors: " + ", ".join(survived))
    if len(waived) > 2:
        print("more than two waived mutants")
    return 1 if survived or len(waived) > 2 else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--control", type=int)
    draw_parser.add_argument("--data", type=int)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    copy_parser = sub.add_parser("copy")
    copy_parser.add_argument("folder", type=Path)
    args = parser.parse_args()
    if args.command == "copy":
        copy_tree(args.folder.resolve())
        return 0
    if args.command == "draw":
        args.default_test = UNIT_TESTS
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
