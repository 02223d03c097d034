#!/usr/bin/env python3
"""Writes an Icarus testbench that takes a unit's netlist out of reset from X.

Every input is held at zero and every port named *rst_n is held low for
16 cycles. For 32 cycles after reset every output must be known, except
the payloads named with --data, whose state is only listed.
"""
import argparse
import re
import sys
from pathlib import Path

RESET_CYCLES = 16
CHECK_CYCLES = 32
HALF_PERIOD = 1356


def ports(netlist, top):
    body = re.search(rf"^module {re.escape(top)}\s*\(.*?^endmodule", netlist, re.M | re.S)
    if body is None:
        sys.exit(f"no module {top} in the netlist")
    found = []
    for direction, msb, name in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+)\s*;", body.group(0), re.M
    ):
        found.append((direction, int(msb) + 1 if msb else 1, name))
    if not found:
        sys.exit(f"no ports of {top} in the netlist")
    return found


def testbench(top, port_list, payloads):
    lines = ["`timescale 1ps / 1ps", "", "module hdfe_unit_reset_tb;", ""]
    for direction, width, name in port_list:
        kind = "reg " if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines += ["", "  integer errors;", "", f"  {top} u_dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in port_list))
    lines += ["  );", ""]

    inputs = [name for direction, _, name in port_list if direction == "input" and name != "clk"]
    resets = [name for name in inputs if name.endswith("rst_n")]
    outputs = [(width, name) for direction, width, name in port_list if direction == "output"]
    controls = [name for width, name in outputs if name not in payloads]

    lines += ["  initial begin", "    clk = 1'b0;", f"    forever #{HALF_PERIOD} clk = ~clk;", "  end", ""]
    lines += ["  initial begin", "    errors = 0;"]
    lines += [f"    {name} = 0;" for name in inputs]
    lines.append(f"    repeat ({RESET_CYCLES}) @(negedge clk);")
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append("      @(negedge clk);")
    for name in controls:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f'        $display("FAIL {name} unknown: %b", {name});')
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    lines.append("    end")
    for width, name in outputs:
        if name not in controls:
            lines.append(f'    $display("data {name} %0s", (^{name} === 1\'bx) ? "unknown" : "known");')
    lines.append(f'    if (errors == 0) $display("PASS {top}: {len(controls)} outputs known");')
    lines.append(f'    else $display("FAIL {top}: %0d checks", errors);')
    lines += ["    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("output", type=Path)
    parser.add_argument("--data", nargs="*", default=[], help="one-bit payload outputs")
    args = parser.parse_args()
    port_list = ports(args.netlist.read_text(), args.top)
    names = {name for _, _, name in port_list}
    for name in args.data:
        if name not in names:
            sys.exit(f"no port {name} on {args.top}")
    args.output.write_text(testbench(args.top, port_list, set(args.data)))


if __name__ == "__main__":
    main()
