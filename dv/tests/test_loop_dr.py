import numpy as np
import pytest

import measure_loop as ml
from measure_loop import LoopRun, Step

PHASE_ALIGN = 1
PHASE_ACCUM = 2
PHASE_SOLVE = 3
PHASE_BUILD = 4
REASON_SINGULAR = 3
SLVERR = 2


def last_ant(sim):
    return sim.params["NUM_ANT"] - 1


def run_loop(sim, build, steps, **options):
    ant = options.pop("ant", None)
    ant = sim.params["NUM_ANT"] - 1 if ant is None else ant
    run = LoopRun(sim.folder / "files", build, [ant], steps, **options)
    result = run.run(sim)
    assert result.passed, result.summary()
    return run, result, ant


def bank(regs):
    return (regs["COMMIT_STATUS"] >> 4) & 1


def same_tables(first, second):
    return all(np.array_equal(a[0], b[0]) and np.array_equal(a[1], b[1]) for a, b in zip(first, second))


def engine_busy(regs):
    return regs["ENG_STATUS"] & 1


# DR-14


def test_dr14_tone_refused(sim, hdfe_build):
    """A constant-envelope tone is refused as singular with heavy loading: flagged, counted, no LUT write."""
    loading = ml.fp32_bits(1.0e-2)
    run, result, ant = run_loop(sim, hdfe_build, [Step(), Step()], stimulus="tone",
                                engine={"ADAPT_DELTA": loading}, retry=0)
    start = result.regs(f"start_a{ant}")
    problems = []
    for step in range(2):
        done = result.regs(f"done{step}")
        after = result.regs(f"flip{step}")
        stat = ml.stat_fields(after["ADAPT_STAT"])
        if (done["ENG_STATUS"] >> 12) & 0xF != REASON_SINGULAR:
            problems.append(f"step {step}: ENG_STATUS 0x{done['ENG_STATUS']:08x}, refusal reason 3 expected")
        if not done["IRQ_STATUS"] & ml.IRQ_REFUSED:
            problems.append(f"step {step}: IRQ_STATUS bit 28 clear")
        if after["ADAPT_REFUSE"] != step + 1 or stat["refusals"] != step + 1:
            problems.append(f"step {step}: ADAPT_REFUSE {after['ADAPT_REFUSE']}, ADAPT_STAT "
                            f"0x{after['ADAPT_STAT']:08x}, {step + 1} refusals expected")
        if stat["state"] != 0 or stat["halted"]:
            problems.append(f"step {step}: ADAPT_STAT 0x{after['ADAPT_STAT']:08x}, idle and running expected")
        if after["ADAPT_ITER"] != 0 or after["EPOCH"] != start["EPOCH"] or bank(after) != bank(start):
            problems.append(f"step {step}: ADAPT_ITER {after['ADAPT_ITER']}, EPOCH {after['EPOCH']} "
                            f"(start {start['EPOCH']}), a refused matrix must not flip")
        luts = result.luts(f"flip{step}")
        first = result.luts(f"start_a{ant}")
        for which in (0, 1):
            if not same_tables(first[which], luts[which]):
                problems.append(f"step {step}: LUT bank {which} was written")
        coefs = (result.outdir / f"coef_{step}.txt").read_text()
        if coefs != (result.outdir / f"coef_start_a{ant}.txt").read_text():
            problems.append(f"step {step}: the coefficient region changed after a refusal")
    # the stimulus is rank one in the model as well
    entries = ml.model_loop.matrix_complex(result.matrix("1"), run.table.num_coef)
    gram, _ = ml.adapt.matrix_system(entries, run.table.num_coef)
    print(f"smallest scaled pivots of the tone matrix: {sorted(ml.model_loop.scaled_pivots(gram))[:3]}")
    assert not problems, "\n".join(problems)


# DR-13


def test_dr13_rollback_blocked_by_commit(sim, hdfe_build):
    """A rollback meets a software commit on one sample, is refused, retried and lands; the old bank is untouched."""
    steps = [Step(), Step(pa="wrong", pa_back="default", event="collide")]
    run, result, ant = run_loop(sim, hdfe_build, steps, engine={"ADAPT_MARGIN": 0x3FA0_0000})
    problems = []
    first = result.regs("flip0")
    pending = result.regs("pending1")
    collide = result.regs("collide1")
    after = result.regs("flip1")
    if first["ADAPT_ITER"] != 1 or bank(first) == bank(result.regs(f"start_a{ant}")):
        problems.append(f"step 0: ADAPT_ITER {first['ADAPT_ITER']}, the first update did not land")
    events = result.step_events("loop_pending")
    if 1 not in events or events[1].fields[1] != "1":
        problems.append("step 1: no engine flip became pending (no rollback requested)")
    if not pending["IRQ_STATUS"] & ml.IRQ_ROLLBACK or pending["ADAPT_ROLLBK"] < 1:
        problems.append(f"step 1: ADAPT_ROLLBK {pending['ADAPT_ROLLBK']}, IRQ_STATUS 0x{pending['IRQ_STATUS']:08x}")
    if ml.stat_fields(pending["ADAPT_STAT"])["state"] != 4:
        problems.append(f"step 1: ADAPT_STAT 0x{pending['ADAPT_STAT']:08x} with the rollback pending, state 4 expected")
    if not collide["COMMIT_STATUS"] & ml.ST_SW_PENDING:
        problems.append("step 1: the software commit is not pending beside the rollback")
    for which in (0, 1):
        if result.probes("pending1").get(which) != SLVERR:
            problems.append(f"step 1: LUT bank {which} write with the rollback pending answered "
                            f"{result.probes('pending1').get(which)}")
    if not after["IRQ_STATUS"] & (1 << (ml.IRQ_FLIP_REFUSED + ant)):
        problems.append("step 1: the flip-refused bit is clear, the rollback did not meet the commit")
    if bank(after) != bank(result.regs(f"start_a{ant}")):
        problems.append("step 1: the bank before the update is not live after the rollback")
    if after["EPOCH"] != pending["EPOCH"] + 2:
        problems.append(f"step 1: EPOCH {pending['EPOCH']} -> {after['EPOCH']}, the commit and the rollback "
                        f"should each count once")
    if after["COMMIT_STATUS"] & (ml.ST_SW_PENDING | ml.ST_ENG_PENDING | ml.ST_ENG_FLIGHT):
        problems.append(f"step 1: COMMIT_STATUS 0x{after['COMMIT_STATUS']:08x} after the rollback")
    stat = ml.stat_fields(after["ADAPT_STAT"])
    if stat["state"] != 0 or stat["halted"] or stat["rollbacks"] != 1:
        problems.append(f"step 1: ADAPT_STAT 0x{after['ADAPT_STAT']:08x} after the rollback landed")
    restored = bank(result.regs(f"start_a{ant}"))
    for label in ("pending1", "resumed1", "flip1"):
        if not same_tables(result.luts("flip0")[restored], result.luts(label)[restored]):
            problems.append(f"step 1: the bank restored by the rollback changed by {label}")
    assert not problems, "\n".join(problems)


# DR-3


@pytest.mark.parametrize("case", ["refused", "landed"])
def test_dr3_claim_through_flip(sim, hdfe_build, case):
    """The built bank stays claimed while its flip is pending or in flight, against a bus write and a commit."""
    event = "collide" if case == "refused" else "flight"
    run, result, ant = run_loop(sim, hdfe_build, [Step(event=event), Step()])
    start = result.regs(f"start_a{ant}")
    pending = result.regs("pending0")
    after = result.regs("flip0")
    clean = result.regs("flip1")
    problems = []
    if result.step_events("loop_pending").get(0, None) is None or \
            result.step_events("loop_pending")[0].fields[1] != "1":
        problems.append("step 0: the engine flip never became pending")
    for which in (0, 1):
        if result.probes("pending0").get(which) != SLVERR:
            problems.append(f"step 0: LUT bank {which} write in the window answered {result.probes('pending0').get(which)}")
    built = 1 - bank(start)
    for label in ("resumed0", "flip0"):
        if not same_tables(result.luts("pending0")[built], result.luts(label)[built]):
            problems.append(f"step 0: the built bank changed between the request and {label}")
        if not same_tables(result.luts("pending0")[1 - built], result.luts(label)[1 - built]):
            problems.append(f"step 0: the live bank changed between the request and {label}")
    if case == "refused":
        if not after["IRQ_STATUS"] & (1 << (ml.IRQ_FLIP_REFUSED + ant)):
            problems.append("step 0: the engine flip was not refused")
        if bank(after) != bank(start) or after["EPOCH"] != pending["EPOCH"] + 1:
            problems.append(f"step 0: bank {bank(after)}, EPOCH {pending['EPOCH']} -> {after['EPOCH']}, "
                            f"only the software commit should land")
        if after["ADAPT_STALE"] != 1 or ml.stat_fields(after["ADAPT_STAT"])["state"] != 0:
            problems.append(f"step 0: ADAPT_STALE {after['ADAPT_STALE']}, ADAPT_STAT 0x{after['ADAPT_STAT']:08x}")
        if clean["ADAPT_ITER"] != 2 or bank(clean) == bank(after):
            problems.append(f"step 1: ADAPT_ITER {clean['ADAPT_ITER']}, the next iteration did not land")
    else:
        if bank(after) == bank(start) or after["EPOCH"] != pending["EPOCH"] + 2:
            problems.append(f"step 0: bank {bank(after)}, EPOCH {pending['EPOCH']} -> {after['EPOCH']}, "
                            f"the flip and the commit should both land")
        if after["IRQ_STATUS"] & (1 << (ml.IRQ_FLIP_REFUSED + ant)):
            problems.append("step 0: a flip was refused")
        if ml.stat_fields(after["ADAPT_STAT"])["state"] != 2:
            problems.append(f"step 0: ADAPT_STAT 0x{after['ADAPT_STAT']:08x} after the landing, state 2 expected")
        if clean["ADAPT_ITER"] != 2:
            problems.append(f"step 1: ADAPT_ITER {clean['ADAPT_ITER']}, the update was not evaluated and renewed")
    assert not problems, "\n".join(problems)


# DR-4, iteration part

# disturbances before a clean iteration; "update" is an undisturbed iteration whose
# evaluation capture is then aborted
DR4_CASES = {
    "align_accumulate": [PHASE_ALIGN, PHASE_ACCUM],
    "solve_build": [PHASE_SOLVE, PHASE_BUILD],
    "flip_pending": ["pending"],
    "evaluation": ["update", PHASE_ALIGN],
}


@pytest.mark.parametrize("case", list(DR4_CASES))
def test_dr4_path_reset_mid_iteration(sim, hdfe_build, case):
    """A path soft reset in each phase aborts the run without a flip; a clean iteration follows."""
    steps = []
    for phase in DR4_CASES[case]:
        if phase == "pending":
            steps.append(Step(event="collide_reset"))
        elif phase == "update":
            steps.append(Step())
        else:
            steps.append(Step(event="path", phase=phase, at=200))
    steps.append(Step())
    run, result, ant = run_loop(sim, hdfe_build, steps)
    problems = []
    start = result.regs(f"start_a{ant}")
    aborts = start["ENG_ABORTS"]
    iterations = 0
    live = bank(start)
    for step, phase in enumerate(DR4_CASES[case]):
        after = result.regs(f"flip{step}")
        if phase == "update":
            iterations += 1
            live = 1 - live
        elif phase == "pending":
            iterations += 1
            events = result.step_events("loop_pending")
            if step not in events or events[step].fields[1] != "1":
                problems.append(f"step {step}: the engine flip never became pending")
                continue
            if not after["IRQ_STATUS"] & (1 << (ml.IRQ_FLIP_REFUSED + ant)):
                problems.append(f"step {step}: the pending flip dropped by the reset was not refused")
            if after["ADAPT_STALE"] != 1 or ml.stat_fields(after["ADAPT_STAT"])["state"] != 0:
                problems.append(f"step {step}: ADAPT_STALE {after['ADAPT_STALE']}, "
                                f"ADAPT_STAT 0x{after['ADAPT_STAT']:08x}")
        else:
            seen = result.step_events("loop_phase").get(step)
            if seen is None or seen.fields[2] != "1":
                problems.append(f"step {step}: phase {phase} was never seen")
                continue
            aborts += 1
            if after["ENG_ABORTS"] != aborts:
                problems.append(f"step {step}: ENG_ABORTS {after['ENG_ABORTS']}, {aborts} expected")
            if after["ADAPT_ROLLBK"] != 0:
                problems.append(f"step {step}: ADAPT_ROLLBK {after['ADAPT_ROLLBK']} after an aborted run")
            if result.regs(f"ev{step}").get("ENG_STATUS", 1) & 1:
                problems.append(f"step {step}: still processing after the path reset")
        if after["ADAPT_ITER"] != iterations:
            problems.append(f"step {step}: ADAPT_ITER {after['ADAPT_ITER']}, {iterations} expected")
        if bank(after) != live:
            problems.append(f"step {step}: bank {bank(after)}, {live} expected")
    last = len(steps) - 1
    clean = result.regs(f"flip{last}")
    if clean["ADAPT_ITER"] != iterations + 1 or bank(clean) == live or clean["ADAPT_ROLLBK"] != 0:
        problems.append(f"step {last}: ADAPT_ITER {clean['ADAPT_ITER']}, ADAPT_ROLLBK {clean['ADAPT_ROLLBK']}, "
                        f"the clean iteration did not land")
    assert not problems, "\n".join(problems)


# DR-7


@pytest.mark.parametrize("phase", [PHASE_ACCUM, PHASE_BUILD])
def test_dr7_tables_during_processing(sim, hdfe_build, phase):
    """Adaptation disabled mid-run: SLVERR while the engine owns, the run aborts, software's tables survive."""
    steps = [Step(event="tables", phase=phase, at=300), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps, tables_b=True)
    start = result.regs(f"start_a{ant}")
    problems = []
    seen = result.step_events("loop_phase").get(0)
    assert seen is not None and seen.fields[2] == "1", f"phase {phase} was never seen"
    idle = 1 - bank(start)
    if result.probes("owned0").get(idle) != SLVERR:
        problems.append(f"LUT write while the engine owns answered {result.probes('owned0').get(idle)}")
    owner = result.step_events("loop_owner").get(0)
    if owner is None or owner.fields[1] != "1":
        problems.append("software did not become owner after ADAPT_CTRL was cleared")
    regs = result.regs("ev0")
    if regs.get("ENG_STATUS", 1) & 1:
        problems.append("processing still runs after adaptation was disabled")
    wanted = ml.hm.split_words(ml.tables_b_words())
    for label in ("tables0", "0", "flip0", "flip1"):
        tables = result.luts(label)[idle]
        if not (np.array_equal(tables[0][0], wanted[0]) and np.array_equal(tables[0][1], wanted[1])):
            problems.append(f"{label}: software's LUT 0 in bank {idle} was overwritten")
    end = result.regs("flip1")
    if end["ENG_ABORTS"] != start["ENG_ABORTS"] + 1:
        problems.append(f"ENG_ABORTS {start['ENG_ABORTS']} -> {end['ENG_ABORTS']}, one abort expected")
    if end["ADAPT_ITER"] != 0 or bank(end) != bank(start) or end["EPOCH"] != start["EPOCH"]:
        problems.append(f"ADAPT_ITER {end['ADAPT_ITER']}, EPOCH {start['EPOCH']} -> {end['EPOCH']}, "
                        f"nothing may flip with adaptation off")
    if end["COMMIT_STATUS"] & ml.ST_OWNER or ml.stat_fields(end["ADAPT_STAT"])["state"] != 0:
        problems.append(f"COMMIT_STATUS 0x{end['COMMIT_STATUS']:08x}, ADAPT_STAT 0x{end['ADAPT_STAT']:08x}")
    assert not problems, "\n".join(problems)
