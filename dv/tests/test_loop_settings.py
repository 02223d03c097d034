import numpy as np

import hdfe_model_align as align
import measure_loop as ml
from measure_loop import LoopRun, Step

PHASE_ALIGN = 1
HALT_ROLLBACKS = 1
HALT_REFUSALS = 2
HALT_CEILING = 4
MATRIX_ONLY = 1

# a rise of 0.001 times e0, which no evaluated update meets
TIGHT_MARGIN = ml.fp32_bits(1.0e-3)
# below the error power of every capture of the default PA
LOW_CEIL = ml.fp32_bits(1.0e-4)

LIMITS_ONE_ROLLBACK = 0x0040_0041
LIMITS_TWO_ROLLBACKS = 0x0040_0042
LIMITS_ONE_REFUSAL = 0x0040_0013
LIMITS_TWO_REFUSALS = 0x0040_0023


def run_loop(sim, build, steps, **options):
    ant = sim.params["NUM_ANT"] - 1
    run = LoopRun(sim.folder / "files", build, [ant], steps, retry=0, **options)
    result = run.run(sim)
    assert result.passed, result.summary()
    return run, result, ant


def bank(regs):
    return (regs["COMMIT_STATUS"] >> 4) & 1


def setting(run, step_index, name):
    """Engine register value that the step's run takes: the writes before its capture and during earlier runs."""
    value = run.engine.get(name, ml.DEFAULTS.get(name, 0))
    for index, step in enumerate(run.steps[:step_index + 1]):
        value = step.pre.get(name, value)
        if index < step_index:
            value = step.during.get(name, value)
    return value


def model_error(result, step):
    """ALIGN_ERR of the step's capture from the bit-exact alignment model."""
    x_words, u_words, y_words = result.capture(f"{step}")
    found = align.align(x_words, u_words, y_words)
    return None if found.fail else found.err


def kept(error, reference, margin, ceiling):
    """Evaluation outcome: e at most e0 times the margin and at most the ceiling, compared as FP32 bit patterns."""
    product = ml.model_loop.f_mul(np.float32(ml.fp32_value(reference)), np.float32(ml.fp32_value(margin)))
    return error <= align.fp32_bits(float(product)) and error <= ceiling


def halts_on_rollback(count, limits):
    limit = limits & 0xF
    return limit != 0 and count >= limit


def halts_on_refusal(count, limits):
    limit = (limits >> 4) & 0xF
    return limit != 0 and count >= limit


def solver_accepts(result, run, step):
    entries = result.matrix(f"{step}")
    outcome = ml.model_loop.solver_outcome(entries, run.table.num_coef, setting(run, step, "ADAPT_DELTA"),
                                           setting(run, step, "ADAPT_PIVOT"), setting(run, step, "ADAPT_MIN_E"),
                                           setting(run, step, "ADAPT_MIN_N") & 0xFFFF)
    return outcome.reason == 0


def assert_accepted(result, run, steps):
    """The model solver accepts the matrix of every step that starts a new iteration."""
    refused = [step for step in steps if not solver_accepts(result, run, step)]
    assert not refused, f"the model refuses the matrices of steps {refused}, so no iteration follows them"


def written_in_run(result, run, step):
    """The settings event of the step wrote while the run was in alignment, and the registers read back."""
    before = result.regs(f"ev{step}")
    after = result.regs(f"set{step}")
    if "ENG_STATUS" not in after:
        return [f"step {step}: the settings were never written (no alignment phase seen)"]
    problems = []
    if not before["ENG_STATUS"] & 1 or (before["ENG_STATUS"] >> 8) & 0xF != PHASE_ALIGN:
        problems.append(f"step {step}: ENG_STATUS 0x{before['ENG_STATUS']:08x} before the writes, "
                        f"alignment expected")
    if not after["ENG_STATUS"] & 1 or after["ENG_STATUS"] & 0x30 != before["ENG_STATUS"] & 0x30:
        problems.append(f"step {step}: ENG_STATUS 0x{after['ENG_STATUS']:08x} after the writes, "
                        f"the same run expected")
    for name, value in run.steps[step].during.items():
        if after.get(name) != value:
            problems.append(f"step {step}: {name} reads {after.get(name)} after a write of 0x{value:08x}")
    return problems


def errors_match(result, steps):
    """Model error power of each step's capture, checked against ALIGN_ERR."""
    errors = {}
    problems = []
    for step in steps:
        error = model_error(result, step)
        seen = result.regs(f"done{step}")["ALIGN_ERR"]
        if error is None or error != seen:
            problems.append(f"step {step}: ALIGN_ERR 0x{seen:08x}, model {error}")
        errors[step] = seen if error is None else error
    return errors, problems


def test_margin_written_in_run(sim, hdfe_build):
    """ADAPT_MARGIN written in the evaluating run's alignment: that run keeps its update, the next rolls back."""
    steps = [Step(), Step(event="settings", phase=PHASE_ALIGN, during={"ADAPT_MARGIN": TIGHT_MARGIN}), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps)
    errors, problems = errors_match(result, range(3))
    problems += written_in_run(result, run, 1)
    ceiling = ml.DEFAULTS["ADAPT_CEIL"]
    old = ml.DEFAULTS["ADAPT_MARGIN"]

    # step 1 evaluates the update of capture 0, step 2 that of capture 1
    first = (kept(errors[1], errors[0], old, ceiling), kept(errors[1], errors[0], TIGHT_MARGIN, ceiling))
    second = (kept(errors[2], errors[1], TIGHT_MARGIN, ceiling), kept(errors[2], errors[1], old, ceiling))
    print(f"error powers {[f'{ml.fp32_value(e):.3e}' for e in errors.values()]}, "
          f"kept in run 1 {first}, in run 2 {second} (taken value, other value)")
    assert first == (True, False) and second == (False, True), \
        "the chosen margins do not give different outcomes in the model"
    assert_accepted(result, run, (0, 1))

    start = result.regs(f"start_a{ant}")
    updated = result.regs("flip0")
    evaluated = result.regs("flip1")
    rolled = result.regs("flip2")
    if updated["ADAPT_ITER"] != 1 or bank(updated) == bank(start):
        problems.append(f"step 0: ADAPT_ITER {updated['ADAPT_ITER']}, the first update did not land")
    if evaluated["ADAPT_ROLLBK"] != 0 or evaluated["ADAPT_ITER"] != 2 or bank(evaluated) != bank(start):
        problems.append(f"step 1: ADAPT_ROLLBK {evaluated['ADAPT_ROLLBK']}, ADAPT_ITER {evaluated['ADAPT_ITER']}, "
                        f"bank {bank(evaluated)}, the update kept under the margin the run took and a new one "
                        f"landed expected")
    if evaluated["ADAPT_ERR"] != errors[1]:
        problems.append(f"step 1: ADAPT_ERR 0x{evaluated['ADAPT_ERR']:08x}, model 0x{errors[1]:08x}")
    if rolled["ADAPT_ROLLBK"] != 1 or rolled["ADAPT_ITER"] != 2 or bank(rolled) != bank(updated):
        problems.append(f"step 2: ADAPT_ROLLBK {rolled['ADAPT_ROLLBK']}, ADAPT_ITER {rolled['ADAPT_ITER']}, "
                        f"bank {bank(rolled)}, a rollback under the written margin expected")
    if rolled["ADAPT_ERR"] != errors[2]:
        problems.append(f"step 2: ADAPT_ERR 0x{rolled['ADAPT_ERR']:08x}, model 0x{errors[2]:08x}")
    stat = ml.stat_fields(rolled["ADAPT_STAT"])
    if stat["state"] != 0 or stat["halted"] or stat["rollbacks"] != 1:
        problems.append(f"step 2: ADAPT_STAT 0x{rolled['ADAPT_STAT']:08x}")
    assert not problems, "\n".join(problems)


def test_ceil_written_in_run(sim, hdfe_build):
    """ADAPT_CEIL written in the evaluating run's alignment: that run keeps its update, the next halts on it."""
    steps = [Step(), Step(event="settings", phase=PHASE_ALIGN, during={"ADAPT_CEIL": LOW_CEIL}), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps)
    errors, problems = errors_match(result, range(3))
    problems += written_in_run(result, run, 1)
    margin = ml.DEFAULTS["ADAPT_MARGIN"]
    old = ml.DEFAULTS["ADAPT_CEIL"]

    first = (kept(errors[1], errors[0], margin, old), kept(errors[1], errors[0], margin, LOW_CEIL))
    second = (kept(errors[2], errors[1], margin, LOW_CEIL), kept(errors[2], errors[1], margin, old))
    print(f"error powers {[f'{ml.fp32_value(e):.3e}' for e in errors.values()]}, "
          f"kept in run 1 {first}, in run 2 {second} (taken value, other value)")
    assert first == (True, False) and second == (False, True), \
        "the chosen ceilings do not give different outcomes in the model"
    assert_accepted(result, run, (0, 1))

    start = result.regs(f"start_a{ant}")
    updated = result.regs("flip0")
    evaluated = result.regs("flip1")
    halted = result.regs("flip2")
    if updated["ADAPT_ITER"] != 1 or bank(updated) == bank(start):
        problems.append(f"step 0: ADAPT_ITER {updated['ADAPT_ITER']}, the first update did not land")
    stat = ml.stat_fields(evaluated["ADAPT_STAT"])
    if evaluated["ADAPT_ROLLBK"] != 0 or evaluated["ADAPT_ITER"] != 2 or stat["halted"]:
        problems.append(f"step 1: ADAPT_ROLLBK {evaluated['ADAPT_ROLLBK']}, ADAPT_ITER {evaluated['ADAPT_ITER']}, "
                        f"ADAPT_STAT 0x{evaluated['ADAPT_STAT']:08x}, the update kept under the ceiling the run "
                        f"took expected")
    stat = ml.stat_fields(halted["ADAPT_STAT"])
    if halted["ADAPT_ROLLBK"] != 1 or bank(halted) != bank(updated):
        problems.append(f"step 2: ADAPT_ROLLBK {halted['ADAPT_ROLLBK']}, bank {bank(halted)}, a landed rollback "
                        f"under the written ceiling expected")
    if not stat["halted"] or stat["reason"] != HALT_CEILING:
        problems.append(f"step 2: ADAPT_STAT 0x{halted['ADAPT_STAT']:08x}, halt reason {HALT_CEILING} expected")
    if halted["ADAPT_ERR"] != errors[2]:
        problems.append(f"step 2: ADAPT_ERR 0x{halted['ADAPT_ERR']:08x}, model 0x{errors[2]:08x}")
    assert not problems, "\n".join(problems)


def test_rollback_limit_written_in_run(sim, hdfe_build):
    """A rollback limit raised during the evaluating run: that run's rollback halts on the old limit, the next not."""
    steps = [Step(), Step(event="settings", phase=PHASE_ALIGN, during={"ADAPT_LIMITS": LIMITS_TWO_ROLLBACKS}),
             Step(rearm=True), Step()]
    engine = {"ADAPT_MARGIN": TIGHT_MARGIN, "ADAPT_LIMITS": LIMITS_ONE_ROLLBACK}
    run, result, ant = run_loop(sim, hdfe_build, steps, engine=engine)
    errors, problems = errors_match(result, range(4))
    problems += written_in_run(result, run, 1)
    ceiling = ml.DEFAULTS["ADAPT_CEIL"]
    kept_updates = [step for step, reference in ((1, 0), (3, 2))
                    if kept(errors[step], errors[reference], TIGHT_MARGIN, ceiling)]
    assert not kept_updates, f"the model keeps the updates evaluated in steps {kept_updates}, so no rollback is tested"
    assert_accepted(result, run, (0, 2))

    # one consecutive rollback in each evaluating run, the re-enable between them clears the count
    first = (halts_on_rollback(1, LIMITS_ONE_ROLLBACK), halts_on_rollback(1, LIMITS_TWO_ROLLBACKS))
    second = (halts_on_rollback(1, LIMITS_TWO_ROLLBACKS), halts_on_rollback(1, LIMITS_ONE_ROLLBACK))
    assert first == (True, False) and second == (False, True), \
        "the chosen limits do not give different outcomes in the model"

    rolled = result.regs("flip1")
    stat = ml.stat_fields(rolled["ADAPT_STAT"])
    if rolled["ADAPT_ROLLBK"] != 1 or stat["rollbacks"] != 1:
        problems.append(f"step 1: ADAPT_ROLLBK {rolled['ADAPT_ROLLBK']}, ADAPT_STAT 0x{rolled['ADAPT_STAT']:08x}, "
                        f"one rollback expected")
    if not stat["halted"] or stat["reason"] != HALT_ROLLBACKS:
        problems.append(f"step 1: ADAPT_STAT 0x{rolled['ADAPT_STAT']:08x}, halt reason {HALT_ROLLBACKS} on the "
                        f"limit the run took expected")
    renewed = result.regs("flip2")
    if ml.stat_fields(renewed["ADAPT_STAT"])["halted"] or renewed["ADAPT_ITER"] != 2:
        problems.append(f"step 2: ADAPT_STAT 0x{renewed['ADAPT_STAT']:08x}, ADAPT_ITER {renewed['ADAPT_ITER']}, "
                        f"a new iteration after the re-enable expected")
    again = result.regs("flip3")
    stat = ml.stat_fields(again["ADAPT_STAT"])
    if again["ADAPT_ROLLBK"] != 2 or stat["rollbacks"] != 1 or bank(again) != bank(renewed) ^ 1:
        problems.append(f"step 3: ADAPT_ROLLBK {again['ADAPT_ROLLBK']}, ADAPT_STAT 0x{again['ADAPT_STAT']:08x}, "
                        f"a landed rollback expected")
    if stat["halted"]:
        problems.append(f"step 3: ADAPT_STAT 0x{again['ADAPT_STAT']:08x}, no halt under the written limit expected")
    assert not problems, "\n".join(problems)


def test_refusal_limit_written_in_run(sim, hdfe_build):
    """A refusal limit raised during a run: that run's refusal halts on the old limit, the next run's does not."""
    steps = [Step(event="settings", phase=PHASE_ALIGN, during={"ADAPT_LIMITS": LIMITS_TWO_REFUSALS}),
             Step(rearm=True)]
    engine = {"ADAPT_MIN_N": 0xFFFF, "ADAPT_LIMITS": LIMITS_ONE_REFUSAL}
    run, result, ant = run_loop(sim, hdfe_build, steps, engine=engine)
    problems = written_in_run(result, run, 0)
    accepted = [step for step in range(2) if solver_accepts(result, run, step)]
    assert not accepted, f"the model accepts the matrices of steps {accepted}, so no refusal is tested"

    first = (halts_on_refusal(1, LIMITS_ONE_REFUSAL), halts_on_refusal(1, LIMITS_TWO_REFUSALS))
    second = (halts_on_refusal(1, LIMITS_TWO_REFUSALS), halts_on_refusal(1, LIMITS_ONE_REFUSAL))
    assert first == (True, False) and second == (False, True), \
        "the chosen limits do not give different outcomes in the model"

    refused = result.regs("flip0")
    stat = ml.stat_fields(refused["ADAPT_STAT"])
    if refused["ADAPT_REFUSE"] != 1 or stat["refusals"] != 1:
        problems.append(f"step 0: ADAPT_REFUSE {refused['ADAPT_REFUSE']}, ADAPT_STAT 0x{refused['ADAPT_STAT']:08x}")
    if not stat["halted"] or stat["reason"] != HALT_REFUSALS:
        problems.append(f"step 0: ADAPT_STAT 0x{refused['ADAPT_STAT']:08x}, halt reason {HALT_REFUSALS} on the "
                        f"limit the run took expected")
    again = result.regs("flip1")
    stat = ml.stat_fields(again["ADAPT_STAT"])
    if again["ADAPT_REFUSE"] != 2 or stat["refusals"] != 1:
        problems.append(f"step 1: ADAPT_REFUSE {again['ADAPT_REFUSE']}, ADAPT_STAT 0x{again['ADAPT_STAT']:08x}, "
                        f"a refusal after the re-enable expected")
    if stat["halted"]:
        problems.append(f"step 1: ADAPT_STAT 0x{again['ADAPT_STAT']:08x}, no halt under the written limit expected")
    assert not problems, "\n".join(problems)


def coef_status(result, label):
    _, entries = result.coefs(label)
    return entries[63][0]


def test_mode_written_in_run(sim, hdfe_build):
    """ENG_CTRL matrix-only set in a full run and cleared in a matrix-only run: each run keeps the mode it took."""
    steps = [Step(event="settings", phase=PHASE_ALIGN, during={"ENG_CTRL": MATRIX_ONLY}),
             Step(event="settings", phase=PHASE_ALIGN, during={"ENG_CTRL": 0}),
             Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps)
    errors, problems = errors_match(result, range(3))
    problems += written_in_run(result, run, 0)
    problems += written_in_run(result, run, 1)

    # a full run of each capture would request a flip: the solver accepts, and step 1 and 2 keep the update
    margin = ml.DEFAULTS["ADAPT_MARGIN"]
    ceiling = ml.DEFAULTS["ADAPT_CEIL"]
    assert_accepted(result, run, range(3))
    rolled = [step for step in (1, 2) if not kept(errors[step], errors[0], margin, ceiling)]
    assert not rolled, f"the model rolls back the update in steps {rolled}, so a full run there would not iterate"

    start = result.regs(f"start_a{ant}")
    full = result.regs("flip0")
    matrix = result.regs("flip1")
    matrix_done = result.regs("done1")
    back = result.regs("flip2")
    if full["ADAPT_ITER"] != 1 or bank(full) == bank(start) or full["EPOCH"] != start["EPOCH"] + 1:
        problems.append(f"step 0: ADAPT_ITER {full['ADAPT_ITER']}, EPOCH {start['EPOCH']} -> {full['EPOCH']}, "
                        f"a full run with a landed update expected")
    status = [coef_status(result, label) for label in (f"start_a{ant}", "0", "1", "2")]
    if status[1] & 0xFFFF != (status[0] + 1) & 0xFFFF or not status[1] >> 16 & 1:
        problems.append(f"step 0: coefficient status 0x{status[0]:08x} -> 0x{status[1]:08x}, one solve expected")
    if matrix["ADAPT_ITER"] != 1 or matrix["EPOCH"] != full["EPOCH"] or bank(matrix) != bank(full):
        problems.append(f"step 1: ADAPT_ITER {matrix['ADAPT_ITER']}, EPOCH {full['EPOCH']} -> {matrix['EPOCH']}, "
                        f"a matrix-only run expected")
    if status[2] != status[1]:
        problems.append(f"step 1: coefficient status 0x{status[1]:08x} -> 0x{status[2]:08x}, no solve expected")
    if not matrix_done["ENG_STATUS"] & 2 or not matrix_done["IRQ_STATUS"] & ml.IRQ_MATRIX:
        problems.append(f"step 1: ENG_STATUS 0x{matrix_done['ENG_STATUS']:08x}, the matrix of the capture expected")
    stat = ml.stat_fields(matrix["ADAPT_STAT"])
    if stat["state"] != 2 or matrix["ADAPT_ROLLBK"] != 0 or matrix["ADAPT_ERR"] != full["ADAPT_ERR"]:
        problems.append(f"step 1: ADAPT_STAT 0x{matrix['ADAPT_STAT']:08x}, ADAPT_ERR 0x{matrix['ADAPT_ERR']:08x}, "
                        f"the landed update still waiting for its evaluation expected")
    if back["ADAPT_ITER"] != 2 or bank(back) != bank(start) or back["ADAPT_ROLLBK"] != 0:
        problems.append(f"step 2: ADAPT_ITER {back['ADAPT_ITER']}, ADAPT_ROLLBK {back['ADAPT_ROLLBK']}, "
                        f"bank {bank(back)}, a full run that keeps the update and lands a new one expected")
    if back["ADAPT_ERR"] != errors[2]:
        problems.append(f"step 2: ADAPT_ERR 0x{back['ADAPT_ERR']:08x}, model 0x{errors[2]:08x}")
    if status[3] & 0xFFFF != (status[2] + 1) & 0xFFFF or not status[3] >> 16 & 1:
        problems.append(f"step 2: coefficient status 0x{status[2]:08x} -> 0x{status[3]:08x}, one solve expected")
    assert not problems, "\n".join(problems)
