"""Merges the coverage data of make test and checks it against the targets."""

import argparse
import re
import subprocess
import xml.etree.ElementTree as ElementTree
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DATA = ROOT / "build" / "coverage" / "data"
OUT = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0


def shipped():
    """RTL files named by rtl/hdfe.f, relative to the root."""
    return {line.strip() for line in (ROOT / "rtl" / "hdfe.f").read_text().splitlines()
            if line.strip() and not line.startswith(("+", "-", "/"))}


def benches():
    """Benches that must have written data: both top builds and every unit bench.

    A top build counts with or without its line counters (top_large_cover).
    """
    return {"top_large", "top_small"} | {f"unit_{path.name}" for path in (ROOT / "dv" / "unit").iterdir()
                                         if path.is_dir()}


def read_exclusions(problems):
    """Excluded points and expected cover misses.

    A location is file:line or file:first-last, optionally followed by the
    kind of point (if, else, case, cond_then and so on). Points map
    (file, line, kind or "*") to the number of their line in the file.
    """
    points, misses = {}, {}
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|")]
        if len(fields) != 3 or not fields[2]:
            problems.append(f"{EXCLUSIONS.name}:{number}: expected three fields with a reason")
            continue
        where, text, _ = fields
        if where == "cover":
            misses[text] = number
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?(?:\s+(\w+))?", where)
        path = match.group(1) if match else ""
        source = (ROOT / path).read_text().splitlines() if path and (ROOT / path).is_file() else []
        first = int(match.group(2)) if match else 0
        last = int(match.group(3) or first) if match else 0
        if not 0 < first <= last <= len(source) or text not in source[first - 1]:
            problems.append(f"{EXCLUSIONS.name}:{number}: {where} does not hold '{text}'")
            continue
        for line in range(first, last + 1):
            points[(path, line, match.group(4) or "*")] = number
    return points, misses


def merge(files):
    merged = OUT / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    return merged


def records(path):
    """Fields and count of every point in a coverage data file."""
    for raw in path.read_text().splitlines():
        match = re.match(r"C '(.*)' (\d+)$", raw)
        if match:
            fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01") if "\x02" in pair)
            yield fields, int(match.group(2))


def code_points(path, rtl):
    """{file: {(line, column, type, kind): hits}} of the shipped RTL.

    A point of a parameterized module is counted once over every instance,
    build and bench, so the instance path and the module's parameter suffix
    are left out of its key.
    """
    files = defaultdict(lambda: defaultdict(int))
    for fields, count in records(path):
        name = Path(fields.get("f", "/")).resolve()
        if fields.get("t") in ("line", "branch") and name.is_relative_to(ROOT):
            name = str(name.relative_to(ROOT))
            if name in rtl:
                files[name][(int(fields["l"]), fields["n"], fields["t"], fields["o"])] += count
    return files


def cover_points(path):
    """{name: hits} of every cover property and covergroup bin of the bound checkers."""
    points = defaultdict(int)
    for fields, count in records(path):
        if "/rtl/check/" not in fields.get("f", ""):
            continue
        if fields.get("t") == "user":
            module = fields["page"].split("/", 1)[1].split("__")[0]
            points[f"{module}.{fields['o']}"] += count
        elif fields.get("t") == "covergroup":
            points[fields["h"]] += count
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def run_label(module, name):
    """Test part of a data file name, as hdfe_sim writes it."""
    return re.sub(r"[^\w.-]+", "_", f"{module}.py--{name}").strip("_")[:150]


def by_test(junit):
    """Line and branch points that each top-level test alone hits, and the tests that must keep counters.

    It reads the data of a run with every test on counters (pytest --hdfe-lines all).
    Tests are dropped longest first while the points of the rest and of the
    unit benches still reach every point of the whole run.
    """
    rtl = shipped()
    seconds = {}
    for case in ElementTree.parse(junit).iter("testcase"):
        module = case.get("classname", "").rpartition(".")[2]
        seconds[run_label(module, case.get("name", ""))] = float(case.get("time", 0))
    tests = defaultdict(set)
    unit = set()
    for path in sorted(DATA.glob("*/*.dat")):
        points = {(name, *key) for name, keys in code_points(path, rtl).items()
                  for key, count in keys.items() if count}
        if path.parent.name.startswith("top_"):
            tests[path.name.rsplit(".", 2)[0]] |= points
        else:
            unit |= points
    if not tests:
        print(f"no top-level data in {DATA}")
        return 1

    holders = defaultdict(int)
    for points in [unit, *tests.values()]:
        for point in points:
            holders[point] += 1
    print(f"{len(holders)} line and branch points hit, {len(unit)} by the unit benches, "
          f"{len(tests)} top-level tests with data\n")
    print(f"{'test':72} {'seconds':>8} {'points':>7} {'alone':>6}")
    for label in sorted(tests, key=lambda label: -seconds.get(label, 0)):
        alone = sum(holders[point] == 1 for point in tests[label])
        print(f"{label:72} {seconds.get(label, 0):8.1f} {len(tests[label]):7} {alone:6}")

    kept = set(tests)
    for label in sorted(tests, key=lambda label: -seconds.get(label, 0)):
        if all(holders[point] > 1 for point in tests[label]):
            kept.discard(label)
            for point in tests[label]:
                holders[point] -= 1
    print("\ntests that keep counters")
    for label in sorted(kept):
        alone = sorted(point for point in tests[label] if holders[point] == 1)
        where = ", ".join(f"{Path(name).stem}:{line} {kind}" for name, line, _, _, kind in alone[:4])
        print(f"{label:72} {seconds.get(label, 0):8.1f} {len(alone):4} {where}")
    saved = sum(seconds.get(label, 0) for label in set(tests) - kept)
    print(f"\n{len(set(tests) - kept)} tests without counters, {saved:.0f} s of the instrumented run")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--by-test", metavar="JUNIT", help="points per top-level test, with the durations of a "
                        "junit file of the run")
    args = parser.parse_args()
    if args.by_test:
        return by_test(args.by_test)

    problems = []
    rtl = shipped()
    excluded, expected_misses = read_exclusions(problems)

    files = sorted(DATA.glob("*/*.dat")) if DATA.is_dir() else []
    found = {path.parent.name.removesuffix("_cover") for path in files}
    for bench in sorted(benches() - found):
        problems.append(f"no coverage data from {bench}, run make test first")
    if not files:
        print("\n".join(problems))
        return 1
    merged = merge(files)
    info = code_points(merged, rtl)
    # files that hold only instances and assignments have no points
    for name in sorted(rtl - set(info)):
        print(f"{name} has no line or branch points")

    # lines and branches
    total = [0, 0, 0, 0]
    used = set()
    print(f"{'unit':32} {'lines':>15} {'branches':>15}")
    for name in sorted(info):
        hit = {"line": 0, "branch": 0}
        count_all = {"line": 0, "branch": 0}
        for (line, _, kind, comment), count in info[name].items():
            entry = excluded.get((name, line, comment), excluded.get((name, line, "*")))
            if entry is not None:
                used.add(entry)
                if count:
                    problems.append(f"{name}:{line} {comment} is excluded but hit {count} times")
                continue
            count_all[kind] += 1
            hit[kind] += count > 0
        line_hit, line_all, branch_hit, branch_all = hit["line"], count_all["line"], hit["branch"], count_all["branch"]
        total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit, total[3] + branch_all]
        print(f"{Path(name).stem:32} {line_hit:6}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
              f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    for entry in sorted(set(excluded.values()) - used):
        problems.append(f"{EXCLUSIONS.name}:{entry} names no coverage point")
    line_pct, branch_pct = percent(total[0], total[1]), percent(total[2], total[3])
    print(f"{'total':32} {total[0]:6}/{total[1]:<5} {line_pct:5.1f}% {total[2]:5}/{total[3]:<5} {branch_pct:5.1f}%")
    print(f"{len(used)} exclusions, data from {len(files)} runs of {len(found)} benches")
    if line_pct < TARGET:
        problems.append(f"line coverage {line_pct:.1f}% is below {TARGET}%")
    if branch_pct < TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% is below {TARGET}%")

    # cover points
    points = cover_points(merged)
    if not points:
        problems.append("no cover points in the data")
    print(f"\n{'cover point':64} {'hits':>10}")
    for name in sorted(points):
        note = ""
        if name in expected_misses:
            note = "  not hit, listed" if points[name] == 0 else "  hit, but listed as not hit"
            if points[name]:
                problems.append(f"cover point {name} is listed as not hit but was hit")
        elif points[name] == 0:
            problems.append(f"cover point {name} was never hit")
        print(f"{name:64} {points[name]:10}{note}")
    for name in sorted(set(expected_misses) - set(points)):
        problems.append(f"listed cover point {name} is not in the data")

    print(f"\nannotated sources in {OUT / 'annotated'}")
    for text in problems:
        print(f"FAIL: {text}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
