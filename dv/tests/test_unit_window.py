import fcntl
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "bus"

SOURCES = [
    "rtl/hdfe_ram_1r1w.v",
    "rtl/hdfe_axi_window_decode.v",
    "rtl/hdfe_axi_window_rd.v",
    "rtl/hdfe_axi_window_slots.v",
    "rtl/hdfe_axi_window_wr.v",
    "rtl/hdfe_axi_window_arb.v",
    "rtl/hdfe_axi_window.v",
    "rtl/check/hdfe_axi_check.sv",
    "dv/unit/window/tb_axi_window.sv",
]

BUILDS = {
    "large": {"NUM_ANT": 4, "NUM_LUT": 12, "ID_W": 4},
    "small": {"NUM_ANT": 2, "NUM_LUT": 8, "ID_W": 4},
}

SEEDS = [1, 2, 3]

PASS_LINE = "tb_axi_window: PASS"


def build(name):
    out = BUILD / f"window_{name}"
    out.mkdir(parents=True, exist_ok=True)
    params = [f"-G{key}={value}" for key, value in BUILDS[name].items()]
    cmd = [
        "verilator",
        "--binary",
        "--timing",
        "--assert",
        "--x-initial",
        "unique",
        "--x-assign",
        "unique",
        "--build-jobs",
        "8",
        "-CFLAGS",
        "-O1",
        f"-I{ROOT / 'rtl' / 'include'}",
        "--top-module",
        "tb_axi_window",
        "--Mdir",
        str(out / "obj"),
        "-o",
        str(out / "sim"),
        *params,
        *[str(ROOT / source) for source in SOURCES],
    ]
    with open(out / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        result = subprocess.run(cmd, cwd=out, capture_output=True, text=True)
    (out / "build.log").write_text(result.stdout + result.stderr)
    assert result.returncode == 0, result.stdout[-4000:] + result.stderr[-4000:]
    return out / "sim"


@pytest.fixture(scope="module")
def window_sim(hdfe_build):
    return build(hdfe_build)


@pytest.mark.parametrize("seed", SEEDS)
def test_window(window_sim, hdfe_build, seed):
    cmd = [
        str(window_sim),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        f"+seed={seed}",
    ]
    result = subprocess.run(cmd, cwd=window_sim.parent, capture_output=True, text=True, timeout=1200)
    log = window_sim.parent / f"seed{seed}.log"
    log.write_text(result.stdout + result.stderr)
    assert result.returncode == 0, f"{hdfe_build} seed {seed} exited {result.returncode}, see {log}"
    assert PASS_LINE in result.stdout.splitlines(), f"{hdfe_build} seed {seed} did not pass, see {log}"
