"""Directed commits, flips and bank ownership on the transmit path."""

import numpy as np

import dirlib_bench as db
from dirlib_bench import random_beats, running_fields, standard_memories, start
import hdfe_model as hm
import hdfe_model_regs as regs

BUSY = db.STATUS_BUSY
FLIGHT = db.STATUS_FLIGHT


def hammer(bench, ant, rng, bursts):
    """Back-to-back refused bursts over both LUT banks and all four pulse banks."""
    for index in range(bursts):
        table = index % bench.num_lut
        stage, bank = index % 2, (index // 2) % 2
        tap = 64 * (index % 4)
        bench.axi_write(regs.lut_addr(ant, 0, table), random_beats(rng, db.LUT_BEATS), "SLVERR")
        bench.axi_write(regs.lut_addr(ant, 1, table), random_beats(rng, db.LUT_BEATS), "SLVERR")
        bench.axi_write(regs.pulse_addr(ant, stage, bank, tap), random_beats(rng, 16), "SLVERR")


def single_refusals(bench, ant, rng):
    for bank in range(2):
        bench.axi_write(regs.lut_addr(ant, bank, bench.num_lut - 1, 60), random_beats(rng, 1), "SLVERR")
    for stage in range(2):
        for bank in range(2):
            bench.axi_write(regs.pulse_addr(ant, stage, bank, 252), random_beats(rng, 1), "SLVERR")


def flight_under_fire(bench, ant, rng, chunk=64):
    """Streams one token from landing to exit with the window under write load.

    The source is stepped in chunks so that the bursts never outrun the
    flight, and it is held one sample before the exit for a last round.
    """
    landing = bench.ants[ant].count
    bench.step(ant, 1)
    left = bench.latency - 1
    while left > 0:
        count = min(chunk, left)
        bench.step(ant, count, wait=False)
        hammer(bench, ant, rng, 1 + count // 24)
        bench.wait(ant)
        left -= count
    bench.drain(ant)
    bench.check_status(ant, FLIGHT, FLIGHT)
    single_refusals(bench, ant, rng)
    bench.step(ant, 1)
    bench.drain(ant)
    bench.check_status(ant, 0, BUSY)
    return landing


def test_dir_bank_writes_refused_in_flight(sim):
    bench = db.Bench(sim, "dr1", num_samples=5000, seed=11)
    ant = bench.num_ant - 1
    rng = np.random.default_rng(11)
    memories = standard_memories(bench.num_lut)
    start(bench, ant, memories)

    # flip with a trim change
    bench.shadow(ant, trim=regs.trim_word(0x3800, 0x0400))
    bench.request(ant, flip=True)
    flip_at = flight_under_fire(bench, ant, rng)
    bench.check_bank(ant)
    bench.check_epoch(ant)

    # contents after the flight, then the inactive banks open again
    lut_files = [bench.axi_read(regs.lut_addr(ant, bank, 0), 16 * bench.num_lut, f"lut{bank}_flip") for bank in range(2)]
    pulse_files = [bench.axi_read(regs.pulse_addr(ant, stage, 1), db.PULSE_BEATS, f"pulse{stage}_flip") for stage in range(2)]
    fresh = random_beats(rng, 1)
    bench.axi_write(regs.lut_addr(ant, 1, 0, 60), fresh, "OKAY")
    bench.axi_write(regs.pulse_addr(ant, 0, 1, 252), fresh, "OKAY")
    bench.axi_write(regs.lut_addr(ant, 1, 0, 60), bench.lut_beats(ant, 1)[15:16], "OKAY")
    bench.axi_write(regs.pulse_addr(ant, 0, 1, 252), bench.pulse_beats(ant, 0, 1)[63:64], "OKAY")

    # token only
    bench.step(ant, 200)
    bench.shadow(ant, clip_ceil=0x5000)
    bench.request(ant)
    token_at = flight_under_fire(bench, ant, rng)
    bench.check_bank(ant)
    bench.check_epoch(ant)
    lut_files += [bench.axi_read(regs.lut_addr(ant, bank, 0), 16 * bench.num_lut, f"lut{bank}_token") for bank in range(2)]
    pulse_files += [bench.axi_read(regs.pulse_addr(ant, stage, 1), db.PULSE_BEATS, f"pulse{stage}_token") for stage in range(2)]
    bench.step(ant, 300)
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    problems = []
    for path, bank in zip(lut_files, (0, 1, 0, 1)):
        if bench.read_beats(path) != bench.lut_beats(ant, bank):
            problems.append(f"LUT bank {bank} changed by refused writes ({path.name})")
    for path, stage in zip(pulse_files, (0, 1, 0, 1)):
        if bench.read_beats(path) != bench.pulse_beats(ant, stage, 1):
            problems.append(f"pulse bank 1 of stage {stage + 1} changed by refused writes ({path.name})")
    problems.append(bench.compare(ant))
    assert not "".join(problems), f"flip at sample {flip_at}, token at {token_at}\n" + "\n".join(p for p in problems if p)


def test_dir_trim_commit_keeps_flipped_bank(sim):
    bench = db.Bench(sim, "dr6", num_samples=4000, seed=12)
    ant = bench.num_ant - 1
    memories = standard_memories(bench.num_lut)
    start(bench, ant, memories)

    # flip onto bank 0, then a commit that changes only the trim
    bench.shadow(ant, trim=regs.trim_word(0x3C00, -0x0200))
    bench.request(ant, flip=True)
    bench.check_status(ant, 0x1 | (1 << 6) | (1 << 4), 0x1 | (1 << 6) | (1 << 4))
    bench.step(ant, 1)
    bench.check_status(ant, FLIGHT | (1 << 6), FLIGHT | (1 << 6) | 0x1)
    bench.check_bank(ant)
    bench.step(ant, bench.latency + 8)
    bench.wait_idle(ant)
    bench.step(ant, 150)

    bench.shadow(ant, trim=regs.trim_word(0x4400, 0x0300))
    bench.request(ant)
    bench.check_status(ant, 0x1, 0x1 | (1 << 6))
    bench.step(ant, 1)
    bench.check_bank(ant)
    bench.step(ant, bench.latency + 8)
    bench.wait_idle(ant)
    bench.check_bank(ant)
    bench.check_epoch(ant)
    bench.step(ant, 300)
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    assert bench.ants[ant].bank == 0
    problem = bench.compare(ant)
    assert not problem, problem


def test_dir_pulse_swap_in_flight(sim):
    bench = db.Bench(sim, "pswap", num_samples=5000, rms=0.25, seed=13)
    ant = bench.num_ant - 1
    memories = standard_memories(bench.num_lut)
    start(bench, ant, memories)

    # swap both stages onto bank 1 while their generators are busy, and back
    bench.step(ant, 400)
    swap = {name: value for name, value in running_fields(bank=1).items() if name.endswith("_ctrl")}
    bench.commit(ant, **swap)
    bench.step(ant, 200)
    back = {name: value for name, value in running_fields(bank=0).items() if name.endswith("_ctrl")}
    bench.commit(ant, **back)
    bench.step(ant, 300)
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    expected, results = bench.model(ant)
    stage = results[0][1].cfr[0]
    swaps = [commit.index for commit in bench.commits_of(ant)[0][-2:]]
    across = [peak for peak in stage.peaks if swaps[0] - 128 <= peak.index < swaps[0]]
    assert across, "no stage 1 pulse spans the swap, the stimulus does not exercise it"
    assert all(peak.bank == 0 for peak in across)
    problem = bench.compare(ant, expected)
    assert not problem, problem


def test_dir_lut_flip_pair_boundary(sim):
    bench = db.Bench(sim, "flippair", num_samples=5000, seed=14)
    ant = bench.num_ant - 1
    memories = standard_memories(bench.num_lut)
    start(bench, ant, memories)

    # flips requested at an odd and at an even input position
    flips = []
    for parity in (1, 0):
        if bench.ants[ant].count % 2 != parity:
            bench.step(ant, 1)
        flips.append(bench.ants[ant].count)
        bench.commit(ant, flip=True)
        bench.step(ant, 101)
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    commits = bench.commits_of(ant)
    landed = [commit.index for commit in commits[0] if commit.flip][-2:]
    assert landed == flips, f"flips landed on samples {landed}, requested for {flips}"
    expected, _ = bench.model(ant, commits)
    seen = bench.result.dac_beats(ant)
    extra = len(seen) - len(expected)
    if 0 < extra <= 4:
        seen = seen[extra:]
    for index in flips:
        unflipped = [hm.Commit(c.index, c.group, c.flip and c.index != index) for c in commits[0]]
        other, _ = bench.model(ant, [unflipped])
        beat = index + bench.latency
        assert expected[beat - 1] == other[beat - 1]
        assert expected[beat] & 0xFFFFFFFF != other[beat] & 0xFFFFFFFF, "the two LUT sets agree on the flip pair"
        if len(seen) > beat:
            assert seen[beat - 1] == expected[beat - 1], f"pair before the flip at {index} is not from the old bank"
            assert seen[beat] == expected[beat], f"pair of the flip at {index} is not from the new bank"
    problem = bench.compare(ant, expected)
    assert not problem, problem


def mark_cycle(result, label):
    for event in result.events("mark"):
        if event.fields and event.fields[0] == label:
            return event.cycle, event.time
    raise AssertionError(f"mark {label} missing from the event log")


def test_dir_active_group_at_landing(sim):
    bench = db.Bench(sim, "active", num_samples=6000, seed=15, gap=10, backpressure=10)
    ant = bench.num_ant - 1
    reg = regs.active_reg(ant, regs.CLIP_CEIL)
    bench.step(ant, bench.latency + 8)
    bench.wait_idle(ant)

    # sample mode, first with the source held
    bench.shadow(ant, clip_ceil=0x7001)
    bench.request(ant, mode=regs.MODE_SAMPLE)
    for _ in range(3):
        bench.apb_r(reg, regs.DEFAULT_GROUP[regs.CLIP_CEIL])
    bench.step(ant, 1)
    bench.apb_r(reg, 0x7001)
    bench.step(ant, bench.latency + 8)
    bench.wait_idle(ant)

    # sample mode while streaming
    bench.shadow(ant, clip_ceil=0x7002)
    bench.step(ant, 600, wait=False)
    bench.request(ant, mode=regs.MODE_SAMPLE)
    bench.line(f"apb_poll 0x{reg:04x} 0x7002 0xffffffff 2000")
    bench.mark("sample")
    bench.wait(ant)
    bench.wait_idle(ant)

    # symbol mode, requested just after a start of symbol
    bench.shadow(ant, clip_ceil=0x7003)
    bench.step(ant, 600, wait=False)
    bench.request(ant, mode=regs.MODE_SYMBOL)
    bench.line(f"apb_poll 0x{reg:04x} 0x7003 0xffffffff 2000")
    bench.mark("symbol")
    bench.wait(ant)
    bench.wait_idle(ant)

    # tag mode: align on a known time count first
    bench.shadow(ant, clip_ceil=0x7004)
    bench.line("apb_poll 0x000c 0x00010000 0xfffff000 200000")
    tag = 0x10000 + 300
    bench.step(ant, 800, wait=False)
    bench.request(ant, mode=regs.MODE_TAG, tag=tag)
    bench.line(f"apb_poll 0x{reg:04x} 0x7004 0xffffffff 2000")
    bench.mark("tag")
    bench.wait(ant)
    bench.wait_idle(ant)
    bench.drain(ant)
    bench.apb_r(regs.ant_reg(ant, regs.ANT_EPOCH), 4)

    result = bench.run()
    assert result.passed, result.summary()
    accepted = result.accepted(ant)
    events = [event for event in result.events("apb_w") if int(event.fields[0], 16) == regs.ant_reg(ant, regs.ANT_COMMIT_CTRL)]
    requests = bench.ants[ant].requests
    problems = []
    for label, request, event in zip(("sample", "symbol", "tag"), requests[1:], events[1:]):
        index = db.mrun.landing_index(request, event, ant, bench.ants[ant].tuser, accepted)
        assert index is not None, f"{label} commit never landed"
        cycle, time = mark_cycle(result, label)
        landing_cycle = accepted[index][1] - (time - cycle)
        if request["mode"] == regs.MODE_TAG and accepted[index][1] < tag:
            problems.append(f"tag commit landed at time {accepted[index][1]:x} before the tag {tag:x}")
        # a poll read takes three cycles, so the new value must be
        # seen after the landing cycle and at most one read period later
        if not landing_cycle < cycle <= landing_cycle + 4:
            problems.append(f"{label}: landed in cycle {landing_cycle}, active group seen new in cycle {cycle}")
    assert not problems, "\n".join(problems)
