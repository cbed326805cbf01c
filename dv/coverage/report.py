#!/usr/bin/env python3
"""Print line, branch and cover-point coverage of the RTL from a merged Verilator data file.

The block report, over both builds, decides pass or fail. A build report gives the same figures
for one build and fails only when its data cannot be read.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
COVER_FILE = "dv/tb/svl2_tb_cover.sv"
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = RECORD.match(raw)
        if not match:
            sys.exit(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                name, _, value = item.partition("\x02")
                fields[name] = value
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        place, _, reason = (part.strip() for part in line.partition("|"))
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", place)
        if not match or not reason:
            sys.exit(f"{path}:{number}: expected file:line[-line] | reason")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions.append({"file": match.group(1), "first": first, "last": last,
                           "reason": reason, "used": 0})
    return exclusions


def excluded(exclusions, source, line):
    for exclusion in exclusions:
        if exclusion["file"] == source and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--title", default="block", help="name of the runs merged into the data file")
    parser.add_argument("--build", action="store_true",
                        help="one build's data: print the figures and leave the verdict to the block")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)

    # points of one source position are merged over instances and configurations
    counts = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in read_points(args.data):
        source = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user" and source.endswith(COVER_FILE):
            covers[fields["o"]] += count
            continue
        if kind not in ("line", "branch") or not re.search(r"(^|/)rtl/[^/]+\.sv$", source):
            continue
        source = source[source.index("rtl/"):]
        key = (source, kind, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        counts[key] += count

    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    for (source, kind, line, _, _), count in counts.items():
        unit = units[source]
        if excluded(exclusions, source, line):
            unit["excluded"] += 1
            continue
        unit[kind][1] += 1
        if count:
            unit[kind][0] += 1

    failed = False
    crashed = False
    print(f"coverage of {args.title}")
    print(f"{'unit':32} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    block = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for source in sorted(units):
        unit = units[source]
        line_pct = percent(*unit["line"])
        branch_pct = percent(*unit["branch"])
        low = line_pct < TARGET or branch_pct < TARGET
        failed |= low
        print(f"{Path(source).name:32} {unit['line'][0]:>7}/{unit['line'][1]:<7} {line_pct:6.1f} "
              f"{unit['branch'][0]:>7}/{unit['branch'][1]:<7} {branch_pct:6.1f} "
              f"{unit['excluded']:>9}{'  below target' if low else ''}")
        for kind in ("line", "branch"):
            block[kind][0] += unit[kind][0]
            block[kind][1] += unit[kind][1]
        block["excluded"] += unit["excluded"]
    if not units:
        print("no RTL coverage points found")
        crashed = True
    line_pct = percent(*block["line"])
    branch_pct = percent(*block["branch"])
    low = line_pct < TARGET or branch_pct < TARGET
    failed |= low
    print(f"{'block':32} {block['line'][0]:>7}/{block['line'][1]:<7} {line_pct:6.1f} "
          f"{block['branch'][0]:>7}/{block['branch'][1]:<7} {branch_pct:6.1f} "
          f"{block['excluded']:>9}{'  below target' if low else ''}")

    print()
    print(f"{'cover point':56} {'count':>10}")
    text = (Path(__file__).resolve().parents[2] / COVER_FILE).read_text()
    text = re.sub(r"^`define .*\\\n.*\n", "", text, flags=re.M)
    declared = re.findall(r"`SVL2_COVER\((\w+),|^\s*(\w+):\s*cover\s+property", text, re.M)
    declared = [macro or label for macro, label in declared]
    if not declared:
        print("no cover points declared")
        crashed = True
    hit = 0
    for name in declared:
        count = covers.get(name)
        if count is None:
            print(f"{name:56} {'not in this build' if args.build else 'missing':>10}")
            failed = True
        else:
            print(f"{name:56} {count:>10}{'  not hit' if count == 0 else ''}")
            failed |= count == 0
            hit += count != 0
    unknown = sorted(set(covers) - set(declared))
    for name in unknown:
        print(f"{name:56} {'not declared':>10}")
        crashed = True
    print(f"cover points hit: {hit} of {len(declared)}")

    # an exclusion of one build's file matches nothing in the other build
    if not args.build:
        for exclusion in exclusions:
            if not exclusion["used"]:
                print(f"exclusion {exclusion['file']}:{exclusion['first']} matches no point")
                failed = True

    print()
    if args.build:
        print(f"{args.title}: figures only, the block report over both builds decides"
              f"{'; the data could not be read in full: FAIL' if crashed else ''}")
        return 1 if crashed else 0
    print(f"{args.title}: target {TARGET:.0f}% of lines and branches per unit and for the block, every cover point hit: "
          f"{'FAIL' if failed or crashed else 'pass'}")
    return 1 if failed or crashed else 0


if __name__ == "__main__":
    sys.exit(main())
