#!/usr/bin/env python3
"""Run registered make test targets and print one summary line."""

import argparse
import json
import os
import re
import select
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

TIMES = Path(__file__).resolve().parent / "run_times.tsv"
CASES = Path(__file__).resolve().parent / "tests" / "cases"


class JobSlots:
    """Slots for jobs, shared with the calling make's job server when it has one.

    Under make -jN the process holds one slot of its own and takes a token from
    the job server for every further job, so the tests, coverage runs, mutants
    and proofs of one make call share its N slots. Without a job server it has
    a pipe of its own with one token for each further job.
    """

    def __init__(self, jobs):
        self.own = os.pipe()
        os.write(self.own[1], b"+")
        self.shared = False
        auth = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.server = self.open_server(auth.group(1)) if auth else None
        if self.server is None:
            self.server = os.pipe()
            os.write(self.server[1], b"+" * max(jobs - 1, 0))
        os.set_blocking(self.own[0], False)
        if not self.shared:
            os.set_blocking(self.server[0], False)

    def open_server(self, auth):
        # Open the named pipe, or take the descriptors that make passed down
        if auth.startswith("fifo:"):
            descriptor = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
            return descriptor, descriptor
        try:
            reader, writer = (int(item) for item in auth.split(","))
            os.fstat(reader)
            os.fstat(writer)
        except (OSError, ValueError):
            print("the job server of make is not reachable, using --jobs", flush=True)
            return None
        # Leave the inherited descriptors blocking, as make expects them
        self.shared = True
        return reader, writer

    def acquire(self):
        """Wait for a slot, its own one first; return a token for release."""
        while True:
            readable, _, _ = select.select([self.own[0], self.server[0]], [], [])
            for descriptor in (self.own[0], self.server[0]):
                if descriptor in readable:
                    try:
                        token = os.read(descriptor, 1)
                    except BlockingIOError:
                        continue
                    if token:
                        return descriptor, token

    def release(self, token):
        descriptor, byte = token
        os.write(self.own[1] if descriptor == self.own[0] else self.server[1], byte)


def run_jobs(items, work, report, slots):
    """Start work(item) for each item in turn as slots free up.

    report(item, result) runs under a lock as each job ends. A job that raises
    is reported with its exception as the result.
    """
    lock = threading.Lock()
    threads = []

    def worker(item, token):
        try:
            result = work(item)
        except Exception as error:  # reported as the job's result
            result = error
        finally:
            slots.release(token)
        with lock:
            report(item, result)

    for item in items:
        token = slots.acquire()
        thread = threading.Thread(target=worker, args=(item, token))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()


def merge_times(build):
    """Write the CPU seconds of the last run's tests and mutants into the times table.

    Jobs that the last run did not take keep their earlier entries.
    """
    times = read_times()
    runs = build / "logs" / "times.tsv"
    if runs.exists():
        times.update(read_times(runs))
    for path in sorted((build / "mutants").glob("M*/cpu.txt")):
        times[f"mutant-{path.parent.name}"] = float(path.read_text())
    lines = ["# CPU seconds of each job in its last run, written by make run-times.\n",
             "# They only order the jobs of the next run, the longest first.\n"]
    lines += [f"{name}\t{cpu:.1f}\n" for name, cpu in sorted(times.items())]
    TIMES.write_text("".join(lines))
    print(f"{TIMES}: {len(times)} jobs")


def read_times(path=TIMES):
    # Take the CPU seconds of each job from an earlier run
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 2 and not line.startswith("#"):
                times[fields[0]] = float(fields[1])
    return times


def case_estimate(name):
    """CPU seconds of a top-level case from its length, or None for another job.

    The simulation time grows with the ramps, which carry the traffic, and
    more slowly with the idle cycles between them. The two rates were set from
    measured cases of both builds and only order the jobs.
    """
    case = CASES / (re.sub(r"^(cov-run-)?(test-)?top-", "", name).replace("-", "_") + ".json")
    if not name.removeprefix("cov-run-").removeprefix("test-").startswith("top-") or not case.exists():
        return None
    settings = json.loads(case.read_text())
    large = settings.get("build") == "large"
    ramps = settings.get("hops", 1) * (32 if large else 16)
    spacing = settings.get("spacing") or (3000 if large else 2400)
    return 0.1 * ramps + 5e-6 * ramps * spacing


def longest_first(names, times):
    """Order jobs by their CPU seconds, the longest first.

    A coverage run takes the time of its test. A job with no measured time
    takes the estimate of its case, or else comes after the others in its
    given order.
    """
    def expected(name):
        for key in (name, "test-" + name.removeprefix("cov-run-")):
            if key in times:
                return times[key]
        return case_estimate(name) or 0.0

    return sorted(names, key=lambda name: -expected(name))


def run_timed(command, log, timeout, cwd=None, env=None):
    """Run a command into a log; return its exit code (None on time-out) and CPU seconds.

    The CPU seconds count the command and every process it waited for. A
    timeout of None sets no limit.
    """
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                   env=env, start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop) if timeout is not None else None
        if timer:
            timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            if timer:
                timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        with open(log, "a") as handle:
            handle.write(f"\nwall-clock limit of {timeout} s reached\n")
        return None, cpu
    return process.returncode, cpu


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
    parser.add_argument("--known", type=Path)
    parser.add_argument("--merge-times", type=Path, metavar="BUILD_DIR",
                        help="only write the last run's CPU times into the times table")
    parser.add_argument("--log-dir", type=Path, default=Path("build/logs"))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--coverage-sim", help="simulator command that adds a coverage run")
    parser.add_argument("--coverage-tests", default="", help="tests that take it, one string")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if args.merge_times:
        merge_times(args.merge_times)
        return 0
    if args.known is None:
        parser.error("--known is required")
    known = known_failures(args.known)
    args.log_dir.mkdir(parents=True, exist_ok=True)
    (args.log_dir / "summary.txt").unlink(missing_ok=True)
    passed, failed, known_failed, unexpected, stale = [], [], [], [], []

    if not args.tests:
        print("no tests registered")
        print("0 passed, 1 failed")
        return 1

    slots = JobSlots(args.jobs)
    cpu_times = {}

    covered = set(args.coverage_tests.split()) if args.coverage_sim else set()
    missing = covered - set(args.tests)
    if missing:
        raise SystemExit("coverage asked for tests that are not registered: " + " ".join(sorted(missing)))

    def run_one(name):
        log = args.log_dir / f"{name}.log"
        command = ["make", "--no-print-directory", f"test-{name}"]
        env = None
        if name in covered:
            # Run the simulator and then the coverage model on the same case
            command.append(f"SIM={args.coverage_sim}")
            env = dict(os.environ, COV_TEST=name)
        start = time.time()
        code, cpu = run_timed(command, log, args.timeout, env=env)
        return code == 0, time.time() - start, cpu, log

    def report(name, result):
        target = f"test-{name}"
        if isinstance(result, Exception):
            failed.append(name)
            unexpected.append(name)
            print(f"   FAIL  {target}, the runner could not run it: {result}", flush=True)
            return
        ok, took, cpu, log = result
        cpu_times[target] = cpu
        timing = f"{took:.0f} s, CPU {cpu:.0f} s"
        if ok:
            passed.append(name)
            if target in known:
                stale.append(name)
                print(f"   PASS  {target} ({timing}), listed as a failing test: "
                      "remove it from the known issues", flush=True)
            else:
                print(f"   pass  {target} ({timing})", flush=True)
        else:
            failed.append(name)
            tail = log.read_text(errors="replace").splitlines()[-15:]
            listed = " (listed as a known issue)" if target in known else ""
            print(f"   FAIL  {target} ({timing}){listed}, log {log}", flush=True)
            for line in tail:
                print(f"   | {line}")
            (known_failed if target in known else unexpected).append(name)

    # Run the tests side by side, longest first, and report each as it ends
    order = longest_first([f"test-{name}" for name in args.tests], read_times())
    run_jobs([target[5:] for target in order], run_one, report, slots)

    # Keep this run's CPU times beside the logs
    (args.log_dir / "times.tsv").write_text(
        "".join(f"{name}\t{cpu:.1f}\n" for name, cpu in sorted(cpu_times.items())))

    print()
    if known_failed:
        print("failing as listed in the known issues: " + ", ".join(known_failed))
    if unexpected:
        print("unexpected failures: " + ", ".join(unexpected))
    if stale:
        print("passing but listed as failing tests: " + ", ".join(stale))
    print(f"CPU time of the tests: {sum(cpu_times.values()):.0f} s")
    summary = f"{len(passed)} passed, {len(failed)} failed"
    print(summary)
    (args.log_dir / "summary.txt").write_text(summary + "\n")
    return 1 if unexpected or stale else 0


if __name__ == "__main__":
    sys.exit(main())
