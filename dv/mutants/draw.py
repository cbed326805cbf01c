#!/usr/bin/env python3
"""Draw RTL lines for planted faults and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and
half from the rest, and each line gets the first operator of a fixed list that
applies to it. Rows already in the table are kept, so a later draw only adds rows.
"""

import argparse
import pathlib
import re
import subprocess

CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||<=\s*\w+_d\b|_q\s*<=|state")
ASSIGN = re.compile(r"(<=|=)")
SKIP = re.compile(
    r"^\s*(if \(!rst_ni\)|//|/\*|\*|`|module\b|endmodule|import\b|parameter\b|localparam\b|typedef\b"
    r"|input\b|output\b|logic\b|end\b|begin\b|else\s*begin|always|for\b|generate|endgenerate"
    r"|function|endfunction|return\b|assert|assume|cover|\)|\.\w+\s*\()"
)

# units of the block; a file belongs to the first prefix it starts with
UNITS = ["svl2_port", "svl2_tagpipe", "svl2_repl", "svl2_mshr", "svl2_wait_pool", "svl2_snoop",
         "svl2_data", "svl2_secded", "svl2_sram", "svl2_mem", "svl2_csr", "svl2_credit",
         "svl2_quota", "svl2_tokens", "svl2_cmo_seq", "svl2_io_bridge"]
GROUPS = {"svl2_repl": "svl2_tagpipe", "svl2_wait_pool": "svl2_mshr", "svl2_secded": "svl2_data",
          "svl2_sram": "svl2_data"}

# operator list, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", "<"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " + 2"),
    (" - 1", " + 1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" < ", " <= "),
    (" > ", " >= "),
]


def candidate_lines(files):
    control, other = [], []
    for path in files:
        in_assertions = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if text.strip().startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if text.strip().startswith("`endif"):
                in_assertions = False
            if in_assertions or SKIP.match(text) or not ASSIGN.search(text) and "if (" not in text:
                continue
            if not any(old in text for old, _ in OPERATORS):
                continue
            row = f"{path}:{number}"
            (control if CONTROL.search(text) else other).append(row)
    return control, other


def shuf(rows, count, seed):
    source = pathlib.Path("/tmp") / f"svl2_mutant_seed_{seed}"
    source.write_bytes((str(seed) * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(rows) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    for old, new in OPERATORS:
        if old in text:
            return old, new
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--per-unit", type=int, default=4)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--test-map", default="dv/mutants/unit_tests.tsv")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    header = "id\tfile\tline\told\tnew\tclass\ttest"
    rows = [r for r in existing if r and not r.startswith("id\t")]
    taken = {(r.split("\t")[1], r.split("\t")[2]) for r in rows}

    test_map = {}
    for line in pathlib.Path(args.test_map).read_text().splitlines():
        if line and not line.startswith("#"):
            prefix, test = line.split("\t")
            test_map[prefix] = test

    units = {}
    for name in sorted(args.files):
        path = pathlib.Path(name)
        unit = next((u for u in UNITS if path.stem.startswith(u)), path.stem)
        unit = GROUPS.get(unit, unit)
        units.setdefault(unit, []).append(path)
    picks = []
    for index, (unit, files) in enumerate(sorted(units.items())):
        control, other = candidate_lines(files)
        half = args.per_unit // 2
        seed = args.seed + 2 * index
        picks += [(row, "control") for row in shuf(control, half, seed)]
        picks += [(row, "data") for row in shuf(other, args.per_unit - half, seed + 1)]

    next_id = len(rows) + 1
    for row, kind in picks:
        path, number = row.rsplit(":", 1)
        if (path, number) in taken:
            continue
        text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
        old, new = mutate(text)
        index = text.index(old)
        new_text = text[:index] + new + text[index + len(old):]
        unit = pathlib.Path(path).stem
        test = next(t for p, t in test_map.items() if unit.startswith(p))
        rows.append("\t".join([f"M{next_id:02d}", path, number, text.strip(), new_text.strip(),
                               kind, test]))
        next_id += 1

    table.write_text("\n".join([header] + rows) + "\n")
    print(f"{len(rows)} rows in {table}")


if __name__ == "__main__":
    main()
