#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its tests."""
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
WORK = ROOT / "build" / "mutants"
BUILD_FAILURES = ("Exiting due to", "Can't write file", "cannot run", "BuildError")

# A hung simulation must end in a testbench watchdog well before this limit.
# A run that reaches it is reported as a time-out, which fails the table.
TIME_LIMIT = 1200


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


def test_plan(row, unit_tests):
    """Test commands of a mutant: the unit test of its file first, then its own."""
    plan = []
    for entry in (unit_tests.get(row["path"], ""), row["test"]):
        if entry and entry not in plan:
            plan.append(entry)
    return plan


def top_level(plan):
    """True where a command builds the top-level testbench."""
    return any(not pathlib.Path(entry.split()[0]).name.startswith("test_unit_") for entry in plan)


def make_copy(row, files):
    target = WORK / row["id"]
    if target.exists():
        shutil.rmtree(target)
    for name in files:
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


def run_test(copy, entry):
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider"] + entry.split()
    try:
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return "time-out", ""
    with open(copy / "mutant.log", "a") as log:
        log.write(result.stdout + result.stderr)
    tail = result.stdout.strip().splitlines()[-1:] or [""]
    if result.returncode == 0:
        return "survived", tail[0]
    # a test that failed because its own build failed has not caught the fault
    if any(mark in result.stdout for mark in BUILD_FAILURES):
        return "no build", tail[0]
    if result.returncode == 1:
        return "killed", tail[0]
    return f"error {result.returncode}", tail[0]


def run(row, plan, files):
    start = time.monotonic()
    copy = make_copy(row, files)
    if copy is None:
        return row, "line gone", "", 0.0
    if not builds(copy):
        return row, "no build", "", time.monotonic() - start
    status, detail = "survived", ""
    for entry in plan:
        status, detail = run_test(copy, entry)
        if status != "survived":
            detail = f"{entry}: {detail}"
            break
    return row, status, detail, time.monotonic() - start


def main():
    rows = read_table()
    active = read_list("active_units.txt")
    waived = read_list("waivers.tsv")
    known = read_list("known_survivors.tsv")
    unit_tests = read_list("unit_tests.tsv")
    if len(waived) > 2:
        print(f"mutant waivers: {len(waived)}, at most two are allowed")
        return 1
    chosen = [row for row in rows if row["unit"] in active]
    # HDFE_MUTANTS=M07,M24 runs only the named rows
    only = os.environ.get("HDFE_MUTANTS")
    if only:
        chosen = [row for row in chosen if row["id"] in only.split(",")]
    print(f"mutant table: {len(rows)} rows, {len(chosen)} in units whose own tests pass")
    WORK.mkdir(parents=True, exist_ok=True)
    files = tracked_files()
    plans = {row["id"]: test_plan(row, unit_tests) for row in chosen}

    # top-level builds take longest, so they start first
    order = sorted(chosen, key=lambda row: not top_level(plans[row["id"]]))
    workers = int(os.environ.get("HDFE_MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2)))
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run, row, plans[row["id"]], files) for row in order]
        for future in concurrent.futures.as_completed(futures):
            row, status, detail, seconds = future.result()
            results[row["id"]] = (row, status, detail, seconds)

    failures = 0
    killed = 0
    for row in chosen:
        _, status, detail, seconds = results[row["id"]]
        note = ""
        if status == "killed":
            killed += 1
        elif status == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif status == "survived" and row["id"] in known:
            note = f" (known issue: {known[row['id']]})"
        else:
            failures += 1
        print(f"{row['id']}\t{row['unit']}\t{status}{note}\t{seconds:.0f} s\t{detail}")
    print(f"mutants: {killed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
