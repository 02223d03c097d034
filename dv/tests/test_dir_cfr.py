"""Directed CFR threshold commits and generator overflow on the transmit path."""

import numpy as np

import dirlib_bench as db
import hdfe_model_regs as regs
from dirlib_bench import standard_memories

FLOOR_RMS = 0.03
OLD_THRESH = 0x2000
NEW_THRESH = 0x4000
BETWEEN = 0.37
OFFSETS = (0, 1, 2, 5, 12, 25, 40)


def quiet_samples(count, seed):
    rng = np.random.default_rng(seed)
    noise = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * (FLOOR_RMS / np.sqrt(2))
    return noise


def put_peak(samples, index, magnitude, rng):
    samples[index] = magnitude * np.exp(2j * np.pi * rng.random())


def to_words(samples):
    i_part = np.clip(np.round(samples.real * 32768), -32768, 32767).astype(np.int64)
    q_part = np.clip(np.round(samples.imag * 32768), -32768, 32767).astype(np.int64)
    return ((q_part & 0xFFFF) << 16) | (i_part & 0xFFFF)


def setup(bench, ant, samples, **fields):
    memories = standard_memories(bench.num_lut)
    bench.set_samples(ant, to_words(samples))
    bench.prepare(ant, memories["lut_a"], memories["lut_b"], memories["pulse_a"], memories["pulse_b"])
    bench.commit(ant, out_ctrl=0, out_ramp=1, **fields)
    bench.step(ant, 200)


def test_dir_threshold_commit_after_peak(sim):
    bench = db.Bench(sim, "dr10", num_samples=2, seed=31)
    ant = bench.num_ant - 1
    lead = 2 * (bench.latency + 8) + 200
    span = 200 + 2 * (bench.latency + 8) + 100
    total = lead + span * len(OFFSETS) + bench.latency + 100
    samples = quiet_samples(total, 31)
    rng = np.random.default_rng(32)

    # token positions are fixed by the stepping below, so the peaks go in first
    tokens = []
    position = lead
    for offset in OFFSETS:
        token = position + 200
        tokens.append(token)
        put_peak(samples, token - offset, BETWEEN, rng)
        put_peak(samples, token + 25, BETWEEN, rng)
        put_peak(samples, token + 60, 0.7, rng)
        position += span
    setup(bench, ant, samples, cfr1_thresh=OLD_THRESH, cfr1_ctrl=regs.cfr_ctrl(1, 0))
    assert bench.ants[ant].count == lead

    for token in tokens:
        bench.step(ant, token - bench.ants[ant].count)
        bench.commit(ant, cfr1_thresh=NEW_THRESH, cfr1_ctrl=regs.cfr_ctrl(1, 1))
        bench.commit(ant, cfr1_thresh=OLD_THRESH, cfr1_ctrl=regs.cfr_ctrl(1, 0))
    bench.step(ant, total - bench.ants[ant].count)
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    expected, results = bench.model(ant)
    peaks = {peak.index: peak for peak in results[0][1].cfr[0].peaks}
    landed = [commit.index for commit in bench.commits_of(ant)[0]]
    problems = []
    for offset, token in zip(OFFSETS, tokens):
        if token not in landed:
            problems.append(f"raise for offset {offset} did not land on sample {token}")
        before = peaks.get(token - offset)
        if offset == 0 and before is not None:
            problems.append("model cancels the peak on the token sample under the old threshold")
        if offset > 0 and (before is None or before.bank != 0):
            problems.append(f"model does not cancel the peak {offset} samples before the token on bank 0")
        if token + 25 in peaks:
            problems.append(f"model cancels the peak after the token at offset {offset}")
        if token + 60 not in peaks or peaks[token + 60].bank != 1:
            problems.append(f"model does not cancel the large peak after the token on bank 1 at offset {offset}")
    assert not problems, "stimulus does not exercise the case:\n" + "\n".join(problems)
    problem = bench.compare(ant, expected)
    assert not problem, problem


def test_dir_generator_overflow(sim):
    bench = db.Bench(sim, "cluster", num_samples=2, seed=33)
    ant = bench.num_ant - 1
    lead = 2 * (bench.latency + 8) + 200
    total = lead + 900 + bench.latency + 200
    samples = quiet_samples(total, 33)
    rng = np.random.default_rng(34)

    # twelve peaks three samples apart, then four more while all generators hold
    cluster = [lead + 300 + 3 * index for index in range(12)]
    cluster += [lead + 450 + 5 * index for index in range(4)]
    for index in cluster:
        put_peak(samples, index, rng.uniform(0.6, 0.95), rng)
    ceiling = 0x3800
    fields = {
        "cfr1_thresh": 0x2800,
        "cfr1_ctrl": regs.cfr_ctrl(1, 0),
        "cfr2_thresh": 0x2C00,
        "cfr2_ctrl": regs.cfr_ctrl(1, 0),
        "clip_ceil": ceiling,
    }
    setup(bench, ant, samples, **fields)
    bench.step(ant, total - bench.ants[ant].count)
    bench.drain(ant)

    # counter values come from the model of the planned run
    expected, results = bench.model(ant, commits=bench.planned_commits(ant))
    counts = results[0][0].counts
    assert counts["cfr1_miss"] > 0, "the cluster does not overflow the stage 1 generators in the model"
    assert counts["clip"] > 0, "the model clips nothing, the ceiling is not exercised"
    bench.apb_r(regs.ant_reg(ant, regs.ANT_CFR1_MISS), counts["cfr1_miss"])
    bench.apb_r(regs.ant_reg(ant, regs.ANT_CFR2_MISS), counts["cfr2_miss"])
    bench.apb_r(regs.ant_reg(ant, regs.ANT_CLIP_COUNT), counts["clip"])

    result = bench.run()
    assert result.passed, result.summary()
    commits = bench.commits_of(ant)
    assert [c.index for c in commits[0]] == [c.index for c in bench.planned_commits(ant)[0]]
    problems = []
    beats = np.asarray(result.dac_beats(ant), dtype=np.uint64)
    i_part, q_part = db.mrun.beat_samples(beats)
    over = np.nonzero(i_part * i_part + q_part * q_part > ceiling * ceiling)[0]
    if len(over):
        problems.append(f"{len(over)} DAC samples above the clip ceiling, first at sample {over[0]}")
    problems.append(bench.compare(ant, expected))
    assert not "".join(problems), "\n".join(p for p in problems if p)
