#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and pick one fault for each.

The lines are drawn once with shuf from a fixed random source, half from
control logic and half from datapath logic. Rows are only ever appended:
a later draw skips lines already in the table.
"""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

HEADER = (
    "# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n"
    "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"
)

# fault operators, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|busy|state|pending|flight|last|done|start|"
    r"armed|owner|bank|busy|err|refus|reject|cancel|land|grant|req)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|"
                  r"wire\s|reg\s|integer|genvar|\)|\(|begin|end|else\s*$)")


def candidate_lines(units):
    rows = []
    for path in units:
        text = (ROOT / path).read_text().splitlines()
        for number, line in enumerate(text, start=1):
            if SKIP.match(line) or not line.strip():
                continue
            if "<=" not in line and "assign" not in line and "=" not in line:
                continue
            fault = pick_fault(line)
            if fault is None:
                continue
            kind = "control" if CONTROL_WORDS.search(line) else "data"
            rows.append((path, number, kind, line.strip(), fault))
    return rows


def pick_fault(line):
    code = line.split("//")[0]
    for old, new in OPERATORS:
        # the non-blocking assignment is not a comparison
        probe = code.replace("<=", "\0") if old in ("<=", " < ") and "<=" in code else code
        if old in probe:
            return old, new
    return None


def shuffled(items, seed):
    data = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = f"/tmp/hdfe_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    order = subprocess.run(["shuf", f"--random-source={source}"], input=data,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--tests", required=True,
                        help="file with lines 'rtl/file.v<TAB>test node'")
    args = parser.parse_args()

    tests = {}
    for line in pathlib.Path(args.tests).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            path, node = line.split("\t")
            tests[path] = node

    existing = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines()[2:]:
            existing.append(line.split("\t"))
    taken = {(row[2], int(row[3])) for row in existing}

    rows = [row for row in candidate_lines(sorted(tests)) if (row[0], row[1]) not in taken]
    rows = shuffled(rows, args.seed)
    control = [row for row in rows if row[2] == "control"][: args.count // 2]
    data = [row for row in rows if row[2] == "data"][: args.count - len(control)]

    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    with open(TABLE, "a" if existing else "w") as table:
        if not existing:
            table.write(HEADER)
        for path, number, kind, text, (old, new) in control + data:
            unit = pathlib.Path(path).stem
            mutated = text.replace(old, new, 1)
            table.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{text}\t{mutated}\t{tests[path]}\n")
            next_id += 1
    print(f"{len(control) + len(data)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
