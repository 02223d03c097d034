import fcntl
import json
import os
import time

import numpy as np
import pytest

import hdfe_model as hm
import hdfe_model_regs as regs
import hdfe_model_run as path_model
import hdfe_sim
import measure_loop as ml
from measure_loop import LoopRun, Step

HELD = 0
SLVERR = 2
PHASE_ACCUM = 2
STATE_IDLE = 0
STATE_REQUESTED = 1
STATE_LANDED = 2
CLAIM = 1 << 5
FLIP_REFUSED = 1 << (ml.IRQ_FLIP_REFUSED + HELD)

# LUTs of the build still to be written when the stream is held. A held DAC side lets the skid
# and egress buffers fill before the input stops, so it is held earlier.
LUTS_LEFT = {"src": 0, "sink": 2}
OTHER_UPDATES = 2

# DAC beats compared around a landing or a reset, in input samples
BEFORE = 1024
AFTER = 2048
WARM = 512
TAIL = 64


def others(build):
    return [ant for ant in range(hdfe_sim.BUILDS[build]["NUM_ANT"]) if ant != HELD]


def plan(build, kind, with_reset):
    """Steps of a run: the held antenna's build, two updates of every other antenna, the resume."""
    wait = OTHER_UPDATES * len(others(build))
    steps = [Step(event=f"idle_{kind}", at=LUTS_LEFT[kind], probe=not with_reset)]
    steps += [Step() for _ in range(wait)]
    steps[-1].resume = True
    if with_reset:
        steps.append(Step(event=f"idle_{kind}", at=LUTS_LEFT[kind]))
        steps.append(Step(event="idle_reset", phase=PHASE_ACCUM, at=2000))
    return steps


def loop_run(build, kind, with_reset):
    """One run per kind, build and test session, shared by the tests that read it."""
    binary = hdfe_sim.prepare(build)
    session = os.environ.get("PYTEST_XDIST_TESTRUNUID", str(os.getppid()))
    folder = ml.OUT_DIR / f"idle_{kind}_{build}_{binary.parent.name}_{session}"
    folder.mkdir(parents=True, exist_ok=True)
    steps = plan(build, kind, with_reset)
    ants = [HELD] + others(build)
    run = LoopRun(folder, build, ants, steps, dac_files=True)
    with open(folder / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        state = folder / "state.json"
        if state.exists():
            saved = json.loads(state.read_text())
            outdir = run.folder / "run"
            files = {f"dac{ant}": outdir / f"dac{ant}.txt" for ant in ants}
            files["events"] = outdir / "events.txt"
            sim = hdfe_sim.SimResult(saved["passed"], saved["errors"], saved["returncode"], saved["log"],
                                     outdir, files)
            result = ml.LoopResult(run, sim)
        else:
            start = time.monotonic()
            result = run.run(timeout=max(3600, 300 * len(steps)))
            saved = {"passed": result.sim.passed, "errors": result.sim.errors,
                     "returncode": result.sim.returncode, "log": result.sim.log,
                     "wall": time.monotonic() - start}
            state.write_text(json.dumps(saved))
    events = result.events(None)
    cycles = events[-1].cycle if events else None
    print(f"{kind} run: {len(steps)} steps, {cycles} cycles simulated, {saved.get('wall', 0):.0f} s")
    return result


@pytest.fixture
def large_only(hdfe_build):
    if hdfe_build != "large":
        pytest.skip("the held antenna needs three others beside it, which only the large build has")


# reading the run


def bank(values):
    return (values.get("COMMIT_STATUS", 0) >> 4) & 1


def event_of(result, kind, step):
    found = [event for event in result.events(kind) if int(event.fields[0]) == step]
    return found[0] if found else None


def stim_window(result, ant, first, count):
    lines = (result.run.folder / f"stim{ant}.txt").read_text().splitlines()[first:first + count]
    flags = np.asarray([int(line.split()[0]) for line in lines], dtype=np.int64)
    words = np.asarray([int(line.split()[1], 16) for line in lines], dtype=np.int64)
    return words, flags


def capture_bank(result, step):
    return (result.regs(f"done{step}")["CAP_TAG"] >> 4) & 1


def model_tables(result):
    """LUT banks of an antenna after each of its builds, from the builder model and the solves.

    Both banks start as the run writes them, the identity on bank 1. Returns {step: (antenna, luts)}
    for the steps that requested a flip.
    """
    run = result.run
    mu_raw = run.engine.get("ADAPT_MU", ml.DEFAULTS["ADAPT_MU"]) & 0xFFFF
    current = {ant: hm.identity_luts(result.num_lut, banks=(1,)) for ant in run.ants}
    built = {}
    for step in ml.built_steps(result):
        ant = result.captured_ant(step)
        read = capture_bank(result, step)
        luts = [[entries_i.copy(), entries_q.copy()] for entries_i, entries_q in current[ant]]
        live = [(table[0][read], table[1][read]) for table in luts]
        _, pairs = result.coefs(f"{step}")
        tables, _ = ml.model_loop.build_exact(pairs[:result.num_coef], run.table.map_words(), live,
                                              run.scale, mu_raw, result.num_lut)
        for index, (new_i, new_q) in enumerate(tables):
            luts[index][0][1 - read] = new_i
            luts[index][1][1 - read] = new_q
        current[ant] = luts
        built[step] = (ant, luts)
    return built


def tables_differ(luts, dumped, which):
    """Problems where a LUT dump differs from the model's tables of one bank."""
    problems = []
    for index, (wanted_i, wanted_q) in enumerate(luts):
        seen_i, seen_q = dumped[which][index]
        wrong = np.nonzero((wanted_i[which] != seen_i) | (wanted_q[which] != seen_q))[0]
        if len(wrong):
            problems.append(f"LUT {index} of bank {which} differs from the model in {len(wrong)} entries")
    return problems


def dac_window(result, ant, luts, live, centre, flip=None):
    """Problems of the antenna's DAC beats around input sample centre against the path model.

    The model starts BEFORE samples ahead with an empty pipeline and an unmute, so its first
    WARM samples are not compared, nor the last TAIL, whose filters miss later samples. flip,
    if given, is the input sample on which the bank changes.
    """
    latency = path_model.spec_latency()
    if latency is None:
        return ["the path latency L is not stated in doc/interface.rst"]
    first = centre - BEFORE
    count = BEFORE + AFTER
    words, flags = stim_window(result, ant, first, count)
    group = regs.default_group(result.run.build)
    group[regs.DPD_CTRL] = regs.dpd_ctrl(False, result.run.scale)
    group[regs.OUT_CTRL] = 0

    def expected(landing):
        commits = [hm.Commit(1, group)]
        if landing is not None:
            commits.append(hm.Commit(landing - first, group, True))
        path = hm.TxPath(result.num_lut, luts=[[table[0].copy(), table[1].copy()] for table in luts])
        model = path.run(words, flags, commits, group=group, bank=live)
        pairs = hm.join_words(model.dac_i, model.dac_q).astype(np.uint64)
        return ((pairs[1::2] << np.uint64(32)) | pairs[0::2])[WARM:count - TAIL]

    beats = result.dac(ant)
    lo = first + WARM + latency
    hi = first + count - TAIL + latency
    if len(beats) < hi:
        return [f"antenna {ant}: {len(beats)} DAC beats, {hi} needed around input sample {centre}"]
    seen = beats[lo:hi]
    wanted = expected(flip)
    wrong = np.nonzero(wanted != seen)[0]
    if not len(wrong):
        return []
    problems = [f"antenna {ant}: {len(wrong)} of {len(wanted)} DAC beats around input sample {centre} differ "
                f"from the model, first at input sample {first + WARM + wrong[0]}"]
    for index in wrong[:4]:
        problems.append(f"  input sample {first + WARM + index}: seen {int(seen[index]):016x}, "
                        f"model {int(wanted[index]):016x}")
    if flip is not None:
        moved = next((landing for landing in range(flip - 8, flip + 9)
                      if np.array_equal(expected(landing), seen)), None)
        if moved is not None:
            problems.append(f"  the DAC beats match a landing on input sample {moved}")
    return problems


# checks shared by the two kinds of hold


def check_hold(result, hold, resume):
    """The held antenna's flip waits from step hold through step resume, then lands on a known sample."""
    problems = []
    start = result.regs(f"start_a{HELD}")
    if result.captured_ant(hold) != HELD:
        return [f"step {hold}: antenna {result.captured_ant(hold)} was captured, {HELD} expected"]
    idle = event_of(result, "loop_idle", hold)
    if idle is None or idle.fields[2] == "miss":
        return [f"step {hold}: the build's last LUTs were never seen, so the stream was not held"]
    pending = event_of(result, "loop_pending", hold)
    if pending is None or pending.fields[1] != "1":
        return [f"step {hold}: the engine flip of antenna {HELD} never became pending with the stream held "
                f"(COMMIT_STATUS 0x{pending.fields[2] if pending else '?'})"]
    regs_pending = result.regs(f"pending{hold}")
    stat = regs_pending["ADAPT_STAT"]
    if stat & 7 != STATE_REQUESTED or not stat & CLAIM:
        problems.append(f"step {hold}: ADAPT_STAT 0x{stat:08x} with the flip waiting, state 1 and bit 5 expected")
    if not regs_pending["COMMIT_STATUS"] & ml.ST_ENG_PENDING:
        problems.append(f"step {hold}: COMMIT_STATUS 0x{regs_pending['COMMIT_STATUS']:08x}, bit 2 expected")

    # the other antennas adapt meanwhile
    updates = {ant: [] for ant in others(result.run.build)}
    last = {ant: result.regs(f"start_a{ant}") for ant in updates}
    for step in range(hold + 1, resume + 1):
        ant = result.captured_ant(step)
        if step not in result.steps_done():
            problems.append(f"step {step}: not finished (the engine or the schedule stopped)")
            break
        if ant == HELD:
            problems.append(f"step {step}: antenna {HELD} was captured while its stream was held")
        else:
            after = result.regs(f"flip{step}")
            landed = result.step_events("loop_landed").get(step)
            if (after.get("ADAPT_ITER", 0) > last[ant].get("ADAPT_ITER", 0) and bank(after) != bank(last[ant])
                    and landed is not None and landed.fields[2] == "1"):
                updates[ant].append(step)
                if after["ADAPT_STAT"] & (7 | CLAIM) != STATE_LANDED:
                    problems.append(f"step {step}: antenna {ant} ADAPT_STAT 0x{after['ADAPT_STAT']:08x} after its "
                                    f"landing, state 2 without the claim expected")
            else:
                problems.append(f"step {step}: antenna {ant} ADAPT_ITER {last[ant].get('ADAPT_ITER')} -> "
                                f"{after.get('ADAPT_ITER')}, bank {bank(last[ant])} -> {bank(after)}, "
                                f"ADAPT_STAT 0x{after.get('ADAPT_STAT', 0):08x}, ENG_STATUS "
                                f"0x{result.regs(f'done{step}').get('ENG_STATUS', 0):08x}, no update landed")
            last[ant] = after
        held = result.regs(f"idle{step}")
        if (held.get("ADAPT_STAT", 0) & (7 | CLAIM)) != (STATE_REQUESTED | CLAIM) \
                or not held.get("COMMIT_STATUS", 0) & ml.ST_ENG_PENDING or bank(held) != bank(start):
            problems.append(f"step {step}: antenna {HELD} ADAPT_STAT 0x{held.get('ADAPT_STAT', 0):08x}, "
                            f"COMMIT_STATUS 0x{held.get('COMMIT_STATUS', 0):08x}, its flip should still wait")
    discards = [result.regs(f"done{step}").get("CAP_DISCARDS") for step in (hold, resume)]
    if discards[0] != discards[1]:
        problems.append(f"CAP_DISCARDS {discards[0]} -> {discards[1]} while antenna {HELD} waited, the schedule "
                        f"should pass it over")
    for ant, steps in updates.items():
        if len(steps) < OTHER_UPDATES:
            problems.append(f"antenna {ant}: {len(steps)} updates landed while antenna {HELD} waited "
                            f"(steps {steps}), {OTHER_UPDATES} expected")

    # the landing on the first sample accepted after the resume
    resumed = event_of(result, "loop_resume", resume)
    landed = event_of(result, "loop_resumed", resume)
    if resumed is None or landed is None:
        problems.append(f"step {resume}: antenna {HELD} was never let go")
        return problems
    if resumed.accepted[HELD] != pending.accepted[HELD]:
        problems.append(f"antenna {HELD} accepted {resumed.accepted[HELD] - pending.accepted[HELD]} samples "
                        f"while its stream was held")
    before = result.regs(f"held{resume}")
    after = result.regs(f"resumed{resume}")
    if landed.fields[2] != "1":
        problems.append(f"step {resume}: the flip of antenna {HELD} did not land after the resume, COMMIT_STATUS "
                        f"0x{after.get('COMMIT_STATUS', 0):08x}")
    if bank(after) == bank(before) or after["EPOCH"] != before["EPOCH"] + 1:
        problems.append(f"step {resume}: bank {bank(before)} -> {bank(after)}, EPOCH {before['EPOCH']} -> "
                        f"{after['EPOCH']}, the flip should land")
    if after["ADAPT_STAT"] & (7 | CLAIM) != STATE_LANDED or after["ADAPT_STALE"] != before["ADAPT_STALE"]:
        problems.append(f"step {resume}: ADAPT_STAT 0x{after['ADAPT_STAT']:08x}, ADAPT_STALE "
                        f"{before['ADAPT_STALE']} -> {after['ADAPT_STALE']}, state 2 without the claim expected")
    if after["ADAPT_ITER"] != start["ADAPT_ITER"] + 1:
        problems.append(f"antenna {HELD}: ADAPT_ITER {after['ADAPT_ITER']}, one iteration expected")

    built = model_tables(result)
    if hold not in built:
        problems.append(f"step {hold}: no flip was requested for antenna {HELD}")
        return problems
    _, luts = built[hold]
    live = capture_bank(result, hold)
    problems += [f"step {hold}: {text}" for text in tables_differ(luts, result.luts(f"pending{hold}"), 1 - live)]
    problems += dac_window(result, HELD, luts, live, resumed.accepted[HELD], flip=resumed.accepted[HELD])
    return problems


# tests

# The two tests of a run are neighbours, so that xdist's first chunks give each run's pair to one
# worker and the two runs go in parallel instead of one waiting on the other's lock.


def test_idle_input(hdfe_build, large_only, sim):
    """Antenna 0's input stops before its flip: the others adapt twice each, the flip lands on the first new sample."""
    result = loop_run(hdfe_build, "src", False)
    assert result.passed, result.summary()
    problems = check_hold(result, 0, OTHER_UPDATES * len(others(hdfe_build)))
    assert not problems, "\n".join(problems)


def test_idle_claim_access(hdfe_build, large_only, sim):
    """While the flip waits: SLVERR and no write on both banks, a software flip refused with pslverr."""
    result = loop_run(hdfe_build, "src", False)
    assert result.passed, result.summary()
    pending = event_of(result, "loop_pending", 0)
    assert pending is not None and pending.fields[1] == "1", "the engine flip never became pending"
    problems = []
    probes = result.probes("pending0")
    for which in (0, 1):
        if probes.get(which) != SLVERR:
            problems.append(f"LUT bank {which} write with the flip waiting answered {probes.get(which)}, "
                            f"SLVERR expected")
    before = result.luts("pending0")
    after = result.luts("probed0")
    for which in (0, 1):
        for index, (first, second) in enumerate(zip(before[which], after[which])):
            if not (np.array_equal(first[0], second[0]) and np.array_equal(first[1], second[1])):
                problems.append(f"LUT {index} of bank {which} changed by the refused write")
    flip = event_of(result, "loop_swflip", 0)
    if flip is None or flip.fields[2] != "1":
        problems.append(f"the software request with FLIP answered pslverr {flip.fields[2] if flip else '?'}, "
                        f"1 expected")
    waiting = result.regs("pending0")
    refused = result.regs("swflip0")
    if waiting["IRQ_STATUS"] & FLIP_REFUSED or not refused["IRQ_STATUS"] & FLIP_REFUSED:
        problems.append(f"IRQ_STATUS 0x{waiting['IRQ_STATUS']:08x} -> 0x{refused['IRQ_STATUS']:08x}, "
                        f"bit {ml.IRQ_FLIP_REFUSED + HELD} should be set by the refused request")
    for label, values in (("pending0", waiting), ("swflip0", refused)):
        if values["ADAPT_STAT"] & (7 | CLAIM) != STATE_REQUESTED | CLAIM:
            problems.append(f"{label}: ADAPT_STAT 0x{values['ADAPT_STAT']:08x}, state 1 and bit 5 expected")
        status = values["COMMIT_STATUS"]
        if status & (ml.ST_ENG_PENDING | ml.ST_SW_PENDING | ml.ST_SW_FLIGHT) != ml.ST_ENG_PENDING:
            problems.append(f"{label}: COMMIT_STATUS 0x{status:08x}, only the engine flip pending expected")
    if refused["EPOCH"] != waiting["EPOCH"] or bank(refused) != bank(waiting):
        problems.append(f"EPOCH {waiting['EPOCH']} -> {refused['EPOCH']}, bank {bank(waiting)} -> {bank(refused)}, "
                        f"the refused request changed them")
    if refused["ADAPT_STALE"] != waiting["ADAPT_STALE"]:
        problems.append(f"ADAPT_STALE {waiting['ADAPT_STALE']} -> {refused['ADAPT_STALE']}, "
                        f"the engine flip was dropped")
    assert not problems, "\n".join(problems)


def test_idle_dac(hdfe_build, large_only, sim):
    """As with the input stopped, with antenna 0's m_axis_dac_tready held low."""
    result = loop_run(hdfe_build, "sink", True)
    assert result.passed, result.summary()
    problems = check_hold(result, 0, OTHER_UPDATES * len(others(hdfe_build)))
    assert not problems, "\n".join(problems)


def test_idle_path_reset(hdfe_build, large_only, sim):
    """A path reset of antenna 0 while its flip waits ends the claim and leaves the others' run and output alone."""
    result = loop_run(hdfe_build, "sink", True)
    assert result.passed, result.summary()
    hold = OTHER_UPDATES * len(others(hdfe_build)) + 1
    step = hold + 1
    problems = []
    if result.captured_ant(hold) != HELD:
        pytest.fail(f"step {hold}: antenna {result.captured_ant(hold)} was captured, {HELD} expected")
    pending = event_of(result, "loop_pending", hold)
    assert pending is not None and pending.fields[1] == "1", f"step {hold}: the engine flip never became pending"
    waiting = result.regs(f"prereset{step}")
    reset = result.regs(f"reset{step}")
    if waiting["ADAPT_STAT"] & (7 | CLAIM) != STATE_REQUESTED | CLAIM \
            or not waiting["COMMIT_STATUS"] & ml.ST_ENG_PENDING:
        problems.append(f"before the reset: ADAPT_STAT 0x{waiting['ADAPT_STAT']:08x}, COMMIT_STATUS "
                        f"0x{waiting['COMMIT_STATUS']:08x}, the flip should wait")
    if reset["ADAPT_STAT"] & (7 | CLAIM) != STATE_IDLE:
        problems.append(f"after the reset: ADAPT_STAT 0x{reset['ADAPT_STAT']:08x}, state 0 without bit 5 expected")
    if reset["COMMIT_STATUS"] & (ml.ST_ENG_PENDING | ml.ST_ENG_FLIGHT):
        problems.append(f"after the reset: COMMIT_STATUS 0x{reset['COMMIT_STATUS']:08x}, the flip still waits")
    if waiting["IRQ_STATUS"] & FLIP_REFUSED or not reset["IRQ_STATUS"] & FLIP_REFUSED:
        problems.append(f"IRQ_STATUS 0x{waiting['IRQ_STATUS']:08x} -> 0x{reset['IRQ_STATUS']:08x}, the flip should "
                        f"be refused")
    if reset["ADAPT_STALE"] != waiting["ADAPT_STALE"] + 1 or reset["ADAPT_ITER"] != waiting["ADAPT_ITER"]:
        problems.append(f"ADAPT_STALE {waiting['ADAPT_STALE']} -> {reset['ADAPT_STALE']}, ADAPT_ITER "
                        f"{waiting['ADAPT_ITER']} -> {reset['ADAPT_ITER']}, one stale count expected")
    if bank(reset) != bank(waiting) or reset["EPOCH"] != waiting["EPOCH"] + 1:
        problems.append(f"bank {bank(waiting)} -> {bank(reset)}, EPOCH {waiting['EPOCH']} -> {reset['EPOCH']}, "
                        f"the live bank kept and the epoch counted once expected")

    # the run in progress goes on
    ant = result.captured_ant(step)
    seen = event_of(result, "loop_phase", step)
    if ant == HELD or seen is None or seen.fields[2] != "1":
        problems.append(f"step {step}: antenna {ant}, phase {PHASE_ACCUM} seen {seen.fields[2] if seen else '?'}, "
                        f"the reset should fall in another antenna's accumulation")
    else:
        during = result.regs(f"ev{step}")
        if not during.get("ENG_STATUS", 0) & 1:
            problems.append(f"step {step}: ENG_STATUS 0x{during.get('ENG_STATUS', 0):08x} after the reset, "
                            f"processing should go on")
        done = result.regs(f"done{step}")
        earlier = result.regs(f"done{hold}")
        after = result.regs(f"flip{step}")
        earlier_steps = [s for s in range(step) if result.captured_ant(s) == ant]
        before = result.regs(f"flip{earlier_steps[-1]}") if earlier_steps else result.regs(f"start_a{ant}")
        if done["ENG_ABORTS"] != earlier["ENG_ABORTS"]:
            problems.append(f"ENG_ABORTS {earlier['ENG_ABORTS']} -> {done['ENG_ABORTS']} across the reset")
        if done["CAP_DISCARDS"] != earlier["CAP_DISCARDS"]:
            problems.append(f"CAP_DISCARDS {earlier['CAP_DISCARDS']} -> {done['CAP_DISCARDS']} across the reset")
        landed = result.step_events("loop_landed").get(step)
        if after["ADAPT_ITER"] != before["ADAPT_ITER"] + 1 or bank(after) == bank(before) \
                or landed is None or landed.fields[2] != "1":
            problems.append(f"step {step}: antenna {ant} ADAPT_ITER {before['ADAPT_ITER']} -> {after['ADAPT_ITER']}, "
                            f"bank {bank(before)} -> {bank(after)}, its update should land")

    # the other antennas' DAC streams across the reset
    write = [event for event in result.events("apb_w")
             if int(event.fields[0], 16) == regs.REG_SOFT_RESET and int(event.fields[1], 16) == 1 << HELD]
    if not write:
        problems.append("the path reset was never written")
    else:
        built = model_tables(result)
        for other in others(hdfe_build):
            steps = [s for s, (owner, _) in built.items() if owner == other and s < step]
            if not steps:
                problems.append(f"antenna {other}: no build before the reset")
                continue
            luts = built[max(steps)][1]
            live = 1 - capture_bank(result, max(steps))
            problems += dac_window(result, other, luts, live, write[0].accepted[other])
    assert not problems, "\n".join(problems)
