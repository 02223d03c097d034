#!/usr/bin/env python3
"""Summary of the synthesis and timing reports of the unit runs.

Fails when a unit's report or one of its sections is missing, when a unit
was timed at another period than the clock's 2,712 ps or has negative setup
slack, or when a memory of more than 4,096 bits was built from anything but
a constant table.
"""
import argparse
import collections
import json
import re
import sys
from pathlib import Path

FLOP_MAX_BITS = 4096
CLOCK_PERIOD = 2712.0
CONSTANT_TABLES = ("hdfe_clip_rsqrt",)


class ReportError(RuntimeError):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def section(text, pattern, name):
    found = re.search(pattern, text, re.M)
    if found is None:
        raise ReportError(f"no {name} in the reports")
    return found


def cell_counts(stat):
    """Cell count, area and macro instances of the top from synth_stat.txt."""
    top = stat.rfind("=== design hierarchy ===")
    body = stat[top:] if top >= 0 else stat
    cells = int(section(body, r"^\s+(\d+)\s+\S+\s+cells$", "cell count").group(1))
    area = float(section(body, r"^\s+Chip area for (?:top )?module .*: ([\d.]+)$", "chip area").group(1))
    macros = collections.Counter()
    for count, name in re.findall(r"^\s+(\d+)\s+(?:\S+\s+)?(fake\w+)$", body, re.M):
        macros[name] += int(count)
    return cells, area, macros


def memory_check(memories):
    """Memories over the flop limit that are not constant tables.

    The units are flattened before memories are collected, so a memory is
    traced to its module by the source file in its src attribute.
    """
    bad = []
    for module in memories["modules"].values():
        for name, cell in module["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            rows = int(cell["parameters"]["SIZE"], 2)
            width = int(cell["parameters"]["WIDTH"], 2)
            source = cell.get("attributes", {}).get("src", "")
            table = any(f"{unit}.v:" in source for unit in CONSTANT_TABLES)
            if rows * width > FLOP_MAX_BITS and not table:
                bad.append(f"{name} ({rows} x {width}, {source})")
    return bad


def unit_report(work, design, path_count):
    """Figures of one unit's run, or a ReportError when a report is missing."""
    reports = work / "reports" / "asap7" / design / "base"
    results = work / "results" / "asap7" / design / "base"
    logs = work / "logs" / "asap7" / design / "base"

    stat = read(reports / "synth_stat.txt")
    memories = json.loads(read(results / "mem.json"))
    read(logs / "1_2_yosys.log")
    read(results / "1_2_yosys.v")
    summary = read(reports / "timing_summary.txt")
    paths = read(reports / "timing_paths.tsv").splitlines()
    read(reports / "timing_worst.txt")

    cells, area, macros = cell_counts(stat)
    period = float(section(summary, r"^clock_period (\S+)", "clock period").group(1))
    worst = float(section(summary, r"^worst_slack (\S+)", "worst slack").group(1))
    negative = float(section(summary, r"^total_negative_slack (\S+)", "total negative slack").group(1))
    if not paths or not paths[0].startswith("slack\t"):
        raise ReportError("timing_paths.tsv has no header")
    if len(paths) < 2:
        raise ReportError("timing_paths.tsv lists no path")

    entries = []
    for line in paths[1:]:
        slack, levels, start, end = line.split("\t")
        entries.append((float(slack), int(levels), start, end))
    return {
        "cells": cells,
        "area": area,
        "macros": macros,
        "period": period,
        "worst": worst,
        "negative": negative,
        "failing": sum(entry[0] < 0 for entry in entries),
        "paths": entries[:path_count],
        "bad_memories": memory_check(memories),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="flow work folder")
    parser.add_argument("designs", nargs="+", help="units or hdfe_top, one run each")
    parser.add_argument("--paths", type=int, default=3, help="worst paths listed per unit")
    args = parser.parse_args()

    results = {}
    missing = {}
    for design in args.designs:
        try:
            results[design] = unit_report(args.work, design, args.paths)
        except ReportError as error:
            missing[design] = str(error)

    # per unit
    print("unit\tcells\tarea (um2)\tmacros\tworst slack (ps)\tTNS (ps)\tfailing endpoints")
    for design, unit in results.items():
        macros = " ".join(f"{name}:{count}" for name, count in sorted(unit["macros"].items()))
        print(f"{design}\t{unit['cells']}\t{unit['area']:.1f}\t{macros or '-'}\t"
              f"{unit['worst']:.1f}\t{unit['negative']:.1f}\t{unit['failing']}")

    # total
    macros = collections.Counter()
    for unit in results.values():
        macros.update(unit["macros"])
    print(f"total\t{sum(unit['cells'] for unit in results.values())}\t"
          f"{sum(unit['area'] for unit in results.values()):.1f}\t"
          f"{' '.join(f'{name}:{count}' for name, count in sorted(macros.items())) or '-'}\t"
          f"{min((unit['worst'] for unit in results.values()), default=float('nan')):.1f}\t"
          f"{sum(unit['negative'] for unit in results.values()):.1f}\t"
          f"{sum(unit['failing'] for unit in results.values())}")
    periods = sorted({unit["period"] for unit in results.values()})
    print(f"clock period {', '.join(f'{period:.0f}' for period in periods)} ps")

    # worst paths
    print()
    print("unit\tslack (ps)\tlevels\tstart\tend")
    for design, unit in sorted(results.items(), key=lambda item: item[1]["worst"]):
        for slack, levels, start, end in unit["paths"]:
            print(f"{design}\t{slack:.1f}\t{levels}\t{start}\t{end}")

    failed = False
    for design, unit in results.items():
        if unit["period"] != CLOCK_PERIOD:
            print(f"{design}: timed at {unit['period']:.1f} ps, not {CLOCK_PERIOD:.0f} ps")
            failed = True
        if unit["worst"] < 0 or unit["failing"]:
            print(f"{design}: negative setup slack, worst {unit['worst']:.1f} ps, "
                  f"{unit['failing']} failing endpoints")
            failed = True
        for entry in unit["bad_memories"]:
            print(f"{design}: memory over {FLOP_MAX_BITS} bits built from flops: {entry}")
            failed = True
    for design, error in missing.items():
        print(f"{design}: not finished, {error}")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
