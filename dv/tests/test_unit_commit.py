import os
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / os.environ.get("HDFE_COMMIT_BUILD", "build/regs/commit")
BINARY = BUILD / "obj" / "Vtb_commit_engine"
SEEDS = [1, 2, 3, 4, 5, 6, 7, 8]

SOURCES = [
    ROOT / "rtl" / "hdfe_commit_engine.v",
    ROOT / "rtl" / "check" / "hdfe_commit_check.sv",
    ROOT / "dv" / "unit" / "commit" / "tb_commit_engine.sv",
]


@pytest.fixture(scope="module")
def simulator():
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not on PATH, the commit engine test cannot run")
    BUILD.mkdir(parents=True, exist_ok=True)
    command = [
        "verilator",
        "--binary",
        "--timing",
        "--assert",
        "--timescale", "1ns/1ps",
        "--x-initial", "unique",
        "--x-assign", "unique",
        "-I" + str(ROOT / "rtl" / "include"),
        "--top-module", "tb_commit_engine",
        "-Mdir", str(BUILD / "obj"),
        "-j", "4",
        "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0",
        "-o", BINARY.name,
    ] + [str(source) for source in SOURCES]
    result = subprocess.run(command, cwd=BUILD, capture_output=True, text=True)
    (BUILD / "build.log").write_text(result.stdout + result.stderr)
    assert result.returncode == 0, "verilator build failed, see %s" % (BUILD / "build.log")
    return BINARY


@pytest.mark.parametrize("seed", SEEDS)
def test_commit_engine(simulator, seed):
    command = [
        str(simulator),
        "+verilator+rand+reset+2",
        "+verilator+seed+%d" % seed,
        "+seed=%d" % seed,
    ]
    result = subprocess.run(command, cwd=BUILD, capture_output=True, text=True, timeout=600)
    log = result.stdout + result.stderr
    (BUILD / ("seed_%d.log" % seed)).write_text(log)
    passed = "TEST PASSED" in log and "TEST FAILED" not in log and result.returncode == 0
    print("seed %d: %s" % (seed, "PASS" if passed else "FAIL"))
    assert passed, log[-3000:]
