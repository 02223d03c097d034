from pathlib import Path

import pytest

import unit_bench as ub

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
    options = ub.FAST + [f"-G{key}={value}" for key, value in BUILDS[name].items()]
    return ub.build(BUILD / f"window_{name}" / "obj", "tb_axi_window", SOURCES, options)


@pytest.fixture(scope="module")
def window_sim(hdfe_build):
    return build(hdfe_build)


@pytest.mark.parametrize("seed", SEEDS)
def test_window(window_sim, hdfe_build, seed):
    code, text = ub.run(window_sim, window_sim.parent, [f"+seed={seed}"], seed, timeout=1200, log=f"seed{seed}.log")
    log = window_sim.parent / f"seed{seed}.log"
    assert code == 0, f"{hdfe_build} seed {seed} exited {code}, see {log}"
    assert PASS_LINE in text.splitlines(), f"{hdfe_build} seed {seed} did not pass, see {log}"
