#!/usr/bin/env python3
# Expected outputs of a case whose DUT writes and model writes differ

import shutil
import subprocess
import sys
from pathlib import Path


def main():
    if len(sys.argv) != 2:
        print("usage: moved_writes.py <case_dir>")
        return 2
    case_dir = Path(sys.argv[1])
    model = Path(__file__).resolve().parents[1] / "run_model.py"
    moved = case_dir / "apb_expect.txt"
    if not moved.exists():
        return subprocess.run([sys.executable, str(model), str(case_dir)]).returncode

    # Run the model on a copy that holds the moved writes
    variant = case_dir / "expect"
    variant.mkdir(exist_ok=True)
    for name in ("adc.txt", "case.txt"):
        shutil.copy(case_dir / name, variant / name)
    shutil.copy(moved, variant / "apb.txt")
    print(f"model: writes taken from {moved.name}", flush=True)
    result = subprocess.run([sys.executable, str(model), str(variant)])
    if result.returncode:
        return result.returncode

    # Hand its expected files to the testbench
    for path in variant.glob("exp_*.txt"):
        shutil.copy(path, case_dir / path.name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
