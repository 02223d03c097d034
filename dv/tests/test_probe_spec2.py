import numpy as np

import dirlib_bench as db
import hdfe_model as hm
import hdfe_model_regs as regs
import measure_loop as ml
from measure_loop import LoopRun, Step
from test_ctrl_regs import Script
from test_dir_cfr import put_peak, quiet_samples, to_words
from test_loop_halts import WIDE_SCALE, bank
from test_prot_shutdown import ProtBench

REG_OBS_CTRL = 0x0400
REG_OBS_SETTLE = 0x0404
REG_OBS_STATUS = 0x0408
REG_CAP_DONE = 0x041C
REG_CAP_DISCARDS = 0x0420
REG_TDD_CTRL = 0x0424
REG_TDD_T0_LO = 0x0428
REG_DL_PATTERN = 0x0500
ANT_OBS_CTRL = 0x118
OBS_CONT = 1 << 0
OBS_SINGLE = 1 << 1
STATUS_BUSY = 1 << 0
STATUS_FULL = 1 << 1
STATUS_ALIGNED = 1 << 3
CAP_BEATS = 8192

OVP_MAX = 6
COUNT_TOP = 15
HALT_ROLLBACKS = 1
HALF_TOP = 128
UNITY = 1 << 32


def starts(result, label):
    return [event.cycle for event in result.events("probe2_start") if event.fields[0] == label]


def test_wlast_not_checked(sim):
    """Write bursts with wlast early, missing, one beat late and mid-burst: awlen alone counts the beats.

    AXI4 forbids a wlast out of step with awlen, and the bound bus checker
    stops the run on one, so every assertion is switched off while such a
    burst runs. The test's own checks stay on: one OKAY response per burst,
    presented only after awlen + 1 beats, and every beat read back.
    """
    result = sim.run(test="probe2_wlast", dac=False)
    assert result.passed, result.summary()


def test_tdd_ctrl_limits(sim):
    """Only slot 0 has a downlink symbol: TDD_CTRL 63 and 41 start a capture every 40 slots, TDD_CTRL 0 every slot."""
    period = 256
    ant = sim.params["NUM_ANT"] - 1
    result = sim.run(test="probe2_slots", plusargs=[f"+ANT={ant}", f"+PERIOD={period}"], dac=False)
    assert result.passed, result.summary()
    long_slots = starts(result, "slots63") + starts(result, "slots41")
    short_slots = starts(result, "slots0")
    problems = []
    for first, second in zip(long_slots, long_slots[1:]):
        if second - first != 40 * period:
            problems.append(f"captures {second - first} cycles apart under TDD_CTRL above 40, "
                            f"{40 * period} (40 slots) expected")
    for first, second in zip(short_slots, short_slots[1:]):
        if second - first != period:
            problems.append(f"captures {second - first} cycles apart under TDD_CTRL 0, {period} (one slot) expected")
    assert not problems, "\n".join(problems)


def test_symbol_index_stops_at_14(sim):
    """Slots of 20 symbols, all 14 pattern bits set: symbols 0 to 13 start a capture, symbols 14 to 19 do not."""
    symbol = 64
    per_slot = 20
    ant = sim.params["NUM_ANT"] - 1
    result = sim.run(test="probe2_symbols", plusargs=[f"+ANT={ant}", f"+PERIOD={per_slot * symbol}", "+STARTS=44"],
                     dac=False)
    assert result.passed, result.summary()
    cycles = starts(result, "symbols")
    period = per_slot * symbol
    problems = []
    for first in cycles:
        if first + period > cycles[-1]:
            break
        count = sum(1 for cycle in cycles if first <= cycle < first + period)
        if count != 14:
            problems.append(f"{count} captures start in the slot length from cycle {first}, 14 expected")
    gaps = sorted({second - first for first, second in zip(cycles, cycles[1:])})
    if gaps != [symbol, (per_slot - 13) * symbol]:
        problems.append(f"captures start {gaps} cycles apart, {symbol} within a slot and "
                        f"{(per_slot - 13) * symbol} across its end expected")
    assert len(cycles) > 28 and not problems, "\n".join(problems[:10])


def test_obs_single_zero_strobe(sim):
    """OBS_CTRL writes that leave byte 0 unselected start no capture; the same request with byte 0 does."""
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(95)
    (folder / "obs.txt").write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 256)))
    script = Script()
    script.op("wait_acc 0 600")
    script.w(regs.shadow_reg(0, regs.OUT_CTRL), 0)
    script.w(regs.ant_reg(0, regs.ANT_COMMIT_CTRL), regs.commit_word(regs.MODE_SAMPLE))
    script.w(REG_TDD_CTRL, 1)
    script.w(REG_DL_PATTERN, 0x3FFF)
    script.w(REG_TDD_T0_LO, 0)
    script.w(REG_OBS_SETTLE, 16)
    script.w(regs.ant_reg(0, ANT_OBS_CTRL), 1)
    script.op("slot_sync 0 14336 4 3072")
    script.op("wait_acc 0 6000")
    script.r(REG_OBS_STATUS, STATUS_ALIGNED, STATUS_ALIGNED | STATUS_FULL | STATUS_BUSY)

    # every symbol is downlink, so a request taken would start a capture within one symbol
    script.w(REG_OBS_CTRL, OBS_SINGLE, strb=0x0)
    script.w(REG_OBS_CTRL, OBS_SINGLE, strb=0xE)
    script.w(REG_OBS_CTRL, OBS_CONT, strb=0x0)
    script.r(REG_OBS_CTRL, 0)
    script.op("wait 3000")
    script.r(REG_OBS_STATUS, STATUS_ALIGNED, STATUS_ALIGNED | STATUS_FULL | STATUS_BUSY)
    script.r(REG_CAP_DONE, 0)
    script.r(REG_CAP_DISCARDS, 0)

    script.w(REG_OBS_CTRL, OBS_SINGLE, strb=0x1)
    script.op(f"apb_poll 0x{REG_OBS_STATUS:04x} 0x{STATUS_BUSY:x} 0x{STATUS_BUSY:x} 1200")
    script.op(f"apb_poll 0x{REG_CAP_DONE:04x} 1 0xffffffff {CAP_BEATS + 1000}")
    script.r(REG_CAP_DISCARDS, 0)
    result = sim.run(script=script.lines, dac=False,
                     plusargs=[f"+OBS={folder / 'obs.txt'}", "+OBSLOOP", "+RUN=1", "+SYMLEN=1024"])
    assert result.passed, result.summary()


def window_means(words, tuser, num_lut, commit_at, group):
    """Largest mean DAC sample power over 2^k samples, per exponent k, with the detector off."""
    path = hm.TxPath(num_lut)
    result = path.run(words, tuser, [hm.Commit(commit_at, group)])
    power = hm.sample_power(result.dac_i, result.dac_q)
    prefix = np.concatenate([[0], np.cumsum(power)])
    means = []
    for exponent in range(8):
        ends = np.arange(1, len(power) + 1)
        sums = prefix[ends] - prefix[np.maximum(ends - (1 << exponent), 0)]
        means.append(sums / (1 << exponent))
    return means


def test_ovp_ctrl_above_six(sim):
    """OVP_CTRL 7 averages over 64 samples: a short loud burst does not fire, a long moderate one fires."""
    short_at = 1000
    long_at = 2000
    long_length = 40
    bench = ProtBench(sim, "ovp_seven", num_samples=2900, seed=45)
    ant = bench.num_ant - 1
    latency = bench.latency
    bench.burst(ant, short_at, 4)
    words = bench.ants[ant].words
    for offset in range(long_length):
        angle = 0.05 * offset
        words[long_at + offset] = int(hm.join_words(round(16384 * np.cos(angle)), round(16384 * np.sin(angle))))

    # a threshold that only a 64-sample mean separates: shorter means fire on the short burst, the
    # 128-sample mean never reaches it
    commit_at = latency + 10
    group = regs.make_group(bench.build, out_ctrl=0, out_ramp=32)
    means = window_means(words, bench.ants[ant].tuser, bench.num_lut, commit_at, group)
    short = slice(2 * short_at - 8, 2 * long_at - 8)
    before = slice(0, short.start)
    loud = [(mean[short].max(), mean[short.stop:].max()) for mean in means]
    thresh = int((loud[OVP_MAX][1] + max(loud[7][1], loud[OVP_MAX][0])) / 2)
    stimulus = []
    if max(mean[before].max() for mean in means) >= thresh:
        stimulus.append("the quiet samples reach the threshold")
    if not (loud[OVP_MAX][0] < thresh <= loud[OVP_MAX][1]):
        stimulus.append(f"64-sample means {loud[OVP_MAX]} do not straddle the threshold {thresh}")
    for exponent in range(8):
        if exponent != OVP_MAX and loud[exponent][0] < thresh <= loud[exponent][1]:
            stimulus.append(f"exponent {exponent} would act as {OVP_MAX}: means {loud[exponent]}, threshold {thresh}")
    assert not stimulus, "stimulus does not single out the exponent:\n" + "\n".join(stimulus)

    bench.step(ant, commit_at)
    bench.commit(ant, out_ctrl=0, out_ramp=32, ovp_thresh=thresh, ovp_ctrl=7)
    bench.goto(ant, short_at + latency + 200)
    bench.drain(ant)
    bench.check_fault(ant, 0)
    bench.check_irq(ant, regs.IRQ_OVP_LSB, 0)
    bench.goto(ant, long_at + latency + 200)
    bench.drain(ant)
    bench.check_fault(ant, 1)
    bench.check_irq(ant, regs.IRQ_OVP_LSB, 1)
    bench.goto(ant, len(words))
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    expected, fires, _, _ = bench.protected_model(ant)
    assert len(fires[0]) == 1 and long_at <= fires[0][0] // 2 < long_at + long_length, \
        f"the model fires on samples {fires[0]}"
    problem = bench.compare(ant, expected)
    assert not problem, problem


def test_out_ramp_zero(sim):
    """OUT_RAMP 0 acts as 1: unmute and mute each take one DAC sample."""
    bench = db.Bench(sim, "ramp_zero", num_samples=2400, seed=47)
    ant = bench.num_ant - 1
    bench.step(ant, bench.latency + 10)
    bench.commit(ant, out_ctrl=0, out_ramp=0)
    bench.step(ant, 200)
    bench.commit(ant, out_ctrl=1, out_ramp=0)
    bench.step(ant, 200)
    bench.commit(ant, out_ctrl=0, out_ramp=0)
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    expected, results = bench.model(ant)
    gain = results[0][1].output.gain
    changes = [int(index) + 1 for index in np.nonzero(np.diff(gain))[0]]
    steps = [(int(gain[index - 1]), int(gain[index])) for index in changes]
    assert steps == [(0, UNITY), (UNITY, 0), (0, UNITY)], f"model gain steps {steps}, one-sample ramps expected"
    problem = bench.compare(ant, expected)
    assert not problem, problem


def edge_pulse(gain):
    """The standard pulse, scaled, with its outer taps raised so that every tap counts."""
    words = db.scaled_pulse(db.cfr_pulse.pulse_words(), gain)
    for tap, value in ((0, 0x0C00), (1, -0x0900), (254, 0x0A00), (255, -0x0B00)):
        words[tap] = int(hm.join_words(value, value // 2))
    return words


def with_half(commits, word, half):
    changed = []
    for commit in commits:
        group = list(commit.group)
        group[word] = regs.cfr_ctrl(group[word] & 1, (group[word] >> 1) & 1, half)
        changed.append(hm.Commit(commit.index, group, commit.flip))
    return changed


def test_cfr_half_length_above_128(sim):
    """Half lengths 255 and 129 play taps 0 to 255 like 128, also where the outer taps are large."""
    bench = db.Bench(sim, "cfr_half", num_samples=2, seed=49)
    ant = bench.num_ant - 1
    lead = 2 * (bench.latency + 8) + 200
    total = lead + 1200 + bench.latency + 100
    samples = quiet_samples(total, 49)
    rng = np.random.default_rng(50)
    for index in range(lead + 100, lead + 1100, 97):
        put_peak(samples, index, rng.uniform(0.5, 0.8), rng)
    bench.set_samples(ant, to_words(samples))
    memories = db.standard_memories(bench.num_lut)
    pulses = [edge_pulse(1.0), edge_pulse(0.7)]
    bench.prepare(ant, memories["lut_a"], memories["lut_b"], pulses, pulses)
    bench.commit(ant, out_ctrl=0, out_ramp=1, cfr1_thresh=0x2800, cfr1_ctrl=regs.cfr_ctrl(1, 1, 255),
                 cfr2_thresh=0x2C00, cfr2_ctrl=regs.cfr_ctrl(1, 1, HALF_TOP + 1))
    bench.step(ant, total - bench.ants[ant].count)
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    commits = bench.commits_of(ant)
    expected, results = bench.model(ant, commits=commits)
    stimulus = []
    if not results[0][1].cfr[0].peaks or not results[0][1].cfr[1].peaks:
        stimulus.append("a stage cancels no peak in the model")
    for word in (regs.FIELD_WORDS["cfr1_ctrl"], regs.FIELD_WORDS["cfr2_ctrl"]):
        full, _ = bench.model(ant, commits=[with_half(commits[0], word, HALF_TOP)])
        short, _ = bench.model(ant, commits=[with_half(commits[0], word, HALF_TOP - 1)])
        if full != expected:
            stimulus.append(f"group word {word}: the model differs between half lengths above 128 and 128")
        if short == expected:
            stimulus.append(f"group word {word}: the outer taps change nothing in the model")
    assert not stimulus, "stimulus does not exercise the case:\n" + "\n".join(stimulus)
    problem = bench.compare(ant, expected)
    assert not problem, problem


def test_saturation_limit_zero(sim, hdfe_build):
    """With ADAPT_LIMITS bits 31:16 zero a build with saturated entries still requests its flip and no halt."""
    engine = {"ADAPT_LIMITS": 0x0000_0043}
    ant = sim.params["NUM_ANT"] - 1
    run = LoopRun(sim.folder / "files", hdfe_build, [ant], [Step()], engine=engine, scale=WIDE_SCALE)
    result = run.run(sim)
    assert result.passed, result.summary()
    start = result.regs(f"start_a{ant}")
    after = result.regs("flip0")
    stat = ml.stat_fields(after["ADAPT_STAT"])
    built, saturated = ml.check_build(result, 0)
    print(f"ADAPT_SAT {after['ADAPT_SAT']}, model {saturated}")
    problems = list(built)
    if saturated == 0:
        problems.append("the model build saturates no entry, the limit is not exercised")
    if after["ADAPT_SAT"] != saturated:
        problems.append(f"ADAPT_SAT {after['ADAPT_SAT']}, model {saturated} saturated entries")
    if stat["halted"] or stat["reason"] or after["IRQ_STATUS"] & ml.IRQ_HALT:
        problems.append(f"ADAPT_STAT 0x{after['ADAPT_STAT']:08x}, IRQ_STATUS 0x{after['IRQ_STATUS']:08x}, "
                        f"halted with the limit off")
    if after["ADAPT_ITER"] != 1 or bank(after) == bank(start) or after["EPOCH"] != start["EPOCH"] + 1:
        problems.append(f"ADAPT_ITER {after['ADAPT_ITER']}, EPOCH {start['EPOCH']} -> {after['EPOCH']}, "
                        f"a landed flip expected")
    assert not problems, "\n".join(problems)


def test_rollback_count_saturates(sim, hdfe_build):
    """Every update rolled back, rollback limit off: ADAPT_ROLLBK counts on, the consecutive count stops at 15."""
    engine = {"ADAPT_MARGIN": ml.fp32_bits(1.0e-3), "ADAPT_LIMITS": 0x0040_0040}
    rollbacks = COUNT_TOP + 1
    ant = sim.params["NUM_ANT"] - 1
    steps = [Step() for _ in range(2 * rollbacks)]
    run = LoopRun(sim.folder / "files", hdfe_build, [ant], steps, engine=engine, retry=0, dump=False)
    result = run.run(sim)
    assert result.passed, result.summary()
    problems = []
    for step in range(len(steps)):
        regs_seen = result.regs(f"flip{step}")
        if not regs_seen:
            problems.append(f"step {step}: no registers logged")
            continue
        stat = ml.stat_fields(regs_seen["ADAPT_STAT"])
        iterations = step // 2 + 1
        rolled = (step + 1) // 2
        if regs_seen["ADAPT_ITER"] != iterations or regs_seen["ADAPT_ROLLBK"] != rolled:
            problems.append(f"step {step}: ADAPT_ITER {regs_seen['ADAPT_ITER']}, ADAPT_ROLLBK "
                            f"{regs_seen['ADAPT_ROLLBK']}, {iterations} and {rolled} expected")
        if stat["rollbacks"] != min(rolled, COUNT_TOP):
            problems.append(f"step {step}: ADAPT_STAT 0x{regs_seen['ADAPT_STAT']:08x}, "
                            f"{min(rolled, COUNT_TOP)} consecutive rollbacks expected")
        if stat["halted"] or stat["reason"] == HALT_ROLLBACKS or regs_seen["IRQ_STATUS"] & ml.IRQ_HALT:
            problems.append(f"step {step}: ADAPT_STAT 0x{regs_seen['ADAPT_STAT']:08x}, halted with the limit off")
    assert not problems, "\n".join(problems)
