from pathlib import Path

import pytest

import unit_bench as ub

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
    num_ant = request.param
    options = ub.QUIET + [f"-DTB_NUM_ANT={num_ant}"]
    return num_ant, ub.build(BUILD / f"obj_ant{num_ant}", "tb_obs", RTL, options)


@pytest.mark.parametrize("seed", SEEDS, ids=[f"seed{s}" for s in SEEDS])
def test_obs(simulator, seed):
    num_ant, binary = simulator
    directory = BUILD / f"run_ant{num_ant}_seed{seed}"
    code, log = ub.run(binary, directory, [f"+SEED={seed}"], seed)
    ub.expect_pass(code, log, PASS_LINE, forbidden=("Assertion failed",))


def test_obs_tap_idle(simulator):
    num_ant, binary = simulator
    directory = BUILD / f"run_ant{num_ant}_tap_idle"
    code, log = ub.run(binary, directory, ["+SEED=1", "+TAP_IDLE"], 1)
    ub.expect_pass(code, log, PASS_LINE, forbidden=("Assertion failed",))


def test_obs_single_edge(simulator):
    num_ant, binary = simulator
    directory = BUILD / f"run_ant{num_ant}_single_edge"
    code, log = ub.run(binary, directory, ["+SEED=1", "+SINGLE_EDGE"], 1)
    ub.expect_pass(code, log, PASS_LINE, forbidden=("Assertion failed",))
