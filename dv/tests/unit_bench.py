"""Build and run of the unit testbenches."""

import fcntl
import hashlib
import os
import shutil
import subprocess
from pathlib import Path

import pytest

import hdfe_sim

ROOT = Path(__file__).resolve().parents[2]
INCLUDE = ROOT / "rtl" / "include"

# the unit benches compile with these, and each test adds its own warnings,
# parameters and optimization
JOBS = min(2, len(os.sched_getaffinity(0)))
VERILATOR = ["verilator", "--binary", "--timing", "--assert",
             "--x-initial", "unique", "--x-assign", "unique", "-j", str(JOBS)]
QUIET = ["-Wno-fatal", "-Wno-lint", "-Wno-style"]
# Model code at -O1 and run-once code at -O0, as in the top build. The levels
# go to make, because a level given with -CFLAGS follows the make levels on
# the compile line and so applies to every file.
FAST = ["-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"]
TAIL = 4000
COVER_CHECK = "rtl/check/hdfe_cover_check.sv"

# coverage name of every bench binary, from the folder of its testbench under dv/unit
BENCH_NAMES = {}


def coverage_plusargs(name):
    return hdfe_sim.coverage_plusargs(name)


def bench_name(sources):
    for source in sources:
        parts = Path(source).parts
        if parts[:2] == ("dv", "unit") and len(parts) > 3:
            return f"unit_{parts[2]}"
    return None


def require(sources, what):
    if shutil.which("verilator") is None:
        pytest.fail(f"verilator is not on PATH, so {what} cannot run")
    for source in sources:
        if not (ROOT / source).exists():
            pytest.fail(f"{source} is missing, so {what} cannot run")


def digest(command, sources):
    value = hashlib.sha256(" ".join(command).encode())
    value.update(hdfe_sim.coverage_digest())
    for source in sources:
        value.update((ROOT / source).read_bytes())
    for path in sorted(INCLUDE.glob("*.vh")):
        value.update(path.read_bytes())
    return value.hexdigest()


def build(obj, top, sources, options=(), what=None):
    """Binary of a unit bench, built into obj unless it is current.

    The build holds a lock beside obj, so tests on several workers wait for
    one build instead of writing the same folder at once.
    """
    require(sources, what or f"the {top} bench")
    sources = list(sources)
    # the cover points bind into the units, so every bench that has checkers takes them too
    if any(Path(source).parts[:2] == ("rtl", "check") for source in sources) and (ROOT / COVER_CHECK).exists():
        sources.append(COVER_CHECK)
    # a bench that names no levels takes FAST, because Verilator's -Os compiles slower than -O1
    options = list(options)
    if not any(option in ("-CFLAGS", "-MAKEFLAGS") for option in options):
        options += FAST
    obj = Path(obj)
    binary = obj / top
    command = VERILATOR + [f"-I{hdfe_sim.source_name(INCLUDE)}", "--top-module", top, "--Mdir", str(obj.resolve()),
                           "-o", top]
    command += hdfe_sim.coverage_flags() + list(options) + [hdfe_sim.source_name(ROOT / source) for source in sources]
    stamp = Path(f"{obj}.stamp")
    wanted = digest(command, sources)
    obj.parent.mkdir(parents=True, exist_ok=True)
    with open(f"{obj}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if binary.exists() and stamp.exists() and stamp.read_text() == wanted:
            BENCH_NAMES[str(binary)] = bench_name(sources)
            return binary
        stamp.unlink(missing_ok=True)
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        obj.mkdir(parents=True, exist_ok=True)
        (obj / "build.log").write_text(result.stdout + result.stderr)
        if result.returncode != 0 or not binary.exists():
            pytest.fail(f"verilator build failed, see {obj / 'build.log'}\n" + result.stderr[-TAIL:])
        stamp.write_text(wanted)
    BENCH_NAMES[str(binary)] = bench_name(sources)
    return binary


def run(binary, directory, plusargs, seed, timeout=600, log="run.log"):
    """Exit code and output of one bench run from random register contents, also kept in the folder."""
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    command = [str(binary), *plusargs, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    name = BENCH_NAMES.get(str(binary))
    if name is not None:
        command += hdfe_sim.coverage_plusargs(name)
    result = subprocess.run(command, cwd=directory, capture_output=True, text=True, timeout=timeout)
    text = result.stdout + result.stderr
    (directory / log).write_text(text)
    return result.returncode, text


def expect_pass(code, text, pass_line, forbidden=()):
    assert code == 0, text[-TAIL:]
    for line in forbidden:
        assert line not in text, text[-TAIL:]
    assert pass_line in text, text[-TAIL:]
