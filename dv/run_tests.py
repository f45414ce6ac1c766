#!/usr/bin/env python3
"""Run registered make test targets and print one summary line."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path


def known_failures(path):
    # Collect the tests of the rows whose kind is "Failing test"
    if not path.exists():
        raise SystemExit(f"known-issues list {path} is missing")
    rows = re.split(r"^   \* - ", path.read_text(), flags=re.M)[1:]
    failing = set()
    for row in rows:
        cells = re.split(r"^     - ", row, flags=re.M)
        if len(cells) < 3:
            raise SystemExit(f"known-issues row without kind and reason: {row.splitlines()[0]}")
        if " ".join(cells[1].split()) == "Failing test":
            names = re.findall(r"``(test-[\w-]+)``", cells[0])
            if not names:
                raise SystemExit(f"failing-test row names no make target: {cells[0].split()[:6]}")
            failing.update(names)
    return failing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("--log-dir", type=Path, default=Path("build/logs"))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    known = known_failures(args.known)
    args.log_dir.mkdir(parents=True, exist_ok=True)
    passed, failed, known_failed, unexpected, stale = [], [], [], [], []

    if not args.tests:
        print("no tests registered")
        print("0 passed, 1 failed")
        return 1

    def run_one(name):
        target = f"test-{name}"
        log = args.log_dir / f"{name}.log"
        start = time.time()
        try:
            with log.open("w") as handle:
                result = subprocess.run(["make", "--no-print-directory", target],
                                        stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=args.timeout)
            ok = result.returncode == 0
        except subprocess.TimeoutExpired:
            ok = False
            with log.open("a") as handle:
                handle.write(f"\nwall-clock limit of {args.timeout} s reached\n")
        return name, ok, time.time() - start, log

    # Run the tests side by side and report each as it ends
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, name) for name in args.tests]
        for future in as_completed(futures):
            name, ok, took, log = future.result()
            target = f"test-{name}"
            if ok:
                passed.append(name)
                if target in known:
                    stale.append(name)
                    print(f"   PASS  {target} ({took:.0f} s), listed as a failing test: "
                          "remove it from the known issues", flush=True)
                else:
                    print(f"   pass  {target} ({took:.0f} s)", flush=True)
            else:
                failed.append(name)
                tail = log.read_text(errors="replace").splitlines()[-15:]
                listed = " (listed as a known issue)" if target in known else ""
                print(f"   FAIL  {target} ({took:.0f} s){listed}, log {log}", flush=True)
                for line in tail:
                    print(f"   | {line}")
                (known_failed if target in known else unexpected).append(name)

    print()
    if known_failed:
        print("failing as listed in the known issues: " + ", ".join(known_failed))
    if unexpected:
        print("unexpected failures: " + ", ".join(unexpected))
    if stale:
        print("passing but listed as failing tests: " + ", ".join(stale))
    summary = f"{len(passed)} passed, {len(failed)} failed"
    print(summary)
    (args.log_dir / "summary.txt").write_text(summary + "\n")
    return 1 if unexpected or stale else 0


if __name__ == "__main__":
    sys.exit(main())
