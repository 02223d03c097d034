#!/usr/bin/env python3
"""Summary of the layout runs.

Fails when a layout's report or one of its lines is missing, when a
layout was made from other sources than its own in the given source copy,
or when a layout has an unrouted net, a router DRC violation, a max-slew
or max-capacitance violation or negative setup or hold slack at either
corner. With --digest it prints the digest of one layout's sources.
"""
import argparse
import hashlib
import re
import sys
from pathlib import Path

CLOCK_PERIOD = 2712.0
CORNERS = ("WC", "BC")
SUMMARY_KEYS = (
    "clock_period",
    "cells",
    "macros",
    "unrouted_nets",
    "core_area",
    "design_area",
) + tuple(f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold"))
LIMIT_KEYS = tuple(f"max_{check}_violations_{corner}" for check in ("slew", "capacitance") for corner in CORNERS)


# every layout depends on these besides its own RTL and settings
COMMON_SOURCES = ("rtl/hdfe.f", "rtl/include/*", "syn/hdfe.sdc", "syn/pnr_sta.tcl")
MODULE_NAME = re.compile(r"\bhdfe_\w+\b")
UNIT_SETTING = re.compile(r"^HDFE_[A-Z_]+?_(hdfe_\w+?)(?:_(?:large|small|gate))?\s*[:?]?=")


class ReportError(RuntimeError):
    pass


def layout_settings(root, unit):
    """Lines of syn/config.mk that a layout of the unit depends on.

    Comments and the settings of other units are left out, so a setting
    made for one unit does not lay out every other unit again.
    """
    lines = []
    for line in (root / "syn" / "config.mk").read_text().splitlines():
        setting = UNIT_SETTING.match(line)
        if line.startswith("#") or (setting and setting.group(1) != unit):
            continue
        lines.append(line)
    return "\n".join(lines)


def source_digest(root, layout):
    """Digest of the files a layout is made from.

    The RTL files are those of the unit and of every module named in them,
    found by name, so a file is counted when it is only mentioned. A
    macro placement script counts where the unit's settings name it.
    """
    unit = layout.partition(".")[0]
    settings = layout_settings(root, unit)
    files = set()
    for pattern in COMMON_SOURCES:
        files.update(root.glob(pattern))
    files.update(path for path in root.glob("syn/*_macros.tcl") if path.name in settings)
    todo = [unit]
    seen = set()
    while todo:
        module = todo.pop()
        path = root / "rtl" / f"{module}.v"
        if module in seen or not path.is_file():
            continue
        seen.add(module)
        files.add(path)
        todo.extend(MODULE_NAME.findall(path.read_text()))
    if unit not in seen:
        raise ReportError(f"no RTL file for {unit} in {root}")
    digest = hashlib.sha1(settings.encode() + b"\0")
    for path in sorted(files):
        digest.update(str(path.relative_to(root)).encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()[:12]


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def summary(text, path):
    values = {}
    for line in text.splitlines():
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        values[words[0]] = float(words[1])
    for key in SUMMARY_KEYS + LIMIT_KEYS:
        if key not in values:
            raise ReportError(f"no {key} in {path}")
    return values


def route_violations(log, path):
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        raise ReportError(f"no violation count in {path}")
    return int(counts[-1])


def run_cost(logs):
    """Wall time in minutes and peak memory in GB over the flow's steps."""
    seconds = 0.0
    peak_kb = 0
    steps = sorted(logs.glob("[1-6]_*.log"))
    for step in steps:
        text = step.read_text()
        found = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", text)
        if found is None:
            continue
        hours, minutes, secs, memory = found.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    if peak_kb == 0:
        raise ReportError(f"no step times in {logs}")
    return seconds / 60, peak_kb / 1024 / 1024


def layout_report(work, layout, sources):
    unit, _, size = layout.partition(".")
    size = size or "large"
    reports = work / "reports" / "asap7" / unit / size
    logs = work / "logs" / "asap7" / unit / size

    path = reports / "pnr_summary.txt"
    values = summary(read(path), path)
    read(reports / "6_finish.rpt")
    read(reports / "5_route_drc.rpt")
    route_log = logs / "5_2_route.log"
    drc = route_violations(read(route_log), route_log)
    minutes, memory = run_cost(logs)

    problems = []
    if sources is not None:
        digest = read(work / "sources" / layout).strip()
        expected = source_digest(sources, layout)
        if digest != expected:
            problems.append(f"laid out from sources {digest}, not {expected}")
    if values["clock_period"] != CLOCK_PERIOD:
        problems.append(f"clock period {values['clock_period']:g} ps")
    if values["unrouted_nets"] > 0:
        problems.append(f"{values['unrouted_nets']:.0f} unrouted nets")
    if drc > 0:
        problems.append(f"{drc} DRC violations")
    for key in SUMMARY_KEYS:
        if "slack" in key and values[key] < 0:
            problems.append(f"{key} {values[key]:.1f} ps")
    for key in LIMIT_KEYS:
        if values[key] > 0:
            problems.append(f"{values[key]:.0f} {key}")

    utilization = 100 * values["design_area"] / values["core_area"]
    row = [
        layout,
        f"{values['cells']:,.0f}",
        f"{values['macros']:.0f}",
        f"{values['design_area']:,.1f}",
        f"{utilization:.1f}",
    ]
    row += [f"{values[f'{check}_slack_{corner}']:.1f}" for corner in CORNERS for check in ("setup", "hold")]
    row += [f"{values['unrouted_nets']:.0f}", str(drc)]
    row += [f"{values[key]:.0f}" for key in LIMIT_KEYS]
    row += [f"{minutes:.0f}", f"{memory:.1f}"]
    return row, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="flow work directory, or the source copy with --digest")
    parser.add_argument("layouts", nargs="+", help="unit or unit.size")
    parser.add_argument("--sources", type=Path, help="source copy that every layout must come from")
    parser.add_argument("--digest", action="store_true", help="print the digest of each layout's sources")
    args = parser.parse_args()

    if args.digest:
        try:
            for layout in args.layouts:
                print(source_digest(args.work, layout))
        except ReportError as error:
            print(error, file=sys.stderr)
            return 1
        return 0

    header = ["layout", "cells", "macros", "area um2", "util %"]
    header += [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    header += ["unrouted", "DRC"]
    header += [f"{check} {corner}" for check in ("slew", "cap") for corner in CORNERS]
    header += ["minutes", "peak GB"]
    print("\t".join(header))

    failed = False
    for layout in args.layouts:
        try:
            row, problems = layout_report(args.work, layout, args.sources)
        except ReportError as error:
            print(f"{layout}\tFAIL {error}")
            failed = True
            continue
        print("\t".join(row))
        for problem in problems:
            print(f"{layout}\tFAIL {problem}")
            failed = True

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
