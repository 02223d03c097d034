#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its tests."""
import argparse
import os
import pathlib
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
WORK = ROOT / "build" / "mutants"

# A hung simulation must end in a testbench watchdog well before this limit.
# A run that reaches it is reported as a time-out, which fails the table.
TIME_LIMIT = 1200

# A fault can make a simulation allocate without end, which would bring the
# out-of-memory killer onto other jobs, so every test has its address space capped.
MEMORY_GB = 8

# a top-level build compiles on several cores, so it holds more than one job slot
TOP_WEIGHT = 2

# each test runs in its own process group, which is killed if the runner stops
RUNNING = set()

# The copies compile through one compiler cache (see hdfe_sim.py), so a
# mutant compiles only the C++ files whose text its fault changed. The first
# mutant of each unit test fills the cache before the others of that test start.
CACHE = WORK / "ccache"

BUILD_FAILURES = re.compile(
    r"Exiting due to|Can't write file|BuildError|verilator build (\S+ )?failed|\*\*\* \[.*\] Error \d")
WALL_CLOCK = re.compile(r"TimeoutExpired|timed out after|ERROR: run timed out")
CHECKS = re.compile(
    r"^\[?\d*\]?\s*(ERROR\b|%Error|%Fatal)|Assertion failed|watchdog|DIRECTED FAIL|"
    r"time limit reached|mismatch")
CRASHES = re.compile(
    r"std::bad_alloc|Segmentation fault|core dumped|terminate called|returncode=-\d+|"
    r"assert -\d+ == 0|MemoryError")
BENCH_FAIL = re.compile(r"\bFAIL\b|TEST FAILED")
SEE_LOG = re.compile(r"see (/\S+)")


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


def source_tree():
    """Tree the copies are made from, and its files.

    HDFE_MUTANT_SOURCE=HEAD takes a commit instead of the work tree, so that
    edits in progress elsewhere in the tree do not reach the mutants.
    """
    revision = os.environ.get("HDFE_MUTANT_SOURCE")
    if not revision:
        listing = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                                 cwd=ROOT, capture_output=True, text=True, check=True).stdout
        return ROOT, [name for name in listing.splitlines() if not name.startswith("build/")]
    tree = WORK / "source"
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", revision], cwd=ROOT, capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(tree)], input=archive.stdout, check=True)
    return tree, [str(path.relative_to(tree)) for path in tree.rglob("*") if path.is_file()]


def test_plan(row, unit_tests):
    """Test commands of a mutant: the unit test of its file first, then its own."""
    plan = []
    for entry in (unit_tests.get(row["path"], ""), row["test"]):
        if entry and entry not in plan:
            plan.append(entry)
    return plan


def top_level(plan):
    """True where a command builds the top-level testbench."""
    return any(not pathlib.Path(shlex.split(entry)[0]).name.startswith("test_unit_") for entry in plan)


def line_state(row, tree):
    """None where the row's line holds its old text, else the problem."""
    path = tree / row["path"]
    if not path.is_file():
        return "file gone"
    lines = [line.strip() for line in path.read_text().splitlines()]
    if row["line"] <= len(lines) and lines[row["line"] - 1] == row["old"]:
        return None
    found = [str(number + 1) for number, line in enumerate(lines) if line == row["old"]]
    if found:
        return "old text now at line " + ", ".join(found)
    return "old text not in file"


def make_copy(row, tree, files):
    target = WORK / row["id"]
    if target.exists():
        shutil.rmtree(target)
    for name in files:
        source = tree / name
        if source.is_file():
            destination = target / name
            destination.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, destination)
    if line_state(row, target) is not None:
        return None
    path = target / row["path"]
    lines = path.read_text().splitlines(keepends=True)
    original = lines[row["line"] - 1]
    indent = original[: len(original) - len(original.lstrip())]
    lines[row["line"] - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return target


def shorten(text, copy, width=110):
    text = text.replace(str(copy) + "/", "")
    text = " ".join(text.split())
    return text if len(text) <= width else text[: width - 3] + "..."


def failure_section(output):
    """Report of the failing test: from the FAILURES or ERRORS banner to the summary."""
    lines = output.splitlines()
    start = next((k for k, line in enumerate(lines)
                  if re.match(r"^=+ (FAILURES|ERRORS) =+$", line)), None)
    if start is None:
        return lines
    end = next((k for k in range(start + 1, len(lines))
                if re.match(r"^=+ .*short test summary info", lines[k])), len(lines))
    return lines[start:end]


def reported_lines(section, copy):
    """Lines pytest reports for the failure, with any log file it names spliced in."""
    found = []
    for line in section:
        if line.startswith("E ") or line == "E":
            text = line[1:].strip()
        elif line.startswith(("- ", "[")) or re.match(r"^(ERROR|%Error|%Fatal|TB|tb_)", line):
            text = line.lstrip("- ").strip()
        else:
            continue
        found.append(text)
        for name in SEE_LOG.findall(text):
            path = pathlib.Path(name.rstrip(".,)"))
            if path.is_file() and copy in path.parents:
                found += path.read_text(errors="replace").splitlines()
    return found


def classify(output, copy):
    """Status of a failed pytest run and the check that ended it."""
    section = failure_section(output)
    lines = reported_lines(section, copy)
    first = next((line for line in lines if line), "")
    if any(BUILD_FAILURES.search(line) for line in lines):
        return "no build", next(line for line in lines if "%Error" in line or BUILD_FAILURES.search(line))
    # pytest.fail: a missing tool or file
    if first.startswith("Failed:"):
        return "not run", first
    for line in lines:
        message = re.sub(r"^AssertionError:\s*", "", line)
        if WALL_CLOCK.search(message):
            return "time-out", message
        if CHECKS.search(message):
            return "killed", message
    # a simulator that died without a check, for example at the memory cap
    crash = next((line for line in lines if CRASHES.search(line)), None)
    if crash is not None:
        return "crash", crash
    bench = next((line for line in lines if BENCH_FAIL.search(line)), None)
    if bench is not None:
        return "killed", bench
    if first.startswith("AssertionError") or first.startswith("assert "):
        statement = next((line[1:].strip() for line in reversed(section) if line.startswith(">")), "")
        message = re.sub(r"^AssertionError:\s*", "", first)
        return "killed", f"test: {statement} -> {message}" if statement else f"test: {message}"
    # an exception that is not a check, for example a log the test could not parse
    return "no check", first


def execute(command, cwd, env=None):
    """Exit code, output and CPU seconds of a command and everything it waited for."""
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True, env=env)
    RUNNING.add(process)
    limit = int(float(os.environ.get("HDFE_MUTANT_MEMORY_GB", MEMORY_GB)) * 2**30)
    try:
        resource.prlimit(process.pid, resource.RLIMIT_AS, (limit, limit))
    except ProcessLookupError:
        pass
    chunks = []
    reader = threading.Thread(target=lambda: chunks.append(process.stdout.read()))
    reader.start()
    deadline = time.monotonic() + TIME_LIMIT
    timed_out = False
    try:
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                timed_out = True
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.5)
    finally:
        RUNNING.discard(process)
    process.returncode = os.waitstatus_to_exitcode(status)
    reader.join()
    return process.returncode, "".join(chunks), usage.ru_utime + usage.ru_stime, timed_out


def run_test(copy, entry, top):
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
               f"--basetemp={copy / 'build' / 'pytest'}"] + shlex.split(entry)
    # the top-level builds are the longest path, so unit runs yield to them
    if not top:
        command = ["nice", "-n", "5"] + command
    (copy / "build").mkdir(exist_ok=True)
    returncode, output, cpu, timed_out = execute(command, copy, dict(os.environ, CCACHE_DIR=str(CACHE)))
    if timed_out:
        output += f"\nmutant runner: {entry} stopped at the {TIME_LIMIT} s limit\n"
    with open(copy / "mutant.log", "a") as log:
        log.write(f"$ {' '.join(command)}\n{output}\ncpu {cpu:.0f} s\n")
    if returncode == 0:
        return "survived", "", cpu
    if timed_out:
        return "time-out", f"runner limit of {TIME_LIMIT} s", cpu
    if returncode != 1:
        last = output.strip().splitlines()[-1] if output.strip() else ""
        return f"error {returncode}", shorten(last, copy), cpu
    status, check = classify(output, copy)
    failed = re.search(r"^(FAILED|ERROR) (\S+)", output, re.M)
    if failed:
        check = f"{failed.group(2).split('::')[-1]}: {check}"
    return status, shorten(check, copy), cpu


def run(row, plan, tree, files):
    start = time.monotonic()
    copy = make_copy(row, tree, files)
    if copy is None:
        return dict(status="line gone", check="", test="", seconds=0.0, cpu=0.0)
    status, check, test, cpu = "survived", "", "", 0.0
    for entry in plan:
        status, check, used = run_test(copy, entry, top_level([entry]))
        cpu += used
        if status != "survived":
            test = entry
            break
    return dict(status=status, check=check, test=test, seconds=time.monotonic() - start, cpu=cpu)


class Slots:
    """Job slots shared by the mutants, handed out in table order.

    A mutant whose group leader (the first mutant of its unit test) is still
    running waits, and the next mutant that may start takes its turn.
    """

    def __init__(self, total):
        self.free = total
        self.lock = threading.Condition()
        self.running = set()

    def take(self, waiting, group, weight):
        """Next row of waiting that may start, once its slots are free."""
        with self.lock:
            while True:
                ready = [row for row in waiting if group[row["id"]] not in self.running]
                if ready and self.free >= weight(ready[0]):
                    row = ready[0]
                    waiting.remove(row)
                    self.free -= weight(row)
                    return row
                self.lock.wait()

    def lead(self, name):
        with self.lock:
            self.running.add(name)

    def give(self, count, name=None):
        with self.lock:
            self.free += count
            self.running.discard(name)
            self.lock.notify_all()


def cache_stats(action):
    """Counts of the compiler cache of the copies after ccache's zero or print action, or None."""
    if shutil.which("ccache") is None:
        return None
    result = subprocess.run(["ccache", action], env=dict(os.environ, CCACHE_DIR=str(CACHE)),
                            capture_output=True, text=True)
    if result.returncode != 0:
        return None
    counts = {}
    for line in result.stdout.splitlines():
        name, _, value = line.partition("\t")
        if value.strip().isdigit():
            counts[name] = int(value)
    return counts


def stop(signum, frame):
    for process in list(RUNNING):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.exit(128 + signum)


def main():
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check-lines", action="store_true",
                        help="only check that every row's line still holds its old text")
    options = parser.parse_args()

    rows = read_table()
    active = read_list("active_units.txt")
    waived = read_list("waivers.tsv")
    known = read_list("known_survivors.tsv")
    proven = read_list("proven.tsv")
    unit_tests = read_list("unit_tests.tsv")
    if len(waived) > 2:
        print(f"mutant waivers: {len(waived)}, at most two are allowed")
        return 1
    chosen = [row for row in rows if row["unit"] in active]

    # HDFE_MUTANTS=M07,M24 runs only the named rows
    only = [name for name in os.environ.get("HDFE_MUTANTS", "").split(",") if name]
    if only:
        unknown = [name for name in only if name not in {row["id"] for row in chosen}]
        if unknown:
            print(f"mutants not in the table or not in an active unit: {', '.join(unknown)}")
            return 1
        chosen = [row for row in chosen if row["id"] in only]
    print(f"mutant table: {len(rows)} rows, {len(chosen)} chosen in units whose own tests pass")

    WORK.mkdir(parents=True, exist_ok=True)
    tree, files = source_tree()
    moved = {row["id"]: line_state(row, tree) for row in chosen}
    for row in chosen:
        if moved[row["id"]]:
            print(f"{row['id']}\t{row['path']}:{row['line']}\tline gone ({moved[row['id']]})")
    if options.check_lines:
        return 1 if any(moved.values()) else 0

    plans = {row["id"]: test_plan(row, unit_tests) for row in chosen}
    # HDFE_MUTANT_TEST tries the chosen rows on another test command instead
    trial = os.environ.get("HDFE_MUTANT_TEST")
    if trial:
        plans = {row["id"]: [trial] for row in chosen}
    jobs = max(1, int(os.environ.get("HDFE_MUTANT_JOBS", len(os.sched_getaffinity(0)))))

    # top-level rows take longest, then rows expected to run their whole test
    def rank(row):
        expected_long = row["id"] in waived or row["id"] in known or row["id"] in proven
        return (not top_level(plans[row["id"]]), not expected_long)

    def weight(row):
        return min(jobs, TOP_WEIGHT) if top_level(plans[row["id"]]) else 1

    # the leader of a group is its first row in this order, and it runs before the rest
    waiting = sorted(chosen, key=rank)
    group = {row["id"]: plans[row["id"]][0] for row in chosen}
    leaders = {}
    for row in waiting:
        leaders.setdefault(group[row["id"]], row["id"])
    waiting.sort(key=lambda row: leaders[group[row["id"]]] != row["id"])

    slots = Slots(jobs)
    results = {}
    threads = []
    cache_stats("--zero-stats")
    stage_start = time.monotonic()

    def work(row, leader):
        try:
            results[row["id"]] = run(row, plans[row["id"]], tree, files)
        except Exception as error:  # a runner fault must not pass as a result
            results[row["id"]] = dict(status="runner error", check=str(error), test="", seconds=0.0,
                                      cpu=0.0)
        finally:
            slots.give(weight(row), group[row["id"]] if leader else None)
        result = results[row["id"]]
        print(f"  {row['id']} {result['status']} after {result['seconds']:.0f} s", flush=True)

    while waiting:
        row = slots.take(waiting, group, weight)
        leader = leaders[group[row["id"]]] == row["id"]
        if leader:
            slots.lead(group[row["id"]])
        thread = threading.Thread(target=work, args=(row, leader))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()
    stage_seconds = time.monotonic() - stage_start

    failures = 0
    killed = 0
    table = ["id\tunit\tstatus\tseconds\tcpu\ttest\tcheck"]
    for row in chosen:
        result = results[row["id"]]
        status = result["status"]
        note = ""
        if status == "killed":
            killed += 1
        elif status == "survived" and row["id"] in proven:
            note = " (proved equivalent)"
        elif status in ("survived", "crash") and row["id"] in waived:
            note = " (waived)"
        elif status == "survived" and row["id"] in known:
            note = " (known issue)"
        else:
            failures += 1
        test = result["test"].split()[0] if result["test"] else ""
        line = (f"{row['id']}\t{row['unit']}\t{status}{note}\t{result['seconds']:.0f}\t"
                f"{result['cpu']:.0f}\t{pathlib.Path(test).name}\t{result['check']}")
        table.append(line)
    print("\n".join(table))
    (WORK / "results.tsv").write_text("\n".join(table) + "\n")
    cpu = sum(result["cpu"] for result in results.values())
    print(f"mutants: {killed} killed, {failures} failed, {stage_seconds:.0f} s with {jobs} jobs, "
          f"{cpu:.0f} CPU seconds")
    counts = cache_stats("--print-stats")
    if counts is not None:
        hits = counts.get("direct_cache_hit", 0) + counts.get("preprocessed_cache_hit", 0)
        misses = counts.get("cache_miss", 0)
        print(f"compiler cache: {hits} hits, {misses} misses of {hits + misses} C++ compiles in {CACHE}")
    elif shutil.which("ccache") is None:
        print("compiler cache: ccache is not installed, so every copy compiled without it")
    else:
        print("compiler cache: ccache gave no counts")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
