import os
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "prot" / "obs"

RTL = [
    "rtl/hdfe_obs_tdd.v",
    "rtl/hdfe_obs_sched.v",
    "rtl/hdfe_obs_capbuf.v",
    "rtl/hdfe_obs_capture.v",
    "rtl/hdfe_ram_sp.v",
    "rtl/check/hdfe_obs_check.sv",
    "dv/unit/obs/tb_obs.sv",
]

PASS_LINE = "TB_OBS PASS"
SEEDS = [1, 7, 42]


@pytest.fixture(scope="module", params=[4, 2], ids=["large", "small"])
def simulator(request):
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not on PATH")
    num_ant = request.param
    # each xdist worker builds its own copy
    worker = os.environ.get("PYTEST_XDIST_WORKER", "main")
    obj = BUILD / f"obj_ant{num_ant}_{worker}"
    BUILD.mkdir(parents=True, exist_ok=True)
    command = [
        "verilator", "--binary", "--timing", "--assert",
        "--x-initial", "unique", "--x-assign", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        f"-I{ROOT / 'rtl' / 'include'}",
        f"-DTB_NUM_ANT={num_ant}",
        "--top-module", "tb_obs",
        "-Mdir", str(obj),
        "-o", "tb_obs",
        "-j", "2", "--build-jobs", "2",
    ] + [str(ROOT / path) for path in RTL]
    result = subprocess.run(command, cwd=BUILD, capture_output=True, text=True)
    assert result.returncode == 0, result.stdout[-4000:] + result.stderr[-4000:]
    return num_ant, obj / "tb_obs"


@pytest.mark.parametrize("seed", SEEDS, ids=[f"seed{s}" for s in SEEDS])
def test_obs(simulator, seed):
    num_ant, binary = simulator
    directory = BUILD / f"run_ant{num_ant}_seed{seed}"
    directory.mkdir(parents=True, exist_ok=True)
    command = [
        str(binary),
        f"+SEED={seed}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
    ]
    result = subprocess.run(command, cwd=directory, capture_output=True, text=True, timeout=600)
    log = result.stdout + result.stderr
    (directory / "run.log").write_text(log)
    assert result.returncode == 0, log[-4000:]
    assert "Assertion failed" not in log, log[-4000:]
    assert PASS_LINE in log, log[-4000:]
