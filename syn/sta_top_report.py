#!/usr/bin/env python3
"""Print the worst paths between units from syn/sta_top.tcl and fail on
negative slack or on a missing or unreadable report."""

import argparse
import sys
from pathlib import Path

SUMMARY_KEYS = ("clock_period", "unit_instances", "cross_edges", "loopback_edges",
                "cross_edges_unconstrained", "worst_slack")


def read_table(path, columns):
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != columns:
        raise ValueError(f"{path}: header is not {' '.join(columns)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(columns):
            raise ValueError(f"{path}:{number}: unparsed line")
        row = dict(zip(columns, fields))
        row["slack"] = float(row["slack"])
        rows.append(row)
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", type=Path)
    parser.add_argument("--rows", type=int, default=40)
    args = parser.parse_args()

    try:
        summary = {}
        glue = []
        for line in (args.reports / "timing_summary.txt").read_text().splitlines():
            fields = line.split()
            if len(fields) == 4 and fields[0] == "glue_registers":
                glue.append((fields[1], int(fields[2]), float(fields[3])))
            elif len(fields) == 2:
                summary[fields[0]] = fields[1]
            else:
                raise ValueError(f"timing_summary.txt: unparsed line {line}")
        missing = [key for key in SUMMARY_KEYS if key not in summary]
        if missing:
            raise ValueError(f"timing_summary.txt lacks {' '.join(missing)}")
        edges = read_table(args.reports / "cross_edges.tsv", ["slack", "class", "driver", "load", "from", "to"])
        paths = read_table(args.reports / "cross_paths.tsv",
                           ["slack", "from", "to", "class", "start", "end", "units"])
    except (OSError, ValueError) as error:
        print(f"FAIL {error}")
        return 1

    if not edges or not paths or not glue:
        print("FAIL no timed path between units")
        return 1

    print(f"clock period {float(summary['clock_period']):.0f} ps, {summary['unit_instances']} unit instances")
    print(f"{summary['cross_edges']} wires between units ({summary['loopback_edges']} looped back), "
          f"{summary['cross_edges_unconstrained']} of them unconstrained")
    print(f"worst slack of the whole netlist {summary['worst_slack']} ps, "
          "paths inside one unit are signed off by make synth of that unit")
    failed = False
    for kind, title in (("cross", "paths between units"),
                        ("port", "paths from or to a port of one unit, signed off by that unit's run")):
        # one line per path, with every unit boundary it stands for
        unique = {}
        for path in paths:
            units = {part.rsplit(" ", 1)[0] for part in path["units"].split(", ")} - {"port"}
            if ("port" if path["class"] == "port" and len(units) == 1 else "cross") == kind:
                unique.setdefault((path["start"], path["end"], path["slack"]), path)
        ranked = sorted(unique.values(), key=lambda path: path["slack"])
        chosen = [edge["slack"] for edge in edges if edge["class"] == kind]
        print()
        print(f"{title}: {len(ranked)} worst paths of {len(chosen)} wires")
        print("slack\tstart\tend\tunits (ps spent in each)")
        for path in ranked[:args.rows]:
            print(f"{path['slack']:.1f}\t{path['start']}\t{path['end']}\t{path['units']}")
        if not chosen:
            continue
        if abs(min(chosen) - ranked[0]["slack"]) > 0.2:
            print(f"FAIL worst wire slack {min(chosen):.1f} ps differs from worst path slack {ranked[0]['slack']:.1f} ps")
            failed = True
        failing = sum(1 for slack in chosen if slack < 0)
        if kind == "cross" and failing:
            print(f"FAIL {failing} wires between units on paths with negative slack, worst {min(chosen):.1f} ps")
            failed = True
        elif failing:
            print(f"{failing} wires of ports of one unit on paths with negative slack, worst {min(chosen):.1f} ps")

    print()
    print("glue registers\tcount\tworst slack")
    for name, count, slack in glue:
        print(f"{name}\t{count}\t{slack:.1f}")
        if slack < 0:
            print(f"FAIL negative slack into the registers of {name}")
            failed = True
    if failed:
        return 1
    print(f"PASS worst slack between units {min(e['slack'] for e in edges if e['class'] == 'cross'):.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
