#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
WORK = ROOT / "build" / "mutants"
TIME_LIMIT = 1200
BUILD_FAILURES = ("Exiting due to", "Can't write file", "cannot run", "BuildError")


def read_table():
    rows = []
    for line in (HERE / "mutants.tsv").read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        ident, unit, path, number, kind, old, new, test = line.split("\t")
        rows.append(dict(id=ident, unit=unit, path=path, line=int(number), kind=kind,
                         old=old, new=new, test=test))
    return rows


def read_list(name):
    entries = {}
    path = HERE / name
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition("\t")
                entries[key.strip()] = reason.strip()
    return entries


def tracked_files():
    listing = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                             cwd=ROOT, capture_output=True, text=True, check=True).stdout
    return [name for name in listing.splitlines() if not name.startswith("build/")]


def make_copy(row):
    target = WORK / row["id"]
    if target.exists():
        shutil.rmtree(target)
    for name in tracked_files():
        source = ROOT / name
        if source.is_file():
            destination = target / name
            destination.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, destination)
    path = target / row["path"]
    lines = path.read_text().splitlines(keepends=True)
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        return None
    original = lines[row["line"] - 1]
    indent = original[: len(original) - len(original.lstrip())]
    lines[row["line"] - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return target


def builds(copy):
    files = [line for line in (copy / "rtl" / "hdfe.f").read_text().split() if not line.startswith("+")]
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             "-Irtl/include", "--top-module", "hdfe_top"] + files,
                            cwd=copy, capture_output=True, text=True)
    return result.returncode == 0


def run(row):
    copy = make_copy(row)
    if copy is None:
        return row, "line gone", ""
    if not builds(copy):
        return row, "no build", ""
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider"] + row["test"].split()
    try:
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "time-out", ""
    tail = result.stdout.strip().splitlines()[-1:] or [""]
    if result.returncode == 0:
        return row, "survived", tail[0]
    # a test that failed because its own build failed has not caught the fault
    if any(mark in result.stdout for mark in BUILD_FAILURES):
        return row, "no build", tail[0]
    if result.returncode == 1:
        return row, "killed", tail[0]
    return row, f"error {result.returncode}", tail[0]


def main():
    rows = read_table()
    active = read_list("active_units.txt")
    waived = read_list("waivers.tsv")
    known = read_list("known_survivors.tsv")
    if len(waived) > 2:
        print(f"mutant waivers: {len(waived)}, at most two are allowed")
        return 1
    chosen = [row for row in rows if row["unit"] in active]
    print(f"mutant table: {len(rows)} rows, {len(chosen)} in units whose own tests pass")
    WORK.mkdir(parents=True, exist_ok=True)
    workers = max(1, (os.cpu_count() or 2) // 2)
    failures = 0
    killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for row, status, detail in pool.map(run, chosen):
            note = ""
            if status == "killed":
                killed += 1
            elif status == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            elif status == "survived" and row["id"] in known:
                note = f" (known issue: {known[row['id']]})"
            else:
                failures += 1
            print(f"{row['id']}\t{row['unit']}\t{status}{note}\t{row['test']}\t{detail}")
    print(f"mutants: {killed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
