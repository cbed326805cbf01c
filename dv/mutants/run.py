#!/usr/bin/env python3
"""Apply each planted fault of the mutant table to a copy of the tree and run its test.

A mutant is killed when its test fails, a testbench watchdog included. A mutant
whose text is gone, whose copy does not build, or whose test runs past the
wall-clock limit, is not killed and fails the run. Every mutant uses the same copy path, so ccache reuses the objects of the
modules it does not touch.

A survivor with proof scripts in equiv/ (equiv/M31_small.sby and the like) is
proved equivalent only when every one of its scripts passes in this run. A
script that fails, errors, runs past its limit or finds no tool leaves the
row a failing survivor.
"""

import argparse
import os
import queue
import re
import threading
import pathlib
import shutil
import signal
import subprocess
import sys
import time

REPO = pathlib.Path(__file__).resolve().parents[2]
EQUIV = pathlib.Path(__file__).resolve().parent / "equiv"

sys.path.insert(0, str(REPO / "dv"))
from run_tests import COVERAGE_FLAGS  # noqa: E402


def read_table(path):
    rows = []
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    for line in lines[1:]:
        if line.strip():
            rows.append(dict(zip(header, line.split("\t"))))
    return rows


def read_waivers(path):
    waivers = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split("\t", 1)
                waivers[ident] = reason
    return waivers


def apply(row, work):
    # a row is anchored by its text; the line number only picks among equal lines
    path = work / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    candidates = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(candidates) > 1:
        candidates = [i for i in candidates if i == int(row["line"]) - 1]
    if len(candidates) != 1:
        return False
    index = candidates[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def copy_tree(work):
    if work.exists():
        for item in work.iterdir():
            if item.name != "build":
                if item.is_dir():
                    shutil.rmtree(item)
                else:
                    item.unlink()
    work.mkdir(parents=True, exist_ok=True)
    for item in REPO.iterdir():
        if item.name in (".git", "build"):
            continue
        target = work / item.name
        if item.is_dir():
            shutil.copytree(item, target)
        else:
            shutil.copy2(item, target)


def tool_env(work):
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env["CCACHE_BASEDIR"] = str(work)
        env["CCACHE_NOHASHDIR"] = "1"
    return env


def builds(row, work, log):
    # the cpu build leaves the io slave out, so a fault there is checked on the io build
    rtl_list = "rtl/svl2_io.f" if pathlib.Path(row["file"]).stem.startswith("svl2_io") else "rtl/svl2_cpu.f"
    cmd = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-f", rtl_list, "--top-module", "svl2_top", "-Mdir", "build/mutant_lint"]
    result = subprocess.run(cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                            env=tool_env(work))
    return result.returncode == 0


def run_test(test, work, log, timeout, jobs):
    # built with the coverage flags of the ci test builds, so that ccache serves every file the
    # fault leaves unchanged; the coverage data is written and never read
    if test.startswith("make:"):
        cmd = ["make", *test[len("make:"):].split(), "BUILD=build", f"JOBS={jobs}", "COVERAGE=1",
               f"VERILATOR=verilator {' '.join(COVERAGE_FLAGS)}"]
    else:
        # top:a,b runs the top-level tests a and b on one build
        names = test.split(":", 1)[1].replace(",", "|")
        cmd = [sys.executable, "dv/run_tests.py", "--build", "build/dv", "--filter", f"^({names})$",
               "--jobs", str(jobs), "--coverage"]
    log.flush()
    start = log.tell()
    try:
        result = subprocess.run(cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                timeout=timeout, env=tool_env(work))
    except subprocess.TimeoutExpired:
        return "timeout"
    # a build that fails runs no test, so it kills nothing
    with open(log.name) as text:
        text.seek(start)
        if re.search(r"^build of \S+ failed|^unit-\S+ \S+: build FAIL$", text.read(), re.MULTILINE):
            return "no build"
    return "killed" if result.returncode != 0 else "survived"


def proof_scripts(ident):
    return sorted(path for path in EQUIV.glob(f"{ident}_*")
                  if path.suffix in (".eqy", ".sby"))


def prove(ident, work, log, timeout):
    # each script reads the shipped tree as gold/ and the copy with the row applied as gate/
    scripts = proof_scripts(ident)
    for script in scripts:
        tool = "eqy" if script.suffix == ".eqy" else "sby"
        run_dir = work / "build" / "equiv" / script.stem
        if run_dir.exists():
            shutil.rmtree(run_dir)
        run_dir.mkdir(parents=True)
        (run_dir / "gold").symlink_to(REPO)
        (run_dir / "gate").symlink_to(work)
        if not shutil.which(tool):
            log.write(f"{script.name}: {tool} not found\n")
            return "not proved"
        if tool == "eqy":
            cmd = [tool, "-j", "1", "-d", "proof", "-f", str(script)]
        else:
            cmd = [tool, "-d", "proof", "-f", str(script)]
        log.write(f"{script.name}: {' '.join(cmd)}\n")
        log.flush()
        start = time.time()
        # the solvers run below the tool, so a time-out stops its whole process group
        proc = subprocess.Popen(cmd, cwd=run_dir, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            log.write(f"{script.name}: time-out after {timeout} s\n")
            return "not proved"
        # sby writes its verdict into status, eqy leaves an empty file named after it
        status_file = run_dir / "proof" / "status"
        if tool == "sby":
            verdict = status_file.read_text().split()[0] if status_file.exists() else "none"
        else:
            verdict = "PASS" if (run_dir / "proof" / "PASS").exists() else "none"
        log.write(f"{script.name}: return code {proc.returncode}, {verdict}, "
                  f"{time.time() - start:.0f} s\n")
        if proc.returncode != 0 or verdict != "PASS":
            return "not proved"
    return "equivalent" if scripts else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--units", default="dv/mutants/enabled.txt",
                        help="units whose rows run; one file stem prefix a line")
    parser.add_argument("--work", default="build/mutant_work")
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--proof-timeout", type=int, default=1800,
                        help="wall-clock limit of each equivalence script")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--test-jobs", type=int, default=1,
                        help="compile jobs of each row's test")
    parser.add_argument("--ids", nargs="*")
    args = parser.parse_args()

    rows = read_table(REPO / args.table)
    waivers = read_waivers(REPO / args.waivers)
    enabled = [line.strip() for line in (REPO / args.units).read_text().splitlines()
               if line.strip() and not line.startswith("#")]
    logs = REPO / "build" / "mutant_logs"
    logs.mkdir(parents=True, exist_ok=True)

    selected = []
    for row in rows:
        stem = pathlib.Path(row["file"]).stem
        if args.ids:
            if row["id"] in args.ids:
                selected.append(row)
        elif any(stem.startswith(unit) for unit in enabled):
            selected.append(row)

    pending = queue.Queue()
    for row in selected:
        pending.put(row)
    outcomes = {}
    lock = threading.Lock()

    def worker(slot):
        work = (REPO / args.work / str(slot)).resolve()
        while True:
            try:
                row = pending.get_nowait()
            except queue.Empty:
                return
            start = time.time()
            copy_tree(work)
            with open(logs / f"{row['id']}.log", "w") as log:
                if not apply(row, work):
                    outcome = "gone"
                elif not builds(row, work, log):
                    outcome = "no build"
                else:
                    outcome = run_test(row["test"], work, log, args.timeout, args.test_jobs)
                if outcome == "survived":
                    outcome = prove(row["id"], work, log, args.proof_timeout)
            if outcome == "survived" and row["id"] in waivers:
                outcome = "waived"
            with lock:
                outcomes[row["id"]] = outcome
                print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcome} "
                      f"({time.time() - start:.0f} s)", flush=True)

    threads = [threading.Thread(target=worker, args=(slot,)) for slot in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    counts = {"killed": 0, "equivalent": 0, "waived": 0, "survived": 0, "not proved": 0,
              "no build": 0, "timeout": 0, "gone": 0}
    for outcome in outcomes.values():
        counts[outcome] += 1
    # a row that a crashed worker never reported has not been checked
    missing = [row["id"] for row in selected if row["id"] not in outcomes]
    if missing:
        print(f"no outcome: {' '.join(missing)}")
    print(", ".join(f"{count} {name}" for name, count in counts.items()))
    # a row whose text is gone or whose copy does not build has not been checked, so it fails
    failed = (counts["survived"] + counts["not proved"] + counts["timeout"] + counts["no build"] +
              counts["gone"] + len(missing))
    passed = counts["killed"] + counts["equivalent"] + counts["waived"]
    print(f"mutants: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
