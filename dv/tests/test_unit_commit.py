import os
from pathlib import Path

import pytest

import unit_bench as ub

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / os.environ.get("HDFE_COMMIT_BUILD", "build/regs/commit")
SEEDS = [1, 2, 3, 4, 5, 6, 7, 8]

SOURCES = [
    "rtl/hdfe_commit_engine.v",
    "rtl/check/hdfe_commit_check.sv",
    "dv/unit/commit/tb_commit_engine.sv",
]


@pytest.fixture(scope="module")
def simulator():
    # the bench runs about ten seconds in all, less than -O1 costs to compile
    options = ["--timescale", "1ns/1ps", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]
    return ub.build(BUILD / "obj", "tb_commit_engine", SOURCES, options, what="the commit engine test")


@pytest.mark.parametrize("seed", SEEDS)
def test_commit_engine(simulator, seed):
    code, log = ub.run(simulator, BUILD, [f"+seed={seed}"], seed, log=f"seed_{seed}.log")
    passed = "TEST PASSED" in log and "TEST FAILED" not in log and code == 0
    print("seed %d: %s" % (seed, "PASS" if passed else "FAIL"))
    assert passed, log[-3000:]
