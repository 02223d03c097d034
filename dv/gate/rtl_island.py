"""Replace one module of a gate-level netlist by a wrapper around its RTL."""

import argparse
import re
import sys

PORT = re.compile(r"\s*(input|output|inout)\s+(\[[^\]]+\]\s+)?(\S+);")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("module", help="netlist module name, without the leading backslash")
    parser.add_argument("rtl_module")
    parser.add_argument("output")
    parser.add_argument("--params", nargs="*", default=[], help="NAME=VALUE for the RTL module")
    args = parser.parse_args()

    header = f"module \\{args.module} "
    kept = []
    ports = []
    inside = False
    found = False
    with open(args.netlist) as handle:
        for line in handle:
            if line.startswith(header):
                inside = True
                found = True
            if not inside:
                kept.append(line)
                continue
            match = PORT.match(line)
            if match:
                ports.append((match.group(1), (match.group(2) or "").strip(), match.group(3)))
            if line.startswith("endmodule"):
                inside = False
    if not found or not ports:
        sys.exit(f"module {args.module} not found in {args.netlist}")

    names = [name for _, _, name in ports]
    params = ", ".join(f".{name}({value})" for name, value in (p.split("=") for p in args.params))
    with open(args.output, "w") as out:
        out.writelines(kept)
        out.write(f"\nmodule \\{args.module} ({', '.join(names)});\n")
        for direction, width, name in ports:
            out.write(f"  {direction} {width + ' ' if width else ''}{name};\n")
        out.write(f"  {args.rtl_module} #({params}) u_rtl (\n")
        out.write(",\n".join(f"      .{name}({name})" for name in names))
        out.write("\n  );\nendmodule\n")
    print(f"{args.module} replaced by {args.rtl_module} with {len(ports)} ports")


if __name__ == "__main__":
    main()
