"""Compare the netlist trace of the gate-level test with the RTL trace.

A digit that the RTL leaves unknown matches any netlist value, because a
Verilog arithmetic operator makes its whole result unknown when one operand
bit is, while the gates compute every bit they can. Every other digit,
including an unknown one in the netlist, must match exactly.
"""

import argparse
import re
import sys

# cycle, control outputs in binary, then DAC data, APB read data and the AXI
# IDs and read data in hex
LINE = re.compile(r"^\d+ [01xz]+( [0-9a-fxzXZ]+){5}$")


def read_trace(path, errors):
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines:
        errors.append(f"{path} is empty")
    for number, line in enumerate(lines, 1):
        if not LINE.match(line):
            errors.append(f"{path} line {number} not parsed: '{line}'")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtl")
    parser.add_argument("netlist")
    parser.add_argument("--name", default="netlist", help="what the second trace is called in messages")
    args = parser.parse_args()

    name = args.name
    errors = []
    rtl_lines = read_trace(args.rtl, errors)
    net_lines = read_trace(args.netlist, errors)
    resolved = 0
    if len(rtl_lines) != len(net_lines):
        errors.append(f"{len(rtl_lines)} RTL lines against {len(net_lines)} {name} lines")
    for rtl_line, net_line in zip(rtl_lines, net_lines):
        rtl_fields = rtl_line.split()
        net_fields = net_line.split()
        if len(rtl_fields) != len(net_fields) or rtl_fields[0] != net_fields[0]:
            errors.append(f"lines differ in shape: '{rtl_line}' against '{net_line}'")
            continue
        for index, (rtl, net) in enumerate(zip(rtl_fields, net_fields)):
            if len(rtl) != len(net):
                errors.append(f"cycle {rtl_fields[0]} field {index}: widths differ")
                continue
            for rtl_digit, net_digit in zip(rtl, net):
                if rtl_digit == net_digit:
                    continue
                if rtl_digit == "x":
                    resolved += 1
                    continue
                errors.append(f"cycle {rtl_fields[0]} field {index}: RTL {rtl} {name} {net}")
                break

    for error in errors[:20]:
        print(f"FAIL {error}")
    if errors:
        sys.exit(f"{len(errors)} differences between {args.rtl} and {args.netlist}")
    print(f"PASS {len(rtl_lines)} cycles match, {resolved} digits unknown in the RTL are known in the {name}")


if __name__ == "__main__":
    main()
