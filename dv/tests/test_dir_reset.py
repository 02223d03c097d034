"""Directed path soft resets around commits on the transmit path."""

import numpy as np
import pytest

import dirlib_bench as db
import hdfe_model_regs as regs
from dirlib_bench import random_beats, standard_memories, start

BUSY = db.STATUS_BUSY
FLIGHT = db.STATUS_FLIGHT
PHASES = ("pending", "landed", "midpath", "exit")


def neighbour_start(bench, count):
    """Antenna 0 runs unmuted through the whole test on its own commit."""
    bench.shadow(0, out_ctrl=0, trim=regs.trim_word(0x3000, 0x1000))
    bench.request(0)
    bench.step(0, count, wait=False)


def neighbour_finish(bench):
    bench.wait(0)
    bench.drain(0)
    bench.check_epoch(0)
    bench.check_status(0, 0, BUSY)


def check_group(bench, ant):
    for word in (regs.TRIM, regs.OUT_CTRL, regs.CLIP_CEIL):
        bench.check_active(ant, word)


@pytest.mark.parametrize("phase", PHASES)
def test_dir_reset_during_commit(sim, phase):
    bench = db.Bench(sim, f"dr4_{phase}", num_samples=6000, seed=21 + PHASES.index(phase))
    ant = bench.num_ant - 1
    rng = np.random.default_rng(21)
    memories = standard_memories(bench.num_lut)
    neighbour_start(bench, 5200)
    start(bench, ant, memories)

    # the commit caught by the reset carries a flip and new settings
    bench.shadow(ant, trim=regs.trim_word(0x3A00, -0x0800), clip_ceil=0x6000)
    bench.request(ant, flip=True)
    if phase != "pending":
        bench.step(ant, {"landed": 1, "midpath": 220, "exit": bench.latency}[phase])
    bench.drain(ant)
    expect_busy = 0x1 if phase == "pending" else FLIGHT
    bench.check_status(ant, expect_busy, BUSY)
    bench.soft_reset(ant)

    # held in reset: commit dropped, group and bank as they were, banks closed
    bench.check_status(ant, 0, BUSY)
    bench.check_epoch(ant)
    bench.check_bank(ant)
    check_group(bench, ant)
    inactive = bench.ants[ant].bank ^ 1
    bench.axi_write(regs.lut_addr(ant, inactive, 0), random_beats(rng, 1), "SLVERR")
    bench.axi_write(regs.pulse_addr(ant, 0, 1), random_beats(rng, 1), "SLVERR")
    bench.shadow(ant, trim=regs.trim_word(0x4200, 0x0200), out_ramp=48)

    # release, then a commit and a bus write straight away
    bench.release(ant)
    bench.request(ant)
    lut_new = db.lut_set(bench.num_lut, 30, 0.1)
    bench.load_lut_bank(ant, inactive, lut_new)
    bench.check_status(ant, 0x1, BUSY)
    bench.step(ant, 1)
    bench.check_status(ant, FLIGHT, BUSY)
    bench.step(ant, bench.latency + 8)
    bench.wait_idle(ant)
    bench.check_epoch(ant)
    check_group(bench, ant)
    bench.check_bank(ant)

    # a later commit unmutes the path
    bench.commit(ant, out_ctrl=0)
    bench.step(ant, 300)
    bench.drain(ant)
    bench.check_epoch(ant)
    neighbour_finish(bench)

    result = bench.run()
    assert result.passed, result.summary()
    segments = bench.commits_of(ant)
    assert segments[1] and segments[1][0].index == 0, f"commit after release landed at {segments[1]}"
    problems = [bench.compare(ant), bench.compare(0)]
    assert not "".join(problems), "\n".join(p for p in problems if p)


def test_dir_reset_leaves_muted(sim):
    bench = db.Bench(sim, "dr11", num_samples=6000, seed=25)
    ant = bench.num_ant - 1
    memories = standard_memories(bench.num_lut)
    start(bench, ant, memories)
    bench.step(ant, 600)
    bench.drain(ant)
    reset_at = bench.ants[ant].count

    # reset an unmuted path that carries signal
    bench.soft_reset(ant)
    bench.release(ant)
    bench.step(ant, bench.latency + 400)
    bench.drain(ant)
    bench.wait_idle(ant)

    # a commit that keeps the mute, then one that clears it
    bench.commit(ant, out_ctrl=1, trim=regs.trim_word(0x3E00, 0))
    bench.step(ant, 100)
    bench.shadow(ant, out_ctrl=0, out_ramp=100)
    unmute_at = bench.ants[ant].count
    bench.request(ant)
    bench.step(ant, bench.latency + 300)
    bench.drain(ant)
    bench.check_epoch(ant)

    result = bench.run()
    assert result.passed, result.summary()
    seen = result.dac_beats(ant)
    expected, _ = bench.model(ant)
    problem = bench.compare(ant, expected)

    # a few extra beats at the front are reported by the comparison above
    extra = len(seen) - len(expected)
    if 0 < extra <= 4:
        seen = seen[extra:]
    assert any(expected[reset_at - 200:reset_at]), "the path carried no signal before the reset"
    quiet = seen[reset_at:unmute_at + bench.latency]
    loud = [index + reset_at for index, beat in enumerate(quiet) if beat != 0]
    assert not loud, f"DAC output not zero after the reset, first at beat {loud[0]}: {seen[loud[0]]:016x}\n{problem}"
    ramp = expected[unmute_at + bench.latency:unmute_at + bench.latency + 50]
    assert any(ramp), "the model predicts no unmute ramp"
    assert not problem, problem
