import numpy as np

import hdfe_model as hm
import hdfe_model_align as align
import measure_loop as ml
from measure_loop import LoopRun, Step
from test_loop_idle_ant import HELD, Action, IdleRun, check_landing, check_pending

PHASE_BUILD = 4
STATE_IDLE = 0
STATE_LANDED = 2
HALTED = 1 << 4
CLAIM = 1 << 5
STAT_CLEARED = 0x00FF_0F17
LUT_BEATS = hm.LUT_ENTRIES // 4
# cycles the bench watches for a flip request after the reset
FLIP_LIMIT = 8000


class HeldRun(IdleRun):
    """Idle-antenna actions in a run that goes on for all its steps after the last action is taken."""

    def plusargs(self):
        return [arg for arg in super().plusargs() if not arg.startswith("+ACTS=")]


def bank(regs):
    return (regs["COMMIT_STATUS"] >> 4) & 1


def stat(regs):
    return regs["ADAPT_STAT"] & (7 | HALTED | CLAIM)


def model_errors(result, steps):
    """ALIGN_ERR of each step's capture from the bit-exact alignment model, checked against the register."""
    errors = {}
    problems = []
    for step in steps:
        x_words, u_words, y_words = result.capture(f"{step}")
        found = align.align(x_words, u_words, y_words)
        seen = result.regs(f"done{step}")["ALIGN_ERR"]
        if found.fail or found.err != seen:
            problems.append(f"step {step}: ALIGN_ERR 0x{seen:08x}, model {None if found.fail else found.err}")
        errors[step] = seen if found.fail else found.err
    return errors, problems


def kept(error, reference):
    """Evaluation under the default margin and ceiling, as FP32 bit patterns."""
    margin = ml.DEFAULTS["ADAPT_MARGIN"]
    product = ml.model_loop.f_mul(np.float32(ml.fp32_value(reference)), np.float32(ml.fp32_value(margin)))
    return error <= align.fp32_bits(float(product)) and error <= ml.DEFAULTS["ADAPT_CEIL"]


def new_iteration(result, step, before):
    """The capture of step starts a new iteration: no evaluation, an update that lands in state 2."""
    after = result.regs(f"flip{step}")
    problems = []
    if after["ADAPT_ERR"] != before["ADAPT_ERR"] or after["ADAPT_ROLLBK"] != before["ADAPT_ROLLBK"]:
        problems.append(f"step {step}: ADAPT_ERR 0x{before['ADAPT_ERR']:08x} -> 0x{after['ADAPT_ERR']:08x}, "
                        f"ADAPT_ROLLBK {before['ADAPT_ROLLBK']} -> {after['ADAPT_ROLLBK']}, the capture was "
                        f"evaluated, a new iteration expected")
    if after["ADAPT_ITER"] != before["ADAPT_ITER"] + 1 or bank(after) == bank(before) \
            or after["EPOCH"] != before["EPOCH"] + 1:
        problems.append(f"step {step}: ADAPT_ITER {before['ADAPT_ITER']} -> {after['ADAPT_ITER']}, EPOCH "
                        f"{before['EPOCH']} -> {after['EPOCH']}, bank {bank(before)} -> {bank(after)}, an update "
                        f"that lands expected")
    if stat(after) != STATE_LANDED:
        problems.append(f"step {step}: ADAPT_STAT 0x{after['ADAPT_STAT']:08x}, state 2 after the landing expected")
    return problems


def evaluated(result, step, errors, reference):
    """The capture of step evaluates the update of step - 1 against the model's error powers."""
    before = result.regs(f"flip{step - 1}")
    after = result.regs(f"flip{step}")
    keep = kept(errors[step], errors[reference])
    print(f"step {step}: error power {ml.fp32_value(errors[step]):.3e} against "
          f"{ml.fp32_value(errors[reference]):.3e}, model {'keeps' if keep else 'rolls back'} the update")
    problems = []
    if after["ADAPT_ERR"] != errors[step]:
        problems.append(f"step {step}: ADAPT_ERR 0x{after['ADAPT_ERR']:08x}, model 0x{errors[step]:08x}, the "
                        f"update of step {step - 1} should be evaluated")
    if keep and (after["ADAPT_ITER"] != before["ADAPT_ITER"] + 1 or after["ADAPT_ROLLBK"] != before["ADAPT_ROLLBK"]
                 or stat(after) != STATE_LANDED):
        problems.append(f"step {step}: ADAPT_ITER {after['ADAPT_ITER']}, ADAPT_ROLLBK {after['ADAPT_ROLLBK']}, "
                        f"ADAPT_STAT 0x{after['ADAPT_STAT']:08x}, the update kept and a new one landed expected")
    if not keep and (after["ADAPT_ROLLBK"] != before["ADAPT_ROLLBK"] + 1 or bank(after) == bank(before)):
        problems.append(f"step {step}: ADAPT_ROLLBK {after['ADAPT_ROLLBK']}, bank {bank(before)} -> "
                        f"{bank(after)}, a landed rollback expected")
    return problems


def test_engine_reset_in_build(sim, hdfe_build):
    """An engine reset in a build, after its first LUT and before the flip request, ends the claim and the
    iteration: no flip follows, the next capture starts a new iteration, and the one after evaluates it."""
    ant = sim.params["NUM_ANT"] - 1
    steps = [Step(), Step(event="engine_build", at=LUT_BEATS), Step(), Step()]
    run = LoopRun(sim.folder / "files", hdfe_build, [ant], steps, retry=0)
    result = run.run(sim)
    assert result.passed, result.summary()
    errors, problems = model_errors(result, range(4))
    assert kept(errors[1], errors[0]), "the model rolls back the update evaluated in step 1, so no build follows"

    start = result.regs(f"start_a{ant}")
    first = result.regs("flip0")
    if first["ADAPT_ITER"] != 1 or bank(first) == bank(start) or stat(first) != STATE_LANDED:
        problems.append(f"step 0: ADAPT_ITER {first['ADAPT_ITER']}, ADAPT_STAT 0x{first['ADAPT_STAT']:08x}, "
                        f"a landed update expected")

    # the reset, in the build with the claim set
    event = result.step_events("loop_engine_build").get(1)
    assert event is not None and event.fields[1] == "placed", \
        f"step 1: the reset could not be placed in the build: {' '.join(event.fields) if event else 'no event'}"
    placed = {key: int(value) for key, value in (item.split("=") for item in event.fields[2:])}
    print(f"step 1: engine reset after {placed['writes']} LUT beats of {sim.params['NUM_LUT'] * LUT_BEATS}")
    if not LUT_BEATS < placed["writes"] < sim.params["NUM_LUT"] * LUT_BEATS or placed["flips"] != 0:
        problems.append(f"step 1: reset after {placed['writes']} LUT beats, {placed['flips']} flip requests in "
                        f"the {FLIP_LIMIT} cycles after it, a reset within the build and none expected")
    before = result.regs("prereset1")
    if not before["ADAPT_STAT"] & CLAIM or before["ENG_STATUS"] & 0xF01 != PHASE_BUILD << 8 | 1 \
            or before["COMMIT_STATUS"] & (ml.ST_ENG_PENDING | ml.ST_ENG_FLIGHT):
        problems.append(f"step 1: ADAPT_STAT 0x{before['ADAPT_STAT']:08x}, ENG_STATUS 0x{before['ENG_STATUS']:08x}, "
                        f"COMMIT_STATUS 0x{before['COMMIT_STATUS']:08x} before the reset, the build with bit 5 "
                        f"set and no flip expected")
    for label in ("reset1", "after1", "flip1"):
        regs = result.regs(label)
        if stat(regs) != STATE_IDLE:
            problems.append(f"{label}: ADAPT_STAT 0x{regs['ADAPT_STAT']:08x}, state 0 with bit 5 clear expected")
        if regs["ENG_STATUS"] & 1 or regs["ENG_ABORTS"] != before["ENG_ABORTS"] + 1:
            problems.append(f"{label}: ENG_STATUS 0x{regs['ENG_STATUS']:08x}, ENG_ABORTS {before['ENG_ABORTS']} -> "
                            f"{regs['ENG_ABORTS']}, the run aborted once expected")
        if regs["COMMIT_STATUS"] & (ml.ST_ENG_PENDING | ml.ST_ENG_FLIGHT) or not regs["COMMIT_STATUS"] & ml.ST_OWNER:
            problems.append(f"{label}: COMMIT_STATUS 0x{regs['COMMIT_STATUS']:08x}, no engine flip and the "
                            f"engine the owner expected")
        for name in ("ADAPT_ITER", "ADAPT_STALE", "ADAPT_ROLLBK", "EPOCH"):
            if regs[name] != before[name]:
                problems.append(f"{label}: {name} {before[name]} -> {regs[name]}, kept expected")
        if bank(regs) != bank(before):
            problems.append(f"{label}: bank {bank(before)} -> {bank(regs)}, no flip expected")
    aborted = result.regs("flip1")
    print(f"step 1: ADAPT_ERR 0x{aborted['ADAPT_ERR']:08x} after the aborted run, evaluated error power "
          f"0x{errors[1]:08x}, before the run 0x{first['ADAPT_ERR']:08x}")

    # a new iteration on the bank the aborted build had begun, then its evaluation
    problems += new_iteration(result, 2, aborted)
    built, _ = ml.check_build(result, 2)
    problems += built
    problems += evaluated(result, 3, errors, 2)
    assert not problems, "\n".join(problems)


def test_engine_reset_flip_pending(sim, hdfe_build):
    """An engine reset while the flip of antenna 0 waits on its stopped input keeps the claim. The flip lands on the
    first sample after the resume and leaves the antenna in state 0, so the next capture is not evaluated and starts
    a new iteration, which the capture after it evaluates."""
    steps = [Step(), Step(), Step()]
    actions = [Action("idle_src", ant=HELD), Action("engine"), Action("resume")]
    run = HeldRun(sim.folder / "files", hdfe_build, [HELD], steps, dac_files=True, retry=0, kind="src",
                  actions=actions)
    result = run.run(sim)
    assert result.passed, result.summary()
    errors, problems = model_errors(result, range(3))
    taken = [int(event.fields[0]) for event in result.events("loop_act_done") if int(event.fields[1]) == 0]
    assert taken == [0, 1, 2], f"actions {taken} taken in step 0, the hold, the reset and the resume expected"

    problems += check_pending(result, 0, result.regs(f"start_a{HELD}"))
    waiting = result.regs("preengine0")
    reset = result.regs(f"engine0_a{HELD}")
    if stat(waiting) != 1 | CLAIM or not waiting["COMMIT_STATUS"] & ml.ST_ENG_PENDING:
        problems.append(f"before the engine reset: ADAPT_STAT 0x{waiting['ADAPT_STAT']:08x}, COMMIT_STATUS "
                        f"0x{waiting['COMMIT_STATUS']:08x}, the flip waiting in state 1 with bit 5 expected")
    if reset["ADAPT_STAT"] & (STAT_CLEARED | CLAIM) != CLAIM:
        problems.append(f"after the engine reset: ADAPT_STAT 0x{reset['ADAPT_STAT']:08x}, state 0 with the claim "
                        f"(bit 5) kept expected")
    refused = 1 << (ml.IRQ_FLIP_REFUSED + HELD)
    if reset["COMMIT_STATUS"] & (ml.ST_ENG_PENDING | ml.ST_OWNER) != ml.ST_ENG_PENDING | ml.ST_OWNER \
            or reset["IRQ_STATUS"] & refused:
        problems.append(f"after the engine reset: COMMIT_STATUS 0x{reset['COMMIT_STATUS']:08x}, IRQ_STATUS "
                        f"0x{reset['IRQ_STATUS']:08x}, the flip should still wait, unrefused")
    for name in ("EPOCH", "ADAPT_ITER", "ADAPT_STALE", "ADAPT_ERR", "ENG_ABORTS", "CAP_DISCARDS"):
        if reset[name] != waiting[name]:
            problems.append(f"{name} {waiting[name]} -> {reset[name]} across the engine reset, kept expected")

    # the landing in state 0, not evaluated, then a new iteration and its evaluation
    problems += check_landing(result, 0, 0, state=STATE_IDLE)
    problems += new_iteration(result, 1, result.regs("resumed0"))
    problems += evaluated(result, 2, errors, 1)
    assert not problems, "\n".join(problems)
