import os
import shutil
import subprocess
from pathlib import Path

import pytest

import hdfe_sim

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / os.environ.get("HDFE_ALIGN_WINDOW_BUILD", "build/unit/align_window")
BINARY = BUILD / "obj" / "Vtb_align_window"

SOURCES = [
    ROOT / "rtl" / "hdfe_align_window.v",
    ROOT / "dv" / "unit" / "align_window" / "tb_align_window.sv",
]


@pytest.fixture(scope="module")
def simulator():
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not on PATH, the alignment window test cannot run")
    BUILD.mkdir(parents=True, exist_ok=True)
    command = [
        "verilator",
        "--binary",
        "--timing",
        "--assert",
        "--timescale", "1ns/1ps",
        "--x-initial", "unique",
        "--x-assign", "unique",
        "-Wno-fatal",
        "-I" + str(ROOT / "rtl" / "include"),
        "--top-module", "tb_align_window",
        "-Mdir", str(BUILD / "obj"),
        "-j", "2",
        "-o", BINARY.name,
    ] + [str(source) for source in SOURCES] + hdfe_sim.coverage_flags()
    result = subprocess.run(command, cwd=BUILD, capture_output=True, text=True)
    (BUILD / "build.log").write_text(result.stdout + result.stderr)
    assert result.returncode == 0, "verilator build failed, see %s" % (BUILD / "build.log")
    return BINARY


@pytest.mark.parametrize("seed", [1, 2])
def test_align_window(simulator, seed):
    command = [str(simulator), "+verilator+rand+reset+2", "+verilator+seed+%d" % seed]
    command += hdfe_sim.coverage_plusargs("unit_align_window")
    result = subprocess.run(command, cwd=BUILD, capture_output=True, text=True, timeout=120)
    log = result.stdout + result.stderr
    (BUILD / ("seed_%d.log" % seed)).write_text(log)
    passed = "TEST PASSED" in log and "TEST FAILED" not in log and result.returncode == 0
    assert passed, log[-3000:]
