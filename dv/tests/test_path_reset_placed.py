import pytest

import measure_loop as ml
from measure_loop import LoopRun, Step

PHASE_EVAL = 6


class PlacedRun(LoopRun):
    """Loop run whose bench first measures how long a SOFT_RESET write takes to reach the engine."""

    def plusargs(self):
        return super().plusargs() + ["+CALIBRATE=1"]


def bank(regs):
    return (regs["COMMIT_STATUS"] >> 4) & 1


def placement(result, step):
    event = result.step_events("loop_placed").get(step)
    assert event is not None, f"step {step}: the placed reset was never attempted"
    assert event.fields[2] == "placed", f"step {step}: the reset could not be placed: {' '.join(event.fields)}"
    values = dict(field.split("=") for field in event.fields[3:])
    return {key: int(value) for key, value in values.items()}


def run_placed(sim, build, kind, offset):
    ant = sim.params["NUM_ANT"] - 1
    steps = [Step(), Step(event=kind, at=offset), Step()]
    run = PlacedRun(sim.folder / "files", build, [ant], steps)
    result = run.run(sim)
    assert result.passed, result.summary()
    return result, ant


def clean_iteration(result, before, problems):
    clean = result.regs("flip2")
    if clean["ADAPT_ITER"] != before["ADAPT_ITER"] + 1 or bank(clean) == bank(before):
        problems.append(f"step 2: ADAPT_ITER {before['ADAPT_ITER']} -> {clean['ADAPT_ITER']}, bank "
                        f"{bank(before)} -> {bank(clean)}, the clean iteration did not land")
    if clean["ADAPT_ROLLBK"] != 0:
        problems.append(f"step 2: ADAPT_ROLLBK {clean['ADAPT_ROLLBK']}")


def common_outcome(result, first, after, problems):
    """No flip lands, the reset and the unmute commit each count once in EPOCH, the engine is idle."""
    if bank(after) != bank(first):
        problems.append(f"step 1: bank {bank(first)} -> {bank(after)}, no flip may land across the reset")
    if after["EPOCH"] != first["EPOCH"] + 2:
        problems.append(f"step 1: EPOCH {first['EPOCH']} -> {after['EPOCH']}, the reset and the unmute "
                        f"commit should count once each")
    if after["ADAPT_ROLLBK"] != first["ADAPT_ROLLBK"] or after["IRQ_STATUS"] & ml.IRQ_ROLLBACK:
        problems.append(f"step 1: ADAPT_ROLLBK {after['ADAPT_ROLLBK']}, IRQ_STATUS 0x{after['IRQ_STATUS']:08x}, "
                        f"a reset is no rollback")
    if result.regs("ev1").get("ENG_STATUS", 1) & 1:
        problems.append("step 1: still processing after the path reset")
    if after["COMMIT_STATUS"] & (ml.ST_ENG_PENDING | ml.ST_ENG_FLIGHT):
        problems.append(f"step 1: COMMIT_STATUS 0x{after['COMMIT_STATUS']:08x}, an engine flip survived the reset")


def expect(after, first, name, change, problems):
    if after[name] != first[name] + change:
        problems.append(f"step 1: {name} {first[name]} -> {after[name]}, {first[name] + change} expected")


def expect_state(after, state, problems):
    stat = ml.stat_fields(after["ADAPT_STAT"])
    if stat["state"] != state or stat["halted"]:
        problems.append(f"step 1: ADAPT_STAT 0x{after['ADAPT_STAT']:08x}, state {state} and running expected")


def test_path_reset_in_evaluation(sim, hdfe_build):
    """A path reset that the engine sees in the first cycle of the evaluation aborts the run and keeps state 2."""
    result, ant = run_placed(sim, hdfe_build, "path_eval", 0)
    placed = placement(result, 1)
    assert placed["reset"] == placed["eval"] and placed["phase"] == PHASE_EVAL, \
        f"step 1: reset seen at {placed['reset']} in phase {placed['phase']}, evaluation began at {placed['eval']}"
    first = result.regs("flip0")
    after = result.regs("flip1")
    problems = []
    if first["ADAPT_ITER"] != 1:
        problems.append(f"step 0: ADAPT_ITER {first['ADAPT_ITER']}, the first update did not land")
    common_outcome(result, first, after, problems)
    expect(after, first, "ENG_ABORTS", 1, problems)
    for name in ("ADAPT_ITER", "ADAPT_STALE", "ADAPT_ERR"):
        expect(after, first, name, 0, problems)
    expect_state(after, 2, problems)
    clean_iteration(result, after, problems)
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("offset", [-1, 0, 1], ids=["before", "on", "after"])
def test_path_reset_on_flip(sim, hdfe_build, offset):
    """A path reset around the builder's flip request.

    The cycle before, the run is aborted and no request is made. In the
    cycle of the request the run is aborted, and the request, which carries
    the epoch from before the reset, is refused on the first sample after
    the release. A cycle later the run has ended, and the pending flip is
    dropped as refused.
    """
    result, ant = run_placed(sim, hdfe_build, "path_flip", offset)
    placed = placement(result, 1)
    assert placed["reset"] == placed["target"], \
        f"step 1: reset seen at {placed['reset']}, wanted at {placed['target']}"
    if offset < 0:
        assert placed["flips"] == 0, f"step 1: the aborted builder made {placed['flips']} flip requests"
    else:
        assert placed["flips"] == 1 and placed["flip"] == placed["target"] - offset, \
            f"step 1: {placed['flips']} flip requests, the last at {placed['flip']}, predicted at " \
            f"{placed['target'] - offset}"
    first = result.regs("flip0")
    after = result.regs("flip1")
    problems = []
    common_outcome(result, first, after, problems)
    refused = bool(after["IRQ_STATUS"] & (1 << (ml.IRQ_FLIP_REFUSED + ant)))
    if first["IRQ_STATUS"] & (1 << (ml.IRQ_FLIP_REFUSED + ant)):
        problems.append("step 0: the flip-refused bit is already set, so the refusal cannot be seen")
    elif refused != (offset >= 0):
        problems.append(f"step 1: IRQ_STATUS 0x{after['IRQ_STATUS']:08x}, the flip-refused bit should be "
                        f"{'set' if offset >= 0 else 'clear'}")
    aborted = offset <= 0
    expect(after, first, "ENG_ABORTS", int(aborted), problems)
    expect(after, first, "ADAPT_ITER", int(not aborted), problems)
    expect(after, first, "ADAPT_STALE", int(not aborted), problems)
    expect_state(after, 0, problems)
    clean_iteration(result, after, problems)
    assert not problems, "\n".join(problems)
