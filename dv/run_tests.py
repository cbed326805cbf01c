#!/usr/bin/env python3
"""Build the top-level testbench per configuration and run the test list."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
CONFIGS = {
    "cpu": {"small": "CfgSmall", "full": "CfgFull"},
    "io": {"small": "CfgSmallIo", "full": "CfgFullIo"},
}
LISTS = {"cpu": "dv/tests/cases/tests.txt", "io": "dv/tests/cases/tests_io.txt"}
RTL_LISTS = {"cpu": "rtl/svl2.f", "io": "rtl/svl2_io.f"}
SOURCES = ["dv/tb/svl2_tb_pkg.sv", "dv/tb/svl2_tb_top.sv", "dv/tb/svl2_tb_checkers.sv"]
COVERAGE_SOURCES = ["dv/tb/svl2_tb_cover.sv"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# expected field of a known row, naming the metric that misses its limit
KNOWN_FIELD = re.compile(r"known\s+(?P<metric>\w+)\s*:\s*(?P<reason>\S.*)")
# simulator and assertion stops, and a runtime warning, none of which a metric miss prints
STOPPED = re.compile(r"^.*(?:%Error|%Fatal|%Warning|Assertion failed|\$stop|\$fatal|Aborting).*$", re.M)
# bank checker findings, leaving out the event trace of +checker_trace
CHECKER = re.compile(r"^\[\d+\] CHECKER bank \d+: (?!rsp core|snp core|snprsp core|op src).*$", re.M)


def read_list(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 5:
            sys.exit(f"{path}:{number}: expected name | config | seed | plusargs | expected")
        name, config, seed, plusargs, expected = fields
        if config not in CONFIGS["cpu"]:
            sys.exit(f"{path}:{number}: unknown config {config}")
        known = metric = None
        if expected.startswith("known"):
            match = KNOWN_FIELD.fullmatch(expected)
            if not match:
                sys.exit(f"{path}:{number}: a known row reads known <metric>: <reason>")
            metric, known = match.group("metric", "reason")
        elif expected != "pass":
            sys.exit(f"{path}:{number}: expected outcome must be pass or known <metric>: <reason>")
        tests.append({"name": name, "config": config, "seed": int(seed),
                      "plusargs": plusargs.split(), "known": known, "metric": metric})
    return tests


def parse_seeds(text):
    seeds = []
    for part in text.split(","):
        first, _, last = part.strip().partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            sys.exit(f"--seeds: expected numbers and ranges such as 1-20,57, got {part!r}")
        seeds.extend(range(int(first), int(last or first) + 1))
    return seeds


def with_seeds(tests, seeds):
    """One run of each row per seed, in place of the row's own seed."""
    return [{**test, "name": f"{test['name']}@{seed}", "seed": seed}
            for test in tests for seed in seeds]


# the opening line of a function of the generated C++
DEFINITION = re.compile(r"^[A-Za-z].*\{$", re.M)
INITIAL_OPT = "-O0"


def initial_rules(mdir, prefix):
    """Make rules that build the files holding only initial processes at INITIAL_OPT.

    The test sequences are initial processes that Verilator emits as coroutines it cannot
    split, and at the default -Os gcc takes minutes on them, while they run once per test.
    """
    rules = []
    for source in sorted(mdir.glob(f"{prefix}_*.cpp")):
        if source.name.endswith("__Slow.cpp"):
            continue
        names = DEFINITION.findall(source.read_text(errors="replace"))
        if names and all("___eval_initial__" in name.split("(")[0] for name in names):
            target = source.with_suffix(".o").name
            # private keeps the precompiled header, a prerequisite, at the default level
            rules.append(f"{target}: private OPT_FAST = {INITIAL_OPT}\n")
            rules.append(f"{target}: private VK_PCH_I_FAST = -include {prefix}__pch.h\n")
    (mdir / "initial_opt.mk").write_text("".join(rules))


def build(variant, config, build_dir, rtl_list, jobs, coverage):
    mdir = build_dir / config
    prefix = "Vsvl2_tb_top"
    extra = [*COVERAGE_FLAGS, *COVERAGE_SOURCES] if coverage else []
    cmd = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--timescale", "1ns/1ps",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
           "--top-module", "svl2_tb_top", f"-DSVL2_CFG={CONFIGS[variant][config]}",
           "-f", str(rtl_list), "+incdir+dv/tb", *SOURCES, *extra, "--Mdir", str(mdir),
           "--prefix", prefix, "-o", "Vsvl2_tb",
           "--output-split", "20000", "--output-split-cfuncs", "2000", "--output-groups", "0",
           "-j", str(jobs)]
    # Ungrouped files compile on every job, and a planted fault rebuilds only the files whose
    # text it changes, the others coming from ccache. Grouped, -j 2 gives two files of about
    # ten megabytes, each on one core for many minutes.
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    log = build_dir / f"build_{config}.log"
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=REPO, env=env, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            initial_rules(mdir, prefix)
            handle.flush()
            result = subprocess.run(["make", "-C", str(mdir), "-f", f"{prefix}.mk", "-f", "initial_opt.mk",
                                     "-j", str(jobs)], cwd=REPO, env=env, stdout=handle,
                                    stderr=subprocess.STDOUT)
        handle.write(f"build of {config}: {time.time() - start:.0f} s\n")
    binary = mdir / "Vsvl2_tb"
    if result.returncode != 0 or not binary.exists():
        return None, log
    return binary, log


def known_outcome(text, code, metric):
    """KNOWN when the run ended on its own and its only errors are misses of the named metric.

    A miss prints METRIC <name> <value> <limit> FAIL and the error "<name> <value> misses its
    limit <limit>". The testbench closes with TEST FAILED <test> errors=<N> and $finish, which
    exits with status 0.
    """
    verdicts = re.findall(r"^TEST (?:PASSED|FAILED).*$", text, re.M)
    stopped = STOPPED.search(text)
    if not verdicts:
        cause = f": {stopped.group(0).strip()}" if stopped else ""
        return "FAIL", f"no verdict (exit code {code}){cause}"
    if stopped:
        return "FAIL", f"simulator message: {stopped.group(0).strip()}"
    if code != 0:
        return "FAIL", f"exit code {code} after {verdicts[-1]}"
    closing = re.fullmatch(r"TEST FAILED \S+ errors=(\d+)", verdicts[-1])
    if len(verdicts) > 1 or not closing:
        return "FAIL", f"unexpected verdict: {' / '.join(verdicts)}"
    checker = CHECKER.search(text)
    if checker:
        return "FAIL", checker.group(0)

    rows = re.findall(rf"^METRIC {re.escape(metric)} \S+ \S+ (\S+)$", text, re.M)
    if not rows:
        return "FAIL", f"no METRIC line of {metric}, the known miss"
    if any(row != "FAIL" for row in rows):
        return "FAIL", f"{metric}, the known miss, meets its limit"
    others = re.findall(rf"^METRIC (?!{re.escape(metric)} )\S+ \S+ \S+ FAIL$", text, re.M)
    if others:
        return "FAIL", f"another metric misses: {others[0]}"

    errors = re.findall(r"^\[\d+\] ERROR (.*)$", text, re.M)
    miss = re.compile(rf"{re.escape(metric)} \S+ misses its limit \S+")
    foreign = [error for error in errors if not miss.fullmatch(error)]
    if foreign:
        return "FAIL", f"other errors ({len(foreign)}), first: {foreign[0]}"
    count = int(closing.group(1))
    if count != len(errors) or count != len(rows):
        return "FAIL", (f"errors={count}, with {len(errors)} printed misses of {metric} "
                        f"and {len(rows)} METRIC lines")
    return "KNOWN", re.search(rf"^METRIC {re.escape(metric)} .*$", text, re.M).group(0)


def run(test, binary, log_dir, timeout, extra, coverage):
    log = log_dir / f"{test['name']}.log"
    seed = test["seed"]
    cmd = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+seed={seed}",
           *test["plusargs"], *extra]
    if coverage:
        data = log_dir / f"{test['name']}.dat"
        data.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{data}")
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        return "FAIL", f"timed out after {timeout} s", log
    except OSError as error:
        return "FAIL", f"could not start {binary}: {error.strerror}", log
    text = log.read_text(errors="replace")
    metrics = re.findall(r"^(?:METRIC|FIGURE) .*$", text, re.M)
    if re.search(r"^TEST PASSED", text, re.M) and code == 0:
        return "PASS", "; ".join(metrics), log
    if test["known"]:
        return (*known_outcome(text, code, test["metric"]), log)
    if re.search(r"^TEST FAILED", text, re.M):
        first = re.search(r"^\[\d+\] ERROR .*$", text, re.M)
        return "FAIL", first.group(0) if first else "failed", log
    return "FAIL", f"no verdict (exit code {code})", log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/dv", help="build and log folder")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--list", help="test list, by default the variant's")
    parser.add_argument("--rtl", help="RTL file list from the repository root, by default the variant's")
    parser.add_argument("--jobs", type=int, default=2, help="tests at a time")
    parser.add_argument("--build-jobs", type=int, help="compile jobs per build, by default --jobs")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--plusargs", default="", help="added to every run")
    parser.add_argument("--seeds",
                        help="run each selected row once per seed instead of its own, as 1-20,57")
    parser.add_argument("--variant", default="cpu", choices=["cpu", "io"])
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage, one data file per test")
    args = parser.parse_args()
    test_list = Path(args.list or REPO / LISTS[args.variant])
    build_dir = Path(args.build)
    if not build_dir.is_absolute():
        build_dir = REPO / build_dir
    # the io build keeps its binaries apart, so neither variant rebuilds the other's
    if args.variant != "cpu":
        build_dir = build_dir / args.variant
    log_dir = build_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    rtl_list = Path(args.rtl or RTL_LISTS[args.variant])
    if not rtl_list.is_absolute():
        rtl_list = REPO / rtl_list

    tests = [t for t in read_list(test_list) if re.search(args.filter, t["name"])]
    if args.seeds:
        tests = with_seeds(tests, parse_seeds(args.seeds))
    if not tests:
        print(f"no test of {test_list} matches {args.filter!r}")
        print("0 passed, 1 failed")
        return 1
    # the configurations build side by side, because much of a build runs on one core
    configs = sorted({t["config"] for t in tests})
    binaries = {}
    with ThreadPoolExecutor(max_workers=len(configs)) as pool:
        builds = pool.map(lambda config: (config, *build(args.variant, config, build_dir, rtl_list,
                                                          args.build_jobs or args.jobs,
                                                          args.coverage)), configs)
        for config, binary, log in builds:
            if binary is None:
                print(f"build of {config} failed, see {log}")
            binaries[config] = binary

    def job(test):
        binary = binaries[test["config"]]
        if binary is None:
            return test, "FAIL", "no binary", None
        return (test, *run(test, binary, log_dir, args.timeout, args.plusargs.split(), args.coverage))

    passed = failed = known = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, verdict, detail, _ in pool.map(job, tests):
            if verdict == "KNOWN":
                known += 1
                print(f"KNOWN {test['name']}: known issue ({test['known']}): {detail}")
            elif verdict == "PASS":
                passed += 1
                note = " (listed as a known issue)" if test["known"] else ""
                print(f"PASS  {test['name']}{note} {detail}".rstrip())
            else:
                failed += 1
                note = f" (listed as a known miss of {test['metric']})" if test["known"] else ""
                print(f"FAIL  {test['name']}{note}: {detail}")
    if known:
        print(f"{known} known issues, not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
