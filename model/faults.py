#!/usr/bin/env python3

import argparse
import csv
import os
import subprocess
import sys
import time


def plant(source, row):
    lines = source.split("\n")
    matches = [i for i, text in enumerate(lines) if text == row["old"]]
    if not matches:
        return None
    # the line number only chooses among equal lines
    target = int(row["line"]) - 1
    chosen = min(matches, key=lambda i: abs(i - target))
    lines[chosen] = row["new"]
    return "\n".join(lines)


def run_fault(row, args):
    base = os.path.join(args.model_dir, row["run"] + ".m")
    work = os.path.join(args.model_dir, "faults")
    os.makedirs(work, exist_ok=True)
    stem = os.path.join(work, row["id"])
    with open(base) as handle:
        planted = plant(handle.read(), row)
    if planted is None:
        return "text not found", False
    with open(stem + ".m", "w") as handle:
        handle.write(planted)

    rumur = [args.rumur] + args.rumur_flags.split() + ["--output", stem + ".c", stem + ".m"]
    if subprocess.run(rumur, capture_output=True).returncode != 0:
        return "rumur refused the model", False
    compile_cmd = [args.cc] + args.cflags.split() + ["-o", stem, stem + ".c", "-lpthread"]
    if subprocess.run(compile_cmd, capture_output=True).returncode != 0:
        return "does not compile", False

    command = f"ulimit -v {args.memory_kb}; exec timeout {args.time_limit} {stem}"
    with open(stem + ".log", "w") as log:
        status = subprocess.run(["bash", "-c", command], stdout=log, stderr=subprocess.STDOUT).returncode
    with open(stem + ".log") as log:
        text = log.read()
    if status == 124:
        return "time limit reached", False
    if status == 0 and "No error found" in text:
        return "survived", False
    for line in text.split("\n"):
        stripped = line.strip()
        if stripped.startswith(("Assertion failed", "Invariant", "Deadlock", "deadlock")) or "not hit" in stripped:
            return "caught: " + stripped, True
    return f"exit {status} with no error line", False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="model/faults.tsv")
    parser.add_argument("--model-dir", default="build/model")
    parser.add_argument("--rumur", default="rumur")
    parser.add_argument("--rumur-flags", default="")
    parser.add_argument("--cc", default="cc")
    parser.add_argument("--cflags", default="-O2 -mcx16")
    parser.add_argument("--time-limit", type=int, default=300)
    parser.add_argument("--memory-kb", type=int, default=4000000)
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    failed = 0
    for row in rows:
        start = time.time()
        result, caught = run_fault(row, args)
        print(f"{row['id']} {row['run']}: {result} ({time.time() - start:.0f} s)", flush=True)
        failed += not caught
    print(f"{len(rows) - failed} caught, {failed} not caught")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
