import pytest

import measure_loop as ml
from measure_loop import LoopRun, Step

STATUS_ENTRY = 63
VALID = 1 << 16


class PlacedRun(LoopRun):
    """Step 1 copies the run before its reset into one branch per offset."""

    def __init__(self, *args, branches=(), **kwargs):
        super().__init__(*args, **kwargs)
        self.branches = list(branches)

    def plusargs(self):
        args = super().plusargs() + ["+CALIBRATE=1"]
        if self.branches:
            args.append(f"+BRANCHES1={len(self.branches)}")
            args += [f"+EV_AT1_{branch}={offset}" for branch, offset in enumerate(self.branches)]
        return args


def offsets(build, kind):
    """Reset cycles relative to the write of coefficient 0.

    The path reset runs on every cycle of the writes. The engine reset
    clears the status word whatever the cycle, so it takes the edges and the
    middle.
    """
    count = ml.hdfe_sim.BUILDS[build]["NUM_COEF"]
    if kind == "path_coef":
        return list(range(-1, count + 1))
    return [-1, 0, count // 2, count - 1, count]


def branch_results(result, count):
    """Result of each branch of step 1, with the events of the run before the branches."""
    shared, own, current = [], {}, None
    for line in result.sim.files["events"].read_text().splitlines(keepends=True):
        words = line.split()
        if len(words) >= 7 and words[4] == "loop_branch" and words[5] == "1":
            current = int(words[6])
            own[current] = []
        (shared if current is None else own[current]).append(line)
    found = {}
    for branch in sorted(own):
        folder = result.outdir / f"branch{branch}"
        events = folder / "events.txt"
        events.write_text("".join(shared + own[branch]))
        sim = ml.hdfe_sim.SimResult(result.sim.passed, result.sim.errors, result.sim.returncode,
                                    result.sim.log, folder, {"events": events})
        found[branch] = ml.LoopResult(result.run, sim)
    return [found.get(branch) for branch in range(count)]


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
    Every offset starts from the same capture and from the status word of
    the accepted solve before it.
    """
    count = sim.params["NUM_COEF"]
    ant = sim.params["NUM_ANT"] - 1
    wanted = offsets(hdfe_build, kind)
    steps = [Step(), Step(event=kind, at=min(wanted))]
    run = PlacedRun(sim.folder / "files", hdfe_build, [ant], steps, branches=wanted)
    result = run.run(sim)
    assert result.passed, result.summary()
    problems = []
    coefs, status = region(result, "0", count)
    if not valid(status) or sequence(status) == 0:
        problems.append(f"step 0: status word 0x{status[1]:08x}{status[0]:08x} after an accepted solve")
    aborts = result.regs("flip0")["ENG_ABORTS"] + 1
    following = (sequence(status) + 1) & 0xFFFF
    for offset, branch in zip(wanted, branch_results(result, len(wanted))):
        where = None if branch is None else placed(branch, 1)
        if where is None or where["reset"] != where["target"]:
            problems.append(f"offset {offset}: the reset was not placed: {where}")
            continue
        after, seen = region(branch, "1", count)
        regs = branch.regs("done1")
        if regs["ENG_ABORTS"] != aborts:
            problems.append(f"offset {offset}: ENG_ABORTS {regs['ENG_ABORTS']}, {aborts} expected")
        label = f"offset {offset}: status 0x{seen[0]:08x}, before 0x{status[0]:08x}"
        if kind == "engine_coef":
            if seen != (0, 0):
                problems.append(f"{label}, the engine reset must clear the status word")
        elif not valid(seen):
            if sequence(seen) != following:
                problems.append(f"{label}, valid clear without a new sequence")
        elif 1 <= offset <= count - 2:
            problems.append(f"{label}, a reset among the coefficient writes must leave valid clear")
        elif sequence(seen) == sequence(status):
            if after != coefs:
                problems.append(f"{label}, valid with the old sequence but the coefficients changed")
        elif sequence(seen) == following:
            old = [c for c in range(count) if after[c] == coefs[c]]
            if old:
                problems.append(f"{label}, valid with the new sequence but coefficients {old} are old")
        else:
            problems.append(f"{label}, sequence out of step")
    assert not problems, "\n".join(problems)
