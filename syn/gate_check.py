"""Check that a gate-level netlist holds only ASAP7 cells, macros and its own modules."""

import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def cell_names(paths):
    names = set()
    for path in paths:
        with open(path) as handle:
            for line in handle:
                match = MODULE.match(line)
                if match:
                    names.add(match.group(1))
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--cells", nargs="+", required=True, help="cell model files")
    parser.add_argument("--macros", nargs="+", required=True)
    args = parser.parse_args()

    library = cell_names(args.cells)
    if not library:
        sys.exit("no cell models found")
    macros = set(args.macros)

    modules = set()
    instances = {}
    errors = []
    with open(args.netlist) as handle:
        for number, line in enumerate(handle, 1):
            match = MODULE.match(line)
            if match:
                modules.add(match.group(1))
                continue
            if re.match(r"^\s*(always|initial)\b", line):
                errors.append(f"line {number}: behavioural block")
            if "$_" in line and INSTANCE.match(line):
                errors.append(f"line {number}: yosys internal cell")
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                instances[match.group(1)] = instances.get(match.group(1), 0) + 1

    if args.top not in modules:
        errors.append(f"top module {args.top} missing")
    cells = 0
    macro_count = 0
    for name, count in sorted(instances.items()):
        if name in modules:
            continue
        if name in macros:
            macro_count += count
        elif name in library:
            cells += count
        else:
            errors.append(f"{count} instances of unknown cell {name}")

    for error in errors[:50]:
        print(f"ERROR {error}")
    if errors:
        sys.exit(f"{len(errors)} errors in {args.netlist}")
    print(f"{len(modules)} modules, {cells} cell and {macro_count} macro instances in module bodies")


if __name__ == "__main__":
    main()
