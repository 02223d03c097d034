import fcntl
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "adapt"

# the alignment, accumulator and solver are behavioral stand-ins from adapt_models.sv
SOURCES = [
    "rtl/hdfe_ram_sp.v",
    "rtl/hdfe_ram_1r1w.v",
    "rtl/hdfe_obs_capbuf.v",
    "rtl/hdfe_obs_capture.v",
    "rtl/hdfe_adapt_regs.v",
    "rtl/hdfe_fp_mul.v",
    "rtl/hdfe_adapt_ctrl_ant.v",
    "rtl/hdfe_adapt_ctrl.v",
    "rtl/hdfe_adapt_ctrl_mem.v",
    "rtl/hdfe_adapt_mat.v",
    "rtl/hdfe_adapt_engine.v",
    "rtl/check/hdfe_adapt_check.sv",
    "dv/unit/adapt/adapt_models.sv",
    "dv/unit/adapt/tb_adapt.sv",
]

BUILDS = {
    "large": {"NUM_ANT": 4, "NUM_LUT": 12, "NUM_COEF": 40, "NUM_LANES": 64},
    "small": {"NUM_ANT": 2, "NUM_LUT": 8, "NUM_COEF": 24, "NUM_LANES": 32},
}

# the iteration testbench runs the controller against real commit engines
ITER_SOURCES = [
    "rtl/hdfe_commit_engine.v",
    "rtl/hdfe_fp_mul.v",
    "rtl/hdfe_adapt_ctrl_ant.v",
    "rtl/hdfe_adapt_ctrl.v",
    "rtl/check/hdfe_adapt_check.sv",
    "rtl/check/hdfe_commit_check.sv",
    "dv/unit/adapt/tb_adapt_iter.sv",
]

SEEDS = [1, 2, 3, 4]

PASS_LINE = "tb_adapt: PASS"


def build(name, top="tb_adapt", sources=SOURCES, params=None):
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not on PATH")
    out = BUILD / f"{top}_{name}"
    out.mkdir(parents=True, exist_ok=True)
    params = [f"-G{key}={value}" for key, value in (params or BUILDS[name]).items()]
    cmd = [
        "verilator",
        "--binary",
        "--timing",
        "--assert",
        "--timescale",
        "1ns/1ps",
        "--x-initial",
        "unique",
        "--x-assign",
        "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--build-jobs",
        "2",
        "-CFLAGS",
        "-O1",
        f"-I{ROOT / 'rtl' / 'include'}",
        "--top-module",
        top,
        "--Mdir",
        str(out / "obj"),
        "-o",
        str(out / "sim"),
        *params,
        *[str(ROOT / source) for source in sources],
    ]
    with open(out / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        result = subprocess.run(cmd, cwd=out, capture_output=True, text=True)
    (out / "build.log").write_text(result.stdout + result.stderr)
    assert result.returncode == 0, result.stdout[-4000:] + result.stderr[-4000:]
    return out / "sim"


@pytest.fixture(scope="module")
def adapt_sim(hdfe_build):
    return build(hdfe_build)


@pytest.mark.parametrize("seed", SEEDS)
def test_adapt_unit(adapt_sim, seed):
    cmd = [
        str(adapt_sim),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        f"+seed={seed}",
        "+RUNS=80",
        "+ALIGN_FAIL_PCT=15",
        f"+REFUSE_PCT={20 * seed}",
    ]
    result = subprocess.run(cmd, cwd=adapt_sim.parent, capture_output=True, text=True, timeout=600)
    log = result.stdout + result.stderr
    (adapt_sim.parent / f"seed{seed}.log").write_text(log)
    assert result.returncode == 0, log[-4000:]
    assert PASS_LINE in log, log[-4000:]


@pytest.fixture(scope="module")
def iter_sim(hdfe_build):
    params = {"NUM_ANT": BUILDS[hdfe_build]["NUM_ANT"]}
    return build(hdfe_build, "tb_adapt_iter", ITER_SOURCES, params)


@pytest.mark.parametrize("seed", SEEDS)
def test_adapt_iteration(iter_sim, seed):
    cmd = [
        str(iter_sim),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        f"+seed={seed}",
        "+STEPS=400",
    ]
    result = subprocess.run(cmd, cwd=iter_sim.parent, capture_output=True, text=True, timeout=600)
    log = result.stdout + result.stderr
    (iter_sim.parent / f"seed{seed}.log").write_text(log)
    assert result.returncode == 0, log[-4000:]
    assert "tb_adapt_iter: PASS" in log, log[-4000:]
