import numpy as np

import measure_loop as ml
from measure_loop import LoopRun, Step

HALT_ROLLBACKS = 1
HALT_REFUSALS = 2
HALT_SATURATION = 3
HALT_CEILING = 4

# a margin of 1.25 (0.97 dB), which the wrong PA exceeds by about 2 dB
MARGIN = 0x3FA0_0000

# index scale 0.25: the tables reach |x| = 3.9, where the polynomial leaves the LUT range
WIDE_SCALE = 0x1000


def run_loop(sim, build, steps, **options):
    ant = sim.params["NUM_ANT"] - 1
    run = LoopRun(sim.folder / "files", build, [ant], steps, **options)
    result = run.run(sim)
    assert result.passed, result.summary()
    return run, result, ant


def bank(regs):
    return (regs["COMMIT_STATUS"] >> 4) & 1


def halt_problems(result, label, reason, ant):
    regs = result.regs(label)
    stat = ml.stat_fields(regs["ADAPT_STAT"])
    problems = []
    if not stat["halted"] or stat["reason"] != reason:
        problems.append(f"{label}: ADAPT_STAT 0x{regs['ADAPT_STAT']:08x}, halt reason {reason} expected")
    if not regs["IRQ_STATUS"] & ml.IRQ_HALT:
        problems.append(f"{label}: IRQ_STATUS bit 26 clear")
    if not regs["IRQ_PENDING"] & ml.IRQ_HALT or result.irq_pin(label) != 1:
        problems.append(f"{label}: IRQ_PENDING 0x{regs['IRQ_PENDING']:08x}, irq {result.irq_pin(label)} "
                        f"with the halt interrupt enabled")
    if not regs["COMMIT_STATUS"] & ml.ST_OWNER:
        problems.append(f"{label}: a halted antenna must keep the engine as owner")
    return problems


def not_processed(result, step):
    """The capture of step was left alone: no phase seen, no count moved."""
    before = result.regs(f"flip{step - 1}")
    after = result.regs(f"flip{step}")
    moved = [name for name in ("ADAPT_ITER", "ADAPT_REFUSE", "ADAPT_ROLLBK", "ADAPT_STALE", "EPOCH", "ENG_ABORTS")
             if before[name] != after[name]]
    cap = result.regs(f"cap{step}")
    problems = []
    if not after["IRQ_STATUS"] & ml.IRQ_HALT or not ml.stat_fields(after["ADAPT_STAT"])["halted"]:
        problems.append(f"step {step}: the halt did not stay set")
    if moved:
        problems.append(f"step {step}: {', '.join(moved)} changed although the antenna is halted")
    if cap.get("ENG_STATUS", 0) & 1:
        problems.append(f"step {step}: a capture of the halted antenna was processed")
    return problems


def test_rollback_worse_update(sim, hdfe_build):
    """A wrong PA during the evaluation capture makes the update look worse: rollback to the previous bank."""
    steps = [Step(), Step(pa="wrong", pa_back="default"), Step(), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps, engine={"ADAPT_MARGIN": MARGIN})
    start = result.regs(f"start_a{ant}")
    first = result.regs("flip0")
    rolled = result.regs("flip1")
    renewed = result.regs("flip2")
    kept = result.regs("flip3")
    problems = []
    if first["ADAPT_ITER"] != 1 or bank(first) == bank(start):
        problems.append(f"step 0: ADAPT_ITER {first['ADAPT_ITER']}, the update did not land")
    e0 = ml.model_loop.fp32(result.regs("done0")["ALIGN_ERR"])
    e1 = ml.model_loop.fp32(rolled["ADAPT_ERR"])
    print(f"error power {10 * np.log10(e0):.2f} dB before the update, {10 * np.log10(e1):.2f} dB under the wrong PA")
    if not e1 > 1.25 * e0:
        problems.append(f"step 1: ADAPT_ERR {e1:.3e} against {e0:.3e}, the stimulus did not raise the error")
    if rolled["ADAPT_ROLLBK"] != 1 or not rolled["IRQ_STATUS"] & ml.IRQ_ROLLBACK:
        problems.append(f"step 1: ADAPT_ROLLBK {rolled['ADAPT_ROLLBK']}, IRQ_STATUS 0x{rolled['IRQ_STATUS']:08x}")
    if bank(rolled) != bank(start) or rolled["ADAPT_ITER"] != 1:
        problems.append(f"step 1: bank {bank(rolled)}, ADAPT_ITER {rolled['ADAPT_ITER']}, a rollback to bank "
                        f"{bank(start)} without a new iteration expected")
    if rolled["EPOCH"] != first["EPOCH"] + 1:
        problems.append(f"step 1: EPOCH {first['EPOCH']} -> {rolled['EPOCH']}")
    stat = ml.stat_fields(rolled["ADAPT_STAT"])
    if stat["state"] != 0 or stat["rollbacks"] != 1 or stat["halted"]:
        problems.append(f"step 1: ADAPT_STAT 0x{rolled['ADAPT_STAT']:08x}")
    if not np.array_equal(result.luts("flip0")[bank(start)][0][0], result.luts("flip1")[bank(start)][0][0]):
        problems.append("step 1: the restored bank changed")
    if renewed["ADAPT_ITER"] != 2 or bank(renewed) == bank(start):
        problems.append(f"step 2: ADAPT_ITER {renewed['ADAPT_ITER']}, a new iteration expected after the rollback")
    if renewed["ADAPT_ROLLBK"] != 1:
        problems.append("step 2: a capture after a rollback is a new iteration and is not evaluated")
    kept_stat = ml.stat_fields(kept["ADAPT_STAT"])
    if kept["ADAPT_ITER"] != 3 or kept["ADAPT_ROLLBK"] != 1 or kept_stat["rollbacks"] != 0:
        problems.append(f"step 3: ADAPT_ITER {kept['ADAPT_ITER']}, ADAPT_ROLLBK {kept['ADAPT_ROLLBK']}, "
                        f"ADAPT_STAT 0x{kept['ADAPT_STAT']:08x}, a kept update clears the consecutive count")
    assert not problems, "\n".join(problems)


def test_halt_rollbacks(sim, hdfe_build):
    """Two consecutive rollbacks with a limit of two halt the antenna once the second lands."""
    engine = {"ADAPT_MARGIN": ml.fp32_bits(1.0e-3), "ADAPT_LIMITS": 0x0040_0042}
    steps = [Step(), Step(), Step(), Step(), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps, engine=engine)
    problems = []
    for step, (iterations, rollbacks) in enumerate([(1, 0), (1, 1), (2, 1), (2, 2)]):
        regs = result.regs(f"flip{step}")
        if regs["ADAPT_ITER"] != iterations or regs["ADAPT_ROLLBK"] != rollbacks:
            problems.append(f"step {step}: ADAPT_ITER {regs['ADAPT_ITER']}, ADAPT_ROLLBK {regs['ADAPT_ROLLBK']}, "
                            f"expected {iterations} and {rollbacks}")
    if ml.stat_fields(result.regs("flip1")["ADAPT_STAT"])["halted"]:
        problems.append("step 1: halted after the first rollback")
    problems += halt_problems(result, "flip3", HALT_ROLLBACKS, ant)
    if ml.stat_fields(result.regs("flip3")["ADAPT_STAT"])["rollbacks"] != 2:
        problems.append(f"step 3: ADAPT_STAT 0x{result.regs('flip3')['ADAPT_STAT']:08x}, two consecutive rollbacks")
    problems += not_processed(result, 4)
    assert not problems, "\n".join(problems)


def test_halt_refusals(sim, hdfe_build):
    """Refusals up to the limit halt the antenna; re-enabling clears the halt and adaptation resumes."""
    engine = {"ADAPT_MIN_N": 0xFFFF, "ADAPT_LIMITS": 0x0040_0023}
    steps = [Step(), Step(), Step(), Step(rearm=True, pre={"ADAPT_MIN_N": 0x2000})]
    run, result, ant = run_loop(sim, hdfe_build, steps, engine=engine, retry=0)
    problems = []
    for step in range(2):
        regs = result.regs(f"flip{step}")
        done = result.regs(f"done{step}")
        if regs["ADAPT_REFUSE"] != step + 1 or ml.stat_fields(regs["ADAPT_STAT"])["refusals"] != step + 1:
            problems.append(f"step {step}: ADAPT_REFUSE {regs['ADAPT_REFUSE']}, ADAPT_STAT 0x{regs['ADAPT_STAT']:08x}")
        if (done["ENG_STATUS"] >> 12) & 0xF != 1 or not done["IRQ_STATUS"] & ml.IRQ_REFUSED:
            problems.append(f"step {step}: ENG_STATUS 0x{done['ENG_STATUS']:08x}, refusal reason 1 expected")
    if ml.stat_fields(result.regs("flip0")["ADAPT_STAT"])["halted"]:
        problems.append("step 0: halted after one refusal")
    problems += halt_problems(result, "flip1", HALT_REFUSALS, ant)
    problems += not_processed(result, 2)
    resumed = result.regs("flip3")
    stat = ml.stat_fields(resumed["ADAPT_STAT"])
    if stat["halted"] or stat["refusals"] or resumed["ADAPT_ITER"] != 1:
        problems.append(f"step 3: ADAPT_STAT 0x{resumed['ADAPT_STAT']:08x}, ADAPT_ITER {resumed['ADAPT_ITER']} "
                        f"after re-enabling")
    assert not problems, "\n".join(problems)


def test_halt_saturation(sim, hdfe_build):
    """A build with more saturated entries than the limit halts without a flip; ADAPT_SAT matches the model."""
    engine = {"ADAPT_LIMITS": 0x0004_0043}
    run, result, ant = run_loop(sim, hdfe_build, [Step(), Step()], engine=engine, scale=WIDE_SCALE)
    start = result.regs(f"start_a{ant}")
    after = result.regs("flip0")
    problems = halt_problems(result, "flip0", HALT_SATURATION, ant)
    if after["ADAPT_ITER"] != 0 or bank(after) != bank(start) or after["EPOCH"] != start["EPOCH"]:
        problems.append(f"step 0: ADAPT_ITER {after['ADAPT_ITER']}, EPOCH {start['EPOCH']} -> {after['EPOCH']}, "
                        f"no flip expected")
    built, saturated = ml.check_build(result, 0)
    print(f"ADAPT_SAT {after['ADAPT_SAT']}, model {saturated}")
    problems += built
    if after["ADAPT_SAT"] != saturated or saturated <= 4:
        problems.append(f"step 0: ADAPT_SAT {after['ADAPT_SAT']}, model {saturated} saturated entries")
    problems += not_processed(result, 1)
    assert not problems, "\n".join(problems)


def test_halt_ceiling(sim, hdfe_build):
    """An evaluated error power above ADAPT_CEIL rolls back and halts once the rollback lands."""
    engine = {"ADAPT_CEIL": ml.fp32_bits(1.0e-4)}
    run, result, ant = run_loop(sim, hdfe_build, [Step(), Step(), Step()], engine=engine)
    start = result.regs(f"start_a{ant}")
    after = result.regs("flip1")
    problems = halt_problems(result, "flip1", HALT_CEILING, ant)
    error = ml.model_loop.fp32(after["ADAPT_ERR"])
    if not error > 1.0e-4:
        problems.append(f"step 1: ADAPT_ERR {error:.3e} is not above the ceiling")
    if after["ADAPT_ROLLBK"] != 1 or bank(after) != bank(start):
        problems.append(f"step 1: ADAPT_ROLLBK {after['ADAPT_ROLLBK']}, bank {bank(after)}, a landed rollback expected")
    if ml.stat_fields(result.regs("flip0")["ADAPT_STAT"])["halted"]:
        problems.append("step 0: the first capture has nothing to evaluate and must not halt")
    problems += not_processed(result, 2)
    assert not problems, "\n".join(problems)


def test_bank_changed_while_disabled(sim, hdfe_build):
    """Software takes the banks back in state 2 and flips them; re-enabled, the engine starts a new iteration.

    Halt reason 5 (the live bank is no longer the one the flip made live) has no stimulus at the ports:
    only engine flips change the bank while the engine owns, and giving the banks to software returns
    the iteration to state 0, so the next capture is not evaluated against a stale bank.
    """
    steps = [Step(), Step(rearm=2)]
    run, result, ant = run_loop(sim, hdfe_build, steps)
    first = result.regs("flip0")
    flipped = result.regs("rearm1")
    renewed = result.regs("flip1")
    problems = []
    if bank(flipped) == bank(first):
        problems.append("step 1: software's flip did not land while it owned the banks")
    if ml.stat_fields(first["ADAPT_STAT"])["state"] != 2:
        problems.append(f"step 0: ADAPT_STAT 0x{first['ADAPT_STAT']:08x}, state 2 expected after the landing")
    stat = ml.stat_fields(renewed["ADAPT_STAT"])
    if stat["halted"] or renewed["ADAPT_ROLLBK"] != 0 or renewed["ADAPT_ITER"] != 2:
        problems.append(f"step 1: ADAPT_STAT 0x{renewed['ADAPT_STAT']:08x}, ADAPT_ITER {renewed['ADAPT_ITER']}, "
                        f"ADAPT_ROLLBK {renewed['ADAPT_ROLLBK']}, a new iteration expected")
    assert not problems, "\n".join(problems)
