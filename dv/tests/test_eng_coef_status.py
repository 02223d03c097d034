import pytest

import measure_loop as ml
from measure_loop import LoopRun, Step

STATUS_ENTRY = 63
VALID = 1 << 16


class PlacedRun(LoopRun):
    def plusargs(self):
        return super().plusargs() + ["+CALIBRATE=1"]


def offsets(build, kind):
    """Reset cycles relative to the write of coefficient 0.

    The path reset runs on every cycle of the writes in the small build. The
    engine reset clears the status word whatever the cycle, and the large
    build repeats the edges and the middle, because every offset costs a
    whole capture.
    """
    count = ml.hdfe_sim.BUILDS[build]["NUM_COEF"]
    if build == "small" and kind == "path_coef":
        return list(range(-1, count + 1))
    if kind == "path_coef":
        return [-1, 0, 1, count // 2, count - 2, count - 1, count]
    return [-1, 0, count // 2, count - 1, count]


def region(result, label, count):
    _, entries = result.coefs(label)
    return [entries[c] for c in range(count)], entries[STATUS_ENTRY]


def sequence(status):
    return status[0] & 0xFFFF


def valid(status):
    return bool(status[0] & VALID)


def placed(result, step):
    event = result.step_events("loop_placed").get(step)
    if event is None or event.fields[2] != "placed":
        return None
    return {key: int(value) for key, value in (field.split("=") for field in event.fields[3:])}


@pytest.mark.parametrize("kind", ["path_coef", "engine_coef"], ids=["path", "engine"])
def test_coef_region_after_abort(sim, hdfe_build, kind):
    """A reset on each cycle of the coefficient writes leaves the status word telling whether the region is one solve's.

    Writing coefficient 0 clears valid and steps the sequence, and writing
    coefficient K - 1 sets valid, so a path reset between them leaves valid
    clear. At either end the write in the cycle of the abort may land or not.
    """
    count = sim.params["NUM_COEF"]
    ant = sim.params["NUM_ANT"] - 1
    wanted = offsets(hdfe_build, kind)
    steps = [Step()] + [Step(event=kind, at=offset) for offset in wanted]
    run = PlacedRun(sim.folder / "files", hdfe_build, [ant], steps)
    result = run.run(sim)
    assert result.passed, result.summary()
    problems = []
    coefs, status = region(result, "0", count)
    if not valid(status) or sequence(status) == 0:
        problems.append(f"step 0: status word 0x{status[1]:08x}{status[0]:08x} after an accepted solve")
    aborts = result.regs("flip0")["ENG_ABORTS"]
    for step, offset in enumerate(wanted, start=1):
        where = placed(result, step)
        if where is None or where["reset"] != where["target"]:
            problems.append(f"step {step} (offset {offset}): the reset was not placed: {where}")
            continue
        after, seen = region(result, str(step), count)
        regs = result.regs(f"done{step}")
        aborts += 1
        if regs["ENG_ABORTS"] != aborts:
            problems.append(f"step {step} (offset {offset}): ENG_ABORTS {regs['ENG_ABORTS']}, {aborts} expected")
            aborts = regs["ENG_ABORTS"]
        label = f"step {step} (offset {offset}): status 0x{seen[0]:08x}, before 0x{status[0]:08x}"
        following = (sequence(status) + 1) & 0xFFFF
        if kind == "engine_coef":
            if seen != (0, 0):
                problems.append(f"{label}, the engine reset must clear the status word")
        elif not valid(seen):
            untouched = sequence(seen) == sequence(status) and not valid(status) and after == coefs
            if sequence(seen) != following and not untouched:
                problems.append(f"{label}, valid clear without a new sequence")
        elif 1 <= offset <= count - 2:
            problems.append(f"{label}, a reset among the coefficient writes must leave valid clear")
        elif sequence(seen) == sequence(status):
            if after != coefs or not valid(status):
                problems.append(f"{label}, valid with the old sequence but the coefficients changed")
        elif sequence(seen) == following:
            old = [c for c in range(count) if after[c] == coefs[c]]
            if old:
                problems.append(f"{label}, valid with the new sequence but coefficients {old} are old")
        else:
            problems.append(f"{label}, sequence out of step")
        coefs, status = after, seen
    assert not problems, "\n".join(problems)
