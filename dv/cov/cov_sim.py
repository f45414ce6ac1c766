#!/usr/bin/env python3
"""Coverage simulation in Verilator"""

import argparse
import fcntl
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Verilate with a main and no build, so that the C++ build can share the runtime
VERILATOR_FLAGS = ["--main", "--exe", "--timing", "--assert", "--coverage-line", "--coverage-user",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
                   "--output-split-cfuncs", "1000"]
RUNTIME_SETTINGS = re.compile(r"^VM_(?!CLASSES|SUPPORT|GLOBAL|USER_CLASSES|PREFIX|MODPREFIX)\w+ = .*$", re.M)
BUILD_LIST = re.compile(r"rtl/brk_(small|large)\.f$")


def split_arguments(argv):
    """Sort the simulator arguments into compile and run parts."""
    compile_args, run_args, lists = [], [], []
    top, seed = None, "1"
    items = iter(argv)
    for item in items:
        if item == "-f":
            path = next(items)
            lists.append(path)
            compile_args += ["-f", path]
        elif item == "--top":
            top = next(items)
        elif item == "--seed":
            seed = next(items)
        elif item.startswith("-D") or item.startswith("+incdir+"):
            compile_args.append(item)
        elif item.startswith("+"):
            run_args.append(item)
        elif item.startswith("-"):
            raise SystemExit(f"cov_sim: option {item} has no coverage equivalent")
        else:
            compile_args.append(item)
    if top is None:
        raise SystemExit("cov_sim: no --top given")
    return compile_args, run_args, lists, top, seed


def build_group(lists):
    # Name the build whose file list the test reads, or none for a bare unit
    for path in lists:
        match = BUILD_LIST.search(path)
        if match:
            return match.group(1)
    return "common"


def run_logged(command, log, cwd=None):
    with open(log, "a") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd).returncode


def share_runtime(work, obj_dir, top, jobs, log):
    """Take the compiled Verilator runtime from the first model built with the same settings.

    Every model compiles the same runtime sources with the same settings, which
    takes longer than the model's own code. The first build compiles them and
    keeps the objects, and later builds copy them in with a fresh time stamp,
    so their make does not compile them again.
    """
    classes = (obj_dir / f"V{top}_classes.mk").read_text()
    names = re.findall(r"^\s+(verilated\w*)\s*\\?$", classes, re.M)
    if not names:
        raise SystemExit(f"cov_sim: no runtime sources listed in {obj_dir}/V{top}_classes.mk")
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    settings = "\n".join([version, *sorted(RUNTIME_SETTINGS.findall(classes)), *names])
    runtime = work / f"runtime-{hashlib.sha1(settings.encode()).hexdigest()[:12]}"
    runtime.mkdir(parents=True, exist_ok=True)
    files = [f"{name}.{suffix}" for name in names for suffix in ("o", "d")]
    with open(runtime / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (runtime / "built").exists():
            objects = [f"{name}.o" for name in names]
            if run_logged(["make", "-j", str(jobs), "-f", f"V{top}.mk", *objects], log, obj_dir) != 0:
                raise SystemExit(f"cov_sim: Verilator runtime build failed, log {log}")
            for name in files:
                shutil.copy2(obj_dir / name, runtime / name)
            (runtime / "built").touch()
            return
        for name in files:
            shutil.copyfile(runtime / name, obj_dir / name)


def build(obj_dir, top, compile_args, jobs):
    """Build the model once per argument set, holding a lock against other tests."""
    obj_dir.mkdir(parents=True, exist_ok=True)
    binary = obj_dir / f"V{top}"
    log = obj_dir / "build.log"
    with open(obj_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)

        # Build once per coverage run, so that later tests run the same model
        if (obj_dir / "built").exists() and binary.exists():
            return binary
        start = time.time()
        log.write_text("")
        command = ["verilator", *VERILATOR_FLAGS, "--top-module", top, *compile_args,
                   "--Mdir", str(obj_dir)]
        status = run_logged(command, log)
        if status == 0:
            share_runtime(obj_dir.parent, obj_dir, top, jobs, log)
            status = run_logged(["make", "-j", str(jobs), "-f", f"V{top}.mk"], log, obj_dir)
        if status != 0 or not binary.exists():
            tail = log.read_text(errors="replace").splitlines()[-25:]
            print("\n".join(tail))
            raise SystemExit(f"cov_sim: Verilator build of {top} failed, log {log}")
        (obj_dir / "built").touch()
        print(f"cov_sim: {top} model ready in {time.time() - start:.0f} s ({obj_dir})", flush=True)
    return binary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True, help="model build folder")
    parser.add_argument("--data", type=Path, required=True, help="coverage data folder")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("sim_args", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    sim_args = args.sim_args[1:] if args.sim_args[:1] == ["--"] else args.sim_args
    compile_args, run_args, lists, top, seed = split_arguments(sim_args)
    group = build_group(lists)

    # Key the model by everything that changes its compilation
    key = hashlib.sha1("\0".join([top, *compile_args]).encode()).hexdigest()[:12]
    binary = build(args.work / f"{top}-{key}", top, compile_args, args.jobs)

    # Give every run its own data file in its build group
    test = os.environ.get("COV_TEST", top)
    data_dir = args.data / group
    data_dir.mkdir(parents=True, exist_ok=True)
    index = 0
    while (data_dir / f"{test}-{index}.dat").exists():
        index += 1
    data = data_dir / f"{test}-{index}.dat"

    # Run it from the repository root, as the simulator does
    command = [str(binary), *run_args, f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{data}"]
    print("cov_sim: " + " ".join(command), flush=True)
    result = subprocess.run(command)
    if result.returncode != 0:
        print(f"cov_sim: {top} exited with {result.returncode}")
        return 1
    if not data.exists():
        print(f"cov_sim: {top} wrote no coverage data")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
