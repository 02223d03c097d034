"""Observation schedule with an antenna whose capture tap goes idle."""

from dataclasses import dataclass

import numpy as np
import pytest

import hdfe_model_obs_sched as sched
import hdfe_model_regs as regs

REG_SOFT_RESET = 0x0008
REG_OBS_CTRL = 0x0400
ENGINE_BIT = 8
OBS_CONT = 1
SETTLE = 200
DELAY = 0
REASON_RESET = 6
# a commit lands after the forced token of the path reset has left the path
# (443 samples) and the unmute ramp follows, both well inside this window
UNMUTE_WINDOW = 3000

# (case, antenna in the large build, antenna in the small build, gap)
CASES = {
    "input": ("input", 3, 1, 0),
    "dac": ("dac", 1, 0, 0),
    "settle": ("settle", 2, 1, 0),
    "gap_1023": ("gap", 1, 1, 1023),
    "gap_1024": ("gap", 2, 1, 1024),
    "path_reset": ("path_reset", 2, 1, 0),
    "engine_reset": ("engine_reset", 0, 0, 0),
}


@dataclass
class Done:
    cycle: int
    tag: int
    time: int
    done: int
    discards: int
    reason: int


@dataclass
class Run:
    first: int
    last: int
    offset: int
    ports: dict
    sel: list
    settle: list
    writes: list
    acts: list
    regs: list


def read_run(result, num_ant):
    events = result.events()
    assert events, "no event log"
    offsets = {event.time - event.cycle for event in events}
    assert len(offsets) == 1, "the time count does not follow the cycle count"
    port_events = [event for event in events if event.kind == "obs_ports"]
    assert port_events, "no port levels logged"
    first = port_events[0].cycle
    last = events[-1].cycle + 1
    cycles = last - first
    levels = {ant: np.zeros((cycles, 4), dtype=bool) for ant in range(num_ant)}
    for event in port_events:
        ant, bits = int(event.fields[0]), event.fields[1]
        levels[ant][event.cycle - first:] = [bit == "1" for bit in bits]
    logged = []
    for event in result.events("obs_regs"):
        words = event.fields
        logged.append(Done(event.cycle, int(words[1], 16), int(words[2], 16), int(words[3]), int(words[4]),
                         int(words[5])))
    writes = [(event.cycle, int(event.fields[0], 16), int(event.fields[1], 16)) for event in result.events("apb_w")]
    return Run(
        first=first,
        last=last,
        offset=offsets.pop(),
        ports=levels,
        sel=[(first, 0)] + [(event.cycle, int(event.fields[0])) for event in result.events("obs_sel")],
        settle=[(first, 0)] + [(event.cycle, int(event.fields[0])) for event in result.events("obs_settle")],
        writes=writes,
        acts=[(event.cycle, event.fields) for event in result.events("obs_act")],
        regs=logged,
    )


def low_windows(run, address, bit):
    """Cycles in which a reset driven by a SOFT_RESET bit is asserted.

    The write takes effect in its cycle w, and the reset is registered once
    in the top, so it is asserted from cycle w + 2.
    """
    flags = np.zeros(run.last - run.first, dtype=bool)
    level, since = 0, None
    for cycle, written, data in run.writes:
        if written != address:
            continue
        now = (data >> bit) & 1
        if now and not level:
            since = cycle + 2
        if level and not now:
            flags[since - run.first:cycle + 2 - run.first] = True
        level = now
    if level:
        flags[since - run.first:] = True
    return flags


def captures(run):
    """Every finished capture, from the registers logged after it."""
    found = []
    done = 0
    for seen in run.regs:
        if seen.done != done:
            assert seen.done == done + 1, f"{seen.done - done} captures finished between two polls"
            start = seen.time - run.offset
            found.append(sched.Capture(seen.tag & 3, start, start + DELAY + sched.CAP_BEATS + 1))
            done = seen.done
    return found


def changes(pairs, first, last):
    kept = [(cycle, value) for cycle, value in pairs if first <= cycle < last]
    merged = []
    for cycle, value in kept:
        if not merged or merged[-1][1] != value:
            merged.append((cycle, value))
    return merged


def first_difference(seen, expected):
    for index in range(max(len(seen), len(expected))):
        left = seen[index] if index < len(seen) else None
        right = expected[index] if index < len(expected) else None
        if left != right:
            return f"edge {index}: seen {left}, expected {right}"
    return None


def last_beat_before(beat, first, cycle):
    earlier = np.nonzero(beat[:cycle - first])[0]
    return first + int(earlier[-1]) if len(earlier) else None


def next_beat_from(beat, first, cycle):
    later = np.nonzero(beat[cycle - first:])[0]
    return cycle + int(later[0]) if len(later) else None


@pytest.mark.parametrize("name", list(CASES))
def test_idle_tap(sim, hdfe_build, name):
    """Picks and settle against the schedule model while one antenna's capture tap goes idle."""
    kind, large_ant, small_ant, gap = CASES[name]
    num_ant = sim.params["NUM_ANT"]
    ant = large_ant if hdfe_build == "large" else small_ant
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(71)
    (folder / "obs.txt").write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 256)))
    result = sim.run(
        test="obs_idle", dac=False, watchdog=600_000,
        plusargs=["+SYMLEN=1024", f"+SETTLE={SETTLE}", f"+OBS_CASE={kind}", f"+OBS_ANT={ant}",
                  f"+OBS_GAP={gap}", f"+OBS={folder / 'obs.txt'}", "+OBSLOOP", "+AXIGAP=0", "+AXIBP=0"],
    )
    # the schedule is checked before the run's own verdict, which a schedule
    # that never gives the antenna up fails by a time-out
    verdict = "" if result.passed else "\n" + result.summary()
    run = read_run(result, num_ant)
    cycles = run.last - run.first

    # resets and the tap beats of every antenna
    engine_reset = low_windows(run, REG_SOFT_RESET, ENGINE_BIT)
    path_reset = {a: low_windows(run, REG_SOFT_RESET, a) for a in range(num_ant)}
    beats = {}
    counts = {}
    for a in range(num_ant):
        levels = run.ports[a]
        ports = sched.PathPorts(run.first, levels[:, 0], levels[:, 1], levels[:, 2], levels[:, 3], path_reset[a])
        found = sched.tap_beats(ports)
        assert not found.mismatches, (f"antenna {a}: DAC tvalid differs from the buffer model in cycles "
                                      f"{found.mismatches[:5]}")
        beats[a] = found.beat
        counts[a] = sched.idle_counts(found.beat, path_reset[a], engine_reset)

    # the path leaves its reset muted until the unmute commit has landed and ramped
    quiet = {a: np.zeros(cycles, dtype=object) for a in range(num_ant)}
    if kind == "path_reset":
        reset_at = int(np.nonzero(path_reset[ant])[0][0])
        unmute = [cycle for cycle, address, _ in run.writes if address == regs.ant_reg(ant, regs.ANT_COMMIT_CTRL)]
        assert unmute, "no unmute commit logged"
        commit_at = unmute[-1] - run.first
        quiet[ant][reset_at:commit_at] = True
        quiet[ant][commit_at:commit_at + UNMUTE_WINDOW] = None

    def eligible(a, cycle):
        index = cycle - run.first
        if path_reset[a][index] or counts[a][index] >= sched.TAP_IDLE:
            return False
        if quiet[a][index] is None:
            return None
        return not quiet[a][index]

    control = [(cycle, data & OBS_CONT) for cycle, address, data in run.writes if address == REG_OBS_CTRL]
    wanted = np.zeros(cycles, dtype=bool)
    for cycle, level in control:
        wanted[cycle + 1 - run.first:] = bool(level)
    stop = control[-1][0] + 1
    assert control[-1][1] == 0 and stop < run.last

    finished = captures(run)
    try:
        trace = sched.run_schedule(num_ant, SETTLE, run.first, cycles, eligible, wanted, engine_reset, finished)
    except sched.Undecided as undecided:
        pytest.fail(f"the stimulus leaves the schedule undecided: {undecided}")

    # the switch outputs cycle by cycle
    sel_expected = changes(sched.edges(run.first, trace.sel), run.first, stop)
    settle_expected = changes(sched.edges(run.first, trace.settle.astype(int)), run.first, stop)
    sel_seen = changes(run.sel, run.first, stop)
    settle_seen = changes(run.settle, run.first, stop)
    notes = "\n".join(trace.notes)
    difference = first_difference(sel_seen, sel_expected)
    assert difference is None, f"obs_ant_sel {difference}\nmodel:\n{notes}{verdict}"
    difference = first_difference(settle_seen, settle_expected)
    assert difference is None, f"obs_settle {difference}\nmodel:\n{notes}{verdict}"
    late = [note for note in trace.notes if "starts in cycle" in note]
    assert not late, "\n".join(late) + verdict

    # the give-up of the antenna, 1,025 cycles after its last tap beat
    act = next(cycle for cycle, fields in run.acts if fields[0] == "stop")
    last_beat = last_beat_before(beats[ant], run.first, act + 8)
    resumed = [cycle for cycle, fields in run.acts if fields[0] == "resume"]
    next_beat = next_beat_from(beats[ant], run.first, act + 8)
    gave_up = [note for note in trace.notes
               if note.startswith(f"give up {ant}") and int(note.split()[-1]) < stop]
    if kind == "gap" and gap < sched.TAP_IDLE:
        assert next_beat - last_beat - 1 == gap, f"tap of antenna {ant} idle for {next_beat - last_beat - 1} cycles"
        assert not gave_up, "\n".join(gave_up)
        index = next_beat - run.first
        assert trace.state[index] == sched.ARMED and trace.sel[index] == ant, "the gap did not end while armed"
        after = [c.ant for c in finished if c.start > act]
        assert after and after[0] == ant, f"captures after the gap: {after}"
    elif kind == "gap":
        assert next_beat - last_beat - 1 == gap, f"tap of antenna {ant} idle for {next_beat - last_beat - 1} cycles"
        assert gave_up == [f"give up {ant} armed in cycle {last_beat + sched.TAP_IDLE + 1}"], notes
    elif kind == "engine_reset":
        release = run.first + int(np.nonzero(engine_reset)[0][-1]) + 1
        assert gave_up == [f"give up {ant} armed in cycle {release + sched.TAP_IDLE}"], notes
    else:
        state = "settling" if kind == "settle" else "armed"
        assert gave_up and gave_up[0] == f"give up {ant} {state} in cycle {last_beat + sched.TAP_IDLE + 1}", notes
    if kind != "gap":
        assert resumed, "the antenna did not resume"

    # captures after the resume include the antenna, and discards only by the engine reset
    assert any(c.ant == ant and c.start > max(resumed, default=act) for c in finished), (
        f"no capture of antenna {ant} after it resumed: {[(c.ant, c.start) for c in finished]}")
    end = run.regs[-1]
    if kind == "engine_reset":
        assert end.discards == 1 and end.reason == REASON_RESET, f"{end.discards} discards, reason {end.reason}"
    else:
        assert end.discards == 0, f"{end.discards} discards, reason {end.reason}"
    assert result.passed, result.summary()
