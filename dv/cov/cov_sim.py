#!/usr/bin/env python3
"""Coverage simulation in Verilator"""

import argparse
import fcntl
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

# Verilate with a main and no build, so that the C++ build can share the runtime
VERILATOR_FLAGS = ["--main", "--exe", "--timing", "--assert", "--coverage-line", "--coverage-user",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
                   "--output-split-cfuncs", "1000"]
RUNTIME_SETTINGS = re.compile(r"^VM_(?!CLASSES|SUPPORT|GLOBAL|USER_CLASSES|PREFIX|MODPREFIX)\w+ = .*$", re.M)
BUILD_LIST = re.compile(r"rtl/brk_(small|large)\.f$")


def split_arguments(argv, skip=(), skip_value=()):
    """Sort the simulator arguments into compile and run parts.

    Options that only the simulator takes are left out: those starting with an
    entry of skip, and those named in skip_value together with their value.
    """
    compile_args, run_args, lists = [], [], []
    top, seed = None, "1"
    items = iter(argv)
    for item in items:
        if item in skip_value:
            next(items)
        elif any(item.startswith(prefix) for prefix in skip):
            continue
        elif item == "-f":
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


def build_in_thread(built, obj_dir, top, compile_args, jobs):
    try:
        built["binary"] = build(obj_dir, top, compile_args, jobs)
    except SystemExit as error:
        built["error"] = str(error)


def shadow_folders(run_args, shadow):
    """Copy every folder that a plusarg names, and point the plusarg at the copy.

    The simulator reads and writes the same folders, so the coverage model
    gets copies taken before the simulator starts.
    """
    result = []
    for index, item in enumerate(run_args):
        name, equals, value = item.partition("=")
        if equals and Path(value).is_dir():
            copy = shadow / f"{index}-{name.lstrip('+')}"
            shutil.copytree(value, copy)
            item = f"{name}={copy}"
        result.append(item)
    return result


def data_file(data_dir, test):
    # Give every run its own data file in its build group
    data_dir.mkdir(parents=True, exist_ok=True)
    index = 0
    while (data_dir / f"{test}-{index}.dat").exists():
        index += 1
    return data_dir / f"{test}-{index}.dat"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True, help="model build folder")
    parser.add_argument("--data", type=Path, required=True, help="coverage data folder")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--simulator", help="simulator command to run first, with the same arguments")
    parser.add_argument("--skip", action="append", default=[],
                        help="prefix of a simulator option that the model leaves out")
    parser.add_argument("--skip-value", action="append", default=[],
                        help="simulator option that the model leaves out with its value")
    parser.add_argument("sim_args", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    sim_args = args.sim_args[1:] if args.sim_args[:1] == ["--"] else args.sim_args
    try:
        compile_args, run_args, lists, top, seed = split_arguments(sim_args, args.skip,
                                                                   args.skip_value)
    except SystemExit as error:
        if not args.simulator:
            raise
        # Arguments the model cannot take fail the coverage, not the simulator's test
        print(error, flush=True)
        data = data_file(args.data / "common", os.environ.get("COV_TEST", "unknown"))
        data.with_suffix(".status").write_text(f"fail, {error}\n")
        return subprocess.run([*shlex.split(args.simulator), *sim_args]).returncode
    group = build_group(lists)
    test = os.environ.get("COV_TEST", top)
    data = data_file(args.data / group, test)

    # Key the model by everything that changes its compilation
    key = hashlib.sha1("\0".join([top, *compile_args]).encode()).hexdigest()[:12]
    obj_dir = args.work / f"{top}-{key}"

    if args.simulator:
        # Build the model while the simulator runs on the original folders,
        # and keep copies of them for the model
        shadow = data.with_suffix(".work")
        shutil.rmtree(shadow, ignore_errors=True)
        run_args = shadow_folders(run_args, shadow)
        built = {}
        builder = threading.Thread(target=build_in_thread,
                                   args=(built, obj_dir, top, compile_args, args.jobs))
        builder.start()
        status = subprocess.run([*shlex.split(args.simulator), *sim_args]).returncode
        sys.stdout.flush()
        builder.join()
        if "binary" not in built:
            # A failed model build fails the coverage, not the simulator's test
            print(built.get("error", "cov_sim: model build failed"), flush=True)
            data.with_suffix(".status").write_text("fail, model build failed\n")
            return status
        binary = built["binary"]
    else:
        binary = build(obj_dir, top, compile_args, args.jobs)

    # Run it from the repository root, as the simulator does
    command = [str(binary), *run_args, f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{data}"]
    if args.simulator:
        # Keep the model's output apart from the test's and record its result
        log = data.with_suffix(".log")
        print(f"cov_sim: coverage run {' '.join(command)}, log {log}", flush=True)
        with open(log, "w") as handle:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
        verdict = coverage_verdict(result.returncode, data)
        data.with_suffix(".status").write_text(verdict + "\n")
        print(f"cov_sim: coverage run {verdict}", flush=True)
        if verdict == "pass":
            shutil.rmtree(shadow, ignore_errors=True)
        return status

    # Keep the model's output beside its data as well, for the cover point counts
    print("cov_sim: " + " ".join(command), flush=True)
    with open(data.with_suffix(".log"), "w") as log:
        result = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                  errors="replace")
        for line in result.stdout:
            sys.stdout.write(line)
            log.write(line)
        result.wait()
    verdict = coverage_verdict(result.returncode, data)
    if verdict != "pass":
        print(f"cov_sim: {top} {verdict}")
        return 1
    return 0


def coverage_verdict(returncode, data):
    if returncode != 0:
        return f"fail, exit {returncode}"
    if not data.exists():
        return "fail, no coverage data written"
    return "pass"


if __name__ == "__main__":
    sys.exit(main())
