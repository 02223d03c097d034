import numpy as np

import hdfe_model_align as align
import measure_loop as ml
from measure_loop import LoopRun, Step

PHASE_IDLE = 0
PHASE_ALIGN = 1
PHASE_ACCUM = 2
PHASE_SOLVE = 3
PHASE_EVAL = 6
HALT_ROLLBACKS = 1
HALT_REFUSALS = 2
HALT_CEILING = 4
MATRIX_ONLY = 1
STATE_ROLLBACK = 4

# a rise of 0.001 times e0, which no evaluated update meets
TIGHT_MARGIN = ml.fp32_bits(1.0e-3)
# below the error power of every capture of the default PA
LOW_CEIL = ml.fp32_bits(1.0e-4)

LIMITS_ONE_ROLLBACK = 0x0040_0041
LIMITS_TWO_ROLLBACKS = 0x0040_0042
LIMITS_ONE_REFUSAL = 0x0040_0013
LIMITS_TWO_REFUSALS = 0x0040_0023


class LateRun(LoopRun):
    """Loop run whose bench keeps the length of every phase, so that a write can be placed at a phase's end."""

    def plusargs(self):
        return super().plusargs() + ["+PHASES=1"]


def run_loop(sim, build, steps, late=False, **options):
    ant = sim.params["NUM_ANT"] - 1
    run = (LateRun if late else LoopRun)(sim.folder / "files", build, [ant], steps, retry=0, **options)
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


def written_at_end(result, run, step, following):
    """The step's writes became visible in the last cycle of the phase, which ended when the run before predicts,
    and the run went on to the phase following (0 when it ended there)."""
    event = result.step_events("loop_late").get(step)
    if event is None or event.fields[1] != "placed":
        return [f"step {step}: the late writes could not be placed: {' '.join(event.fields) if event else 'no event'}"]
    placed = {key: int(value) for key, value in (item.split("=") for item in event.fields[2:])}
    print(f"step {step}: phase from cycle {placed['start']} to {placed['end']}, written in cycle {placed['written']}")
    problems = []
    if placed["end"] != placed["predicted"]:
        problems.append(f"step {step}: the phase ended in cycle {placed['end']}, {placed['predicted']} predicted "
                        f"from the run before")
    if placed["written"] != placed["end"] - 1:
        problems.append(f"step {step}: written in cycle {placed['written']}, the phase's last cycle "
                        f"{placed['end'] - 1} wanted")
    if placed["next"] != following:
        problems.append(f"step {step}: phase {placed['next']} after the writes, {following} expected")
    after = result.regs(f"set{step}")
    for name, value in run.steps[step].during.items():
        if after.get(name) != value:
            problems.append(f"step {step}: {name} reads {after.get(name)} after a write of 0x{value:08x}")
    return problems


def written_while_rollback_waits(result, run, step):
    """The step's writes came while its rollback waited for a sample, which then landed."""
    waiting = result.regs(f"waiting{step}")
    after = result.regs(f"set{step}")
    resumed = result.step_events("loop_resumed").get(step)
    problems = []
    stat = ml.stat_fields(waiting.get("ADAPT_STAT", 0))
    if stat["state"] != STATE_ROLLBACK or not waiting.get("COMMIT_STATUS", 0) & ml.ST_ENG_PENDING:
        problems.append(f"step {step}: ADAPT_STAT 0x{waiting.get('ADAPT_STAT', 0):08x}, COMMIT_STATUS "
                        f"0x{waiting.get('COMMIT_STATUS', 0):08x} before the writes, a rollback waiting expected")
    for name, value in run.steps[step].during.items():
        if after.get(name) != value:
            problems.append(f"step {step}: {name} reads {after.get(name)} after a write of 0x{value:08x}")
    if ml.stat_fields(after.get("ADAPT_STAT", 0))["state"] != STATE_ROLLBACK:
        problems.append(f"step {step}: ADAPT_STAT 0x{after.get('ADAPT_STAT', 0):08x} after the writes, the "
                        f"rollback should still wait")
    if resumed is None or resumed.fields[2] != "1":
        problems.append(f"step {step}: the rollback did not land once the input resumed")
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


def margin_outcome(result, run, ant, errors):
    """Step 1 keeps the update of step 0 under the default margin, step 2 rolls back under the tight one."""
    problems = []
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
    return problems


def test_margin_written_in_run(sim, hdfe_build):
    """ADAPT_MARGIN written in the evaluating run's alignment: that run keeps its update, the next rolls back."""
    steps = [Step(), Step(event="settings", phase=PHASE_ALIGN, during={"ADAPT_MARGIN": TIGHT_MARGIN}), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps)
    errors, problems = errors_match(result, range(3))
    problems += written_in_run(result, run, 1)
    problems += margin_outcome(result, run, ant, errors)
    assert not problems, "\n".join(problems)


def test_margin_written_before_evaluation(sim, hdfe_build):
    """ADAPT_MARGIN written in the last cycle of the evaluating run's alignment, the cycle before the evaluation."""
    steps = [Step(), Step(event="settings_end", phase=PHASE_ALIGN, during={"ADAPT_MARGIN": TIGHT_MARGIN}), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps, late=True)
    errors, problems = errors_match(result, range(3))
    problems += written_at_end(result, run, 1, PHASE_EVAL)
    problems += margin_outcome(result, run, ant, errors)
    assert not problems, "\n".join(problems)


def ceil_outcome(result, run, ant, errors):
    """Step 1 keeps the update of step 0 under the default ceiling, step 2 halts on the low one."""
    problems = []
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
    return problems


def test_ceil_written_in_run(sim, hdfe_build):
    """ADAPT_CEIL written in the evaluating run's alignment: that run keeps its update, the next halts on it."""
    steps = [Step(), Step(event="settings", phase=PHASE_ALIGN, during={"ADAPT_CEIL": LOW_CEIL}), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps)
    errors, problems = errors_match(result, range(3))
    problems += written_in_run(result, run, 1)
    problems += ceil_outcome(result, run, ant, errors)
    assert not problems, "\n".join(problems)


def test_ceil_written_before_evaluation(sim, hdfe_build):
    """ADAPT_CEIL written in the last cycle of the evaluating run's alignment, the cycle before the evaluation."""
    steps = [Step(), Step(event="settings_end", phase=PHASE_ALIGN, during={"ADAPT_CEIL": LOW_CEIL}), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps, late=True)
    errors, problems = errors_match(result, range(3))
    problems += written_at_end(result, run, 1, PHASE_EVAL)
    problems += ceil_outcome(result, run, ant, errors)
    assert not problems, "\n".join(problems)


def test_ceil_written_before_rollback_lands(sim, hdfe_build):
    """ADAPT_CEIL raised while the rollback of an update above the low ceiling waits: the landing still halts the
    antenna on the ceiling the run took. After the re-enable the next evaluation keeps its update under the new one."""
    steps = [Step(), Step(event="settings_rollback", during={"ADAPT_CEIL": ml.DEFAULTS["ADAPT_CEIL"]}),
             Step(rearm=True), Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps, engine={"ADAPT_CEIL": LOW_CEIL})
    errors, problems = errors_match(result, range(4))
    problems += written_while_rollback_waits(result, run, 1)
    margin = ml.DEFAULTS["ADAPT_MARGIN"]
    high = ml.DEFAULTS["ADAPT_CEIL"]
    first = (kept(errors[1], errors[0], margin, LOW_CEIL), kept(errors[1], errors[0], margin, high))
    second = (kept(errors[3], errors[2], margin, high), kept(errors[3], errors[2], margin, LOW_CEIL))
    print(f"error powers {[f'{ml.fp32_value(e):.3e}' for e in errors.values()]}, "
          f"kept in run 1 {first}, in run 3 {second} (taken value, other value)")
    assert first == (False, True) and second == (True, False), \
        "the chosen ceilings do not give different outcomes in the model"
    assert_accepted(result, run, (0, 2))

    start = result.regs(f"start_a{ant}")
    updated = result.regs("flip0")
    halted = result.regs(f"resumed{1}")
    if updated["ADAPT_ITER"] != 1 or bank(updated) == bank(start):
        problems.append(f"step 0: ADAPT_ITER {updated['ADAPT_ITER']}, the first update did not land")
    stat = ml.stat_fields(halted["ADAPT_STAT"])
    if halted["ADAPT_ROLLBK"] != 1 or bank(halted) != bank(start) or halted["ADAPT_ERR"] != errors[1]:
        problems.append(f"step 1: ADAPT_ROLLBK {halted['ADAPT_ROLLBK']}, bank {bank(halted)}, ADAPT_ERR "
                        f"0x{halted['ADAPT_ERR']:08x} (model 0x{errors[1]:08x}), a landed rollback expected")
    if not stat["halted"] or stat["reason"] != HALT_CEILING:
        problems.append(f"step 1: ADAPT_STAT 0x{halted['ADAPT_STAT']:08x}, halt reason {HALT_CEILING} on the "
                        f"ceiling the run took expected")
    renewed = result.regs("flip2")
    if ml.stat_fields(renewed["ADAPT_STAT"])["halted"] or renewed["ADAPT_ITER"] != 2:
        problems.append(f"step 2: ADAPT_STAT 0x{renewed['ADAPT_STAT']:08x}, ADAPT_ITER {renewed['ADAPT_ITER']}, "
                        f"a new iteration after the re-enable expected")
    again = result.regs("flip3")
    stat = ml.stat_fields(again["ADAPT_STAT"])
    if again["ADAPT_ROLLBK"] != 1 or again["ADAPT_ITER"] != 3 or stat["halted"]:
        problems.append(f"step 3: ADAPT_ROLLBK {again['ADAPT_ROLLBK']}, ADAPT_ITER {again['ADAPT_ITER']}, "
                        f"ADAPT_STAT 0x{again['ADAPT_STAT']:08x}, the update kept under the written ceiling "
                        f"expected")
    if again["ADAPT_ERR"] != errors[3]:
        problems.append(f"step 3: ADAPT_ERR 0x{again['ADAPT_ERR']:08x}, model 0x{errors[3]:08x}")
    assert not problems, "\n".join(problems)


def rollback_limit_outcome(result, run, ant, errors, halted_label):
    """Step 1 rolls back and halts on the limit of one, step 3 rolls back without a halt under the limit of two."""
    problems = []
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

    rolled = result.regs(halted_label)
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
    return problems


def test_rollback_limit_written_in_run(sim, hdfe_build):
    """A rollback limit raised during the evaluating run: that run's rollback halts on the old limit, the next not."""
    steps = [Step(), Step(event="settings", phase=PHASE_ALIGN, during={"ADAPT_LIMITS": LIMITS_TWO_ROLLBACKS}),
             Step(rearm=True), Step()]
    engine = {"ADAPT_MARGIN": TIGHT_MARGIN, "ADAPT_LIMITS": LIMITS_ONE_ROLLBACK}
    run, result, ant = run_loop(sim, hdfe_build, steps, engine=engine)
    errors, problems = errors_match(result, range(4))
    problems += written_in_run(result, run, 1)
    problems += rollback_limit_outcome(result, run, ant, errors, "flip1")
    assert not problems, "\n".join(problems)


def test_rollback_limit_written_before_landing(sim, hdfe_build):
    """A rollback limit raised while the evaluating run's rollback waits for a sample: its landing still halts on
    the old limit, and the next rollback does not halt."""
    steps = [Step(), Step(event="settings_rollback", during={"ADAPT_LIMITS": LIMITS_TWO_ROLLBACKS}),
             Step(rearm=True), Step()]
    engine = {"ADAPT_MARGIN": TIGHT_MARGIN, "ADAPT_LIMITS": LIMITS_ONE_ROLLBACK}
    run, result, ant = run_loop(sim, hdfe_build, steps, engine=engine)
    errors, problems = errors_match(result, range(4))
    problems += written_while_rollback_waits(result, run, 1)
    problems += rollback_limit_outcome(result, run, ant, errors, "resumed1")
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


def test_refusal_limit_written_before_solve(sim, hdfe_build):
    """A refusal limit lowered from four to one in the last cycle of the second run's accumulation: that run's
    refusal, the second in a row, does not halt, and the third run's does."""
    steps = [Step(), Step(event="settings_end", phase=PHASE_ACCUM, during={"ADAPT_LIMITS": LIMITS_ONE_REFUSAL}),
             Step()]
    old = ml.DEFAULTS["ADAPT_LIMITS"]
    run, result, ant = run_loop(sim, hdfe_build, steps, late=True, engine={"ADAPT_MIN_N": 0xFFFF})
    problems = written_at_end(result, run, 1, PHASE_SOLVE)
    accepted = [step for step in range(3) if solver_accepts(result, run, step)]
    assert not accepted, f"the model accepts the matrices of steps {accepted}, so no refusal is tested"

    # the refusal of run n is the (n + 1)-th in a row
    runs = [(halts_on_refusal(1, old), halts_on_refusal(1, LIMITS_ONE_REFUSAL)),
            (halts_on_refusal(2, old), halts_on_refusal(2, LIMITS_ONE_REFUSAL)),
            (halts_on_refusal(3, LIMITS_ONE_REFUSAL), halts_on_refusal(3, old))]
    assert runs[1] == (False, True) and runs[2] == (True, False), \
        "the chosen limits do not give different outcomes in the model"

    for step in range(3):
        regs = result.regs(f"flip{step}")
        stat = ml.stat_fields(regs["ADAPT_STAT"])
        if regs["ADAPT_REFUSE"] != step + 1 or stat["refusals"] != step + 1:
            problems.append(f"step {step}: ADAPT_REFUSE {regs['ADAPT_REFUSE']}, ADAPT_STAT "
                            f"0x{regs['ADAPT_STAT']:08x}, {step + 1} refusals in a row expected")
        halted = runs[step][0]
        if bool(stat["halted"]) != halted or (halted and stat["reason"] != HALT_REFUSALS):
            problems.append(f"step {step}: ADAPT_STAT 0x{regs['ADAPT_STAT']:08x}, "
                            + (f"halt reason {HALT_REFUSALS}" if halted else "no halt")
                            + " under the limit the run took expected")
    assert not problems, "\n".join(problems)


def coef_status(result, label):
    _, entries = result.coefs(label)
    return entries[63][0]


def mode_outcome(result, run, ant, errors, first):
    """Step first is a full run with an update, step first + 1 a matrix-only run, the step after a full run that
    keeps the update and lands a new one."""
    problems = []
    matrix_step, last = first + 1, first + 2
    before = result.regs(f"flip{first - 1}") if first else result.regs(f"start_a{ant}")
    full = result.regs(f"flip{first}")
    matrix = result.regs(f"flip{matrix_step}")
    matrix_done = result.regs(f"done{matrix_step}")
    back = result.regs(f"flip{last}")
    iterations = before["ADAPT_ITER"]
    if full["ADAPT_ITER"] != iterations + 1 or bank(full) == bank(before) or full["EPOCH"] != before["EPOCH"] + 1:
        problems.append(f"step {first}: ADAPT_ITER {full['ADAPT_ITER']}, EPOCH {before['EPOCH']} -> {full['EPOCH']}, "
                        f"a full run with a landed update expected")
    labels = [f"{first - 1}" if first else f"start_a{ant}", f"{first}", f"{matrix_step}", f"{last}"]
    status = [coef_status(result, label) for label in labels]
    if status[1] & 0xFFFF != (status[0] + 1) & 0xFFFF or not status[1] >> 16 & 1:
        problems.append(f"step {first}: coefficient status 0x{status[0]:08x} -> 0x{status[1]:08x}, one solve expected")
    if matrix["ADAPT_ITER"] != iterations + 1 or matrix["EPOCH"] != full["EPOCH"] or bank(matrix) != bank(full):
        problems.append(f"step {matrix_step}: ADAPT_ITER {matrix['ADAPT_ITER']}, EPOCH {full['EPOCH']} -> "
                        f"{matrix['EPOCH']}, a matrix-only run expected")
    if status[2] != status[1]:
        problems.append(f"step {matrix_step}: coefficient status 0x{status[1]:08x} -> 0x{status[2]:08x}, no solve "
                        f"expected")
    if not matrix_done["ENG_STATUS"] & 2 or not matrix_done["IRQ_STATUS"] & ml.IRQ_MATRIX:
        problems.append(f"step {matrix_step}: ENG_STATUS 0x{matrix_done['ENG_STATUS']:08x}, the matrix of the "
                        f"capture expected")
    stat = ml.stat_fields(matrix["ADAPT_STAT"])
    if stat["state"] != 2 or matrix["ADAPT_ROLLBK"] != 0 or matrix["ADAPT_ERR"] != full["ADAPT_ERR"]:
        problems.append(f"step {matrix_step}: ADAPT_STAT 0x{matrix['ADAPT_STAT']:08x}, ADAPT_ERR "
                        f"0x{matrix['ADAPT_ERR']:08x}, the landed update still waiting for its evaluation expected")
    if back["ADAPT_ITER"] != iterations + 2 or bank(back) != bank(before) or back["ADAPT_ROLLBK"] != 0:
        problems.append(f"step {last}: ADAPT_ITER {back['ADAPT_ITER']}, ADAPT_ROLLBK {back['ADAPT_ROLLBK']}, "
                        f"bank {bank(back)}, a full run that keeps the update and lands a new one expected")
    if back["ADAPT_ERR"] != errors[last]:
        problems.append(f"step {last}: ADAPT_ERR 0x{back['ADAPT_ERR']:08x}, model 0x{errors[last]:08x}")
    if status[3] & 0xFFFF != (status[2] + 1) & 0xFFFF or not status[3] >> 16 & 1:
        problems.append(f"step {last}: coefficient status 0x{status[2]:08x} -> 0x{status[3]:08x}, one solve expected")
    return problems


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
    problems += mode_outcome(result, run, ant, errors, 0)
    assert not problems, "\n".join(problems)


def test_mode_written_before_accumulation_ends(sim, hdfe_build):
    """ENG_CTRL written in the last cycle of the accumulation, where a run decides between the solve and its end:
    matrix-only set in a full run that evaluates an update, cleared in the matrix-only run after it."""
    steps = [Step(),
             Step(event="settings_end", phase=PHASE_ACCUM, during={"ENG_CTRL": MATRIX_ONLY}),
             Step(event="settings_end", phase=PHASE_ACCUM, during={"ENG_CTRL": 0}),
             Step()]
    run, result, ant = run_loop(sim, hdfe_build, steps, late=True)
    errors, problems = errors_match(result, range(4))
    problems += written_at_end(result, run, 1, PHASE_SOLVE)
    problems += written_at_end(result, run, 2, PHASE_IDLE)

    # step 1 keeps the update of step 0, step 3 that of step 1, and a full run of step 2 would update too
    margin = ml.DEFAULTS["ADAPT_MARGIN"]
    ceiling = ml.DEFAULTS["ADAPT_CEIL"]
    assert_accepted(result, run, range(4))
    rolled = [step for step, reference in ((1, 0), (2, 1), (3, 1))
              if not kept(errors[step], errors[reference], margin, ceiling)]
    assert not rolled, f"the model rolls back the update in steps {rolled}, so a full run there would not iterate"
    first = result.regs("flip0")
    if first["ADAPT_ITER"] != 1 or ml.stat_fields(first["ADAPT_STAT"])["state"] != 2:
        problems.append(f"step 0: ADAPT_ITER {first['ADAPT_ITER']}, ADAPT_STAT 0x{first['ADAPT_STAT']:08x}, "
                        f"a landed update expected")
    evaluated = result.regs("flip1")
    if evaluated["ADAPT_ERR"] != errors[1] or evaluated["ADAPT_ROLLBK"] != 0:
        problems.append(f"step 1: ADAPT_ERR 0x{evaluated['ADAPT_ERR']:08x} (model 0x{errors[1]:08x}), "
                        f"ADAPT_ROLLBK {evaluated['ADAPT_ROLLBK']}, the update of step 0 kept expected")
    problems += mode_outcome(result, run, ant, errors, 1)
    assert not problems, "\n".join(problems)
