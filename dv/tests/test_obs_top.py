from dataclasses import dataclass

import numpy as np
import pytest

import hdfe_model as hm
import hdfe_model_regs as regs
import ofdm
import pa_model

SYMBOL = 1024
CAP_SAMPLES = 16384
CAP_BEATS = CAP_SAMPLES // 2
STIM_SAMPLES = 110_000
DPD_ON = 0x4000_0000
IRQ_DONE = 1 << 24
IRQ_DISCARD = 1 << 25
STATUS_FULL = 1 << 1

# a mute or a flip lands with an epoch change, and the epoch reason comes first
REASON = {"epoch": 1, "flip": 1, "mute": 1, "stall": 3, "gap": 4, "uplink": 5, "path_reset": 6, "engine_reset": 6}

PATTERN = {"all": [0x3FFF], "uplink": [0x3FFF, 0], "dddsu": [0x3FFF, 0x3FFF, 0x3FFF, 0x000F, 0]}


# files


def lut_words(curve, tilt):
    entries = np.arange(hm.LUT_ENTRIES) / (hm.LUT_ENTRIES - 1)
    gain_i = np.round(16384 * (1.0 + curve * entries**2)).astype(np.int64)
    gain_q = np.round(16384 * tilt * entries).astype(np.int64)
    return hm.join_words(gain_i, gain_q)


def write_lut(path, words):
    with open(path, "w") as out:
        for first in range(0, len(words), 4):
            beat = 0
            for index, word in enumerate(words[first:first + 4]):
                beat |= int(word) << (32 * index)
            out.write(f"{beat:032x}\n")
    return path


@dataclass
class Loop:
    """Stimulus, LUT and RF loop files of one run, and the plusargs naming them."""

    folder: object
    ant: int
    delay: int = 7
    predistort: bool = True
    flip_table: bool = False

    def __post_init__(self):
        self.folder.mkdir(parents=True, exist_ok=True)
        self.params = pa_model.default_loop(self.delay)
        self.params.write(self.folder / "rfloop.txt")
        self.luta = lut_words(0.30, 0.05)
        self.lutb = lut_words(-0.20, -0.08)
        words = ofdm.random_words(STIM_SAMPLES, seed=17 + self.ant, rms=0.25)
        self.words = np.asarray(words, dtype=np.int64)
        self.tuser = (np.arange(STIM_SAMPLES) % SYMBOL) == 0
        self.plusargs = [
            f"+RFLOOP={self.folder / 'rfloop.txt'}",
            f"+RFLOG={self.folder / 'rflog.txt'}",
            f"+ANT={self.ant}",
        ]
        if self.predistort:
            self.plusargs.append(f"+LUTA={write_lut(self.folder / 'luta.txt', self.luta)}")
        if self.flip_table:
            self.plusargs.append(f"+LUTB={write_lut(self.folder / 'lutb.txt', self.lutb)}")

    def stim(self):
        ofdm.write_stim(self.folder / "stim.txt", self.words, self.tuser)
        return {self.ant: self.folder / "stim.txt"}

    def path_model(self, num_lut, commits):
        luts = hm.identity_luts(num_lut)
        for bank, words in ((1, self.luta), (0, self.lutb)):
            i_part, q_part = hm.lut_from_words(words)
            luts[0][0][bank, :] = i_part
            luts[0][1][bank, :] = q_part
        path = hm.TxPath(num_lut, luts=luts)
        result = path.run(self.words, self.tuser, commits)
        x_words = hm.join_words(*result.cap_x) & 0xFFFFFFFF
        u_words = hm.join_words(*result.cap_u) & 0xFFFFFFFF
        return x_words, u_words, path.schedule


# logs


@dataclass
class Regs:
    label: str
    tag: int
    time: int
    done: int
    discards: int
    reason: int
    status: int
    irq: int


def reg_events(result, label=None):
    found = []
    for event in result.events("obs_regs"):
        words = event.fields
        regs_seen = Regs(words[0], int(words[1], 16), int(words[2], 16), int(words[3]), int(words[4]),
                         int(words[5]), int(words[6], 16), int(words[7], 16))
        if label is None or regs_seen.label == label:
            found.append(regs_seen)
    return found


def buffer_words(path):
    beats = [int(line, 16) for line in path.read_text().split()]
    words = [(beat >> (32 * index)) & 0xFFFFFFFF for beat in beats for index in range(4)]
    return np.asarray(words, dtype=np.int64)


def commit_events(result, ant):
    address = regs.ant_reg(ant, regs.ANT_COMMIT_CTRL)
    return [
        event
        for event in result.events("apb_w")
        if int(event.fields[0], 16) == address and int(event.fields[1], 16) & (1 << regs.COMMIT_REQUEST_BIT)
    ]


def landing(event, ant, mode, accepted, tag=None):
    first = event.accepted[ant]
    if mode == regs.MODE_SAMPLE:
        return first
    for index, when in accepted[first:]:
        if when >= tag:
            return index
    return None


def group(build, predistort):
    return regs.make_group(build, out_ctrl=0, dpd_ctrl=DPD_ON if predistort else regs.DEFAULT_GROUP[regs.DPD_CTRL])


def run_checked(sim, **kwargs):
    result = sim.run(**kwargs)
    assert result.passed, result.summary()
    return result


def capture_start(x_seen, x_model, tuser):
    """Input sample whose start of symbol opened the capture, found by content."""
    found = []
    for start in np.nonzero(tuser)[0]:
        window = x_model[2 * start:2 * start + CAP_SAMPLES]
        if len(window) == CAP_SAMPLES and np.array_equal(window, x_seen):
            found.append(int(start))
    return found


def check_y(loop, outdir, cap_time, delay, ant):
    """y against the beats the receiver model delivered, and the model against its twin."""
    log = pa_model.LoopLog.read(loop.folder / "rflog.txt")
    y_seen = buffer_words(outdir / "cap_y.txt")
    cycle = read_times(loop.folder / "rflog.txt").get(cap_time)
    assert cycle is not None, f"no cycle with time count {cap_time:x} in the RF loop log"
    first = cycle + delay
    index = {int(c): i for i, c in enumerate(log.cycle)}
    problems = []
    expected = []
    for beat in range(CAP_BEATS):
        row = index.get(first + beat)
        if row is None or not log.taken[row]:
            problems.append(f"no observation beat taken in cycle {first + beat}")
            break
        value = int(log.obs_out[row])
        expected += [value & 0xFFFFFFFF, value >> 32]
    if not problems:
        wrong = np.nonzero(np.asarray(expected, dtype=np.int64) != y_seen)[0]
        if len(wrong):
            problems.append(f"y: {len(wrong)} samples differ from the delivered stream, first at {wrong[0]}")
    assert not problems, "\n".join(problems)

    lead = pa_model.replay_lead(loop.params) + 1
    selected = log.select[(log.cycle >= first - lead) & (log.cycle < first + CAP_BEATS)]
    assert np.all(selected == ant), "selection changed during the capture"
    cycles, beats = pa_model.replay(loop.params, log, first - 1, first + CAP_BEATS - 1)
    seen = np.array([int(log.obs_out[index[int(c)]]) for c in cycles], dtype=np.uint64)
    twin = pa_model.beats_to_complex(beats) * pa_model.FULL_SCALE
    model = pa_model.beats_to_complex(seen) * pa_model.FULL_SCALE
    error = np.maximum(np.abs(twin.real - model.real), np.abs(twin.imag - model.imag))
    assert error.max() <= 1, f"SV receiver and its twin differ by up to {error.max()} LSB"
    assert np.mean(error > 0) < 1e-3, f"{np.mean(error > 0):.4f} of receiver samples differ by one LSB"


def read_times(path):
    """time count -> cycle, from the RF loop log."""
    found = {}
    with open(path) as log:
        for line in log:
            words = line.split()
            found[int(words[1], 16)] = int(words[0])
    return found


# capture contents


@pytest.mark.parametrize("delay", [0, 37, 1023])
def test_capture_contents(sim, hdfe_build, delay):
    """x and u bit for bit against the path model, y against the delivered stream."""
    ant = sim.params["NUM_ANT"] - 1
    loop = Loop(sim.folder / "files", ant)
    result = run_checked(
        sim, test="obs_capture", stim=loop.stim(), acc=[ant], dac=False,
        plusargs=loop.plusargs + [f"+DELAY={delay}", "+SYMLEN=1024"],
    )
    done = reg_events(result, "done")[0]

    commits = commit_events(result, ant)
    assert len(commits) == 1
    index = landing(commits[0], ant, regs.MODE_SAMPLE, result.accepted(ant))
    model_commits = [hm.Commit(index, group(hdfe_build, True), flip=True)]
    x_model, u_model, _ = loop.path_model(sim.params["NUM_LUT"], model_commits)

    x_seen = buffer_words(result.outdir / "cap_x.txt")
    u_seen = buffer_words(result.outdir / "cap_u.txt")
    starts = capture_start(x_seen, x_model, loop.tuser)
    assert len(starts) == 1, f"x matches the model at {len(starts)} starts of symbol"
    start = starts[0]
    assert start > index
    wrong = np.nonzero(u_model[2 * start:2 * start + CAP_SAMPLES] != u_seen)[0]
    assert len(wrong) == 0, f"u: {len(wrong)} samples differ, first at {wrong[0]}"

    assert done.tag & 3 == ant
    assert (done.tag >> 4) & 1 == 1
    assert done.tag >> 16 == 1
    assert done.done == 1 and done.discards == 0
    assert done.irq & IRQ_DONE and not done.irq & IRQ_DISCARD
    accepted_time = dict(result.accepted(ant))[start]
    assert 0 < done.time - accepted_time < SYMBOL, "capture time far from its start of symbol"

    check_y(loop, result.outdir, done.time, delay, ant)


# flips racing an armed capture


@pytest.mark.parametrize("offset", [1, 260, 436, 437, 438, 499])
def test_flip_while_armed(sim, hdfe_build, offset):
    """The capture waits or is discarded, and a finished capture is tagged by its samples."""
    ant = 0
    loop = Loop(sim.folder / "files", ant, flip_table=True)
    result = run_checked(
        sim, test="obs_flip", stim=loop.stim(), acc=[ant], dac=False,
        plusargs=loop.plusargs + [f"+OFFSET={offset}", "+SYMLEN=1024"],
    )
    done = reg_events(result, "done")[0]
    flip = result.events("obs_flip")[0]
    symbol, tag = int(flip.fields[0]), int(flip.fields[2], 16)

    commits = commit_events(result, ant)
    assert len(commits) == 2
    accepted = result.accepted(ant)
    first = landing(commits[0], ant, regs.MODE_SAMPLE, accepted)
    second = landing(commits[1], ant, regs.MODE_TAG, accepted, tag)
    assert second == symbol + offset, f"flip landed on sample {second}, wanted {symbol + offset}"
    words = group(hdfe_build, True)
    model_commits = [hm.Commit(first, words, flip=True), hm.Commit(second, words, flip=True)]
    x_model, u_model, schedule = loop.path_model(sim.params["NUM_LUT"], model_commits)

    x_seen = buffer_words(result.outdir / "cap_x.txt")
    u_seen = buffer_words(result.outdir / "cap_u.txt")
    starts = capture_start(x_seen, x_model, loop.tuser)
    assert len(starts) == 1, f"x matches the model at {len(starts)} starts of symbol"
    start = starts[0]
    wrong = np.nonzero(u_model[2 * start:2 * start + CAP_SAMPLES] != u_seen)[0]
    assert len(wrong) == 0, f"u: {len(wrong)} samples differ from the bank in force, first at {wrong[0]}"

    assert start >= second, f"capture opened at sample {start}, before the flip at {second}"
    bank = int(schedule.bank[start])
    assert (done.tag >> 4) & 1 == bank and done.tag >> 16 == 2, f"tag {done.tag:08x}"
    assert done.done == 1
    assert done.discards in (0, 1)
    if done.discards:
        assert done.reason == 1


# discards


@pytest.mark.parametrize("cause", list(REASON))
def test_discard_reason(sim, cause):
    """Each disturbance alone discards the capture with its reason and interrupt bit."""
    ant = 0
    loop = Loop(sim.folder / "files", ant, delay=3, predistort=False)
    plusargs = [p for p in loop.plusargs if not p.startswith("+RFLOG")]
    result = run_checked(
        sim, test="obs_discard", dac=False, plusargs=plusargs + [f"+CAUSE={cause}", "+SYMLEN=1024", "+DELAY=5"]
    )
    before = reg_events(result, "before")[0]
    after = reg_events(result, "after")[0]
    assert after.discards == before.discards + 1, f"{after.discards - before.discards} discards"
    assert after.done == before.done == 0
    assert after.reason == REASON[cause], f"reason {after.reason}, expected {REASON[cause]}"
    assert after.irq & IRQ_DISCARD and not after.irq & IRQ_DONE
    assert after.tag == before.tag and not after.status & STATUS_FULL


# schedule


def edges(result, kind):
    return [(event.cycle, int(event.fields[0])) for event in result.events(kind)]


def rotation_order(num_ant, eligible, count):
    order = []
    last = num_ant - 1
    for _ in range(count):
        for step in range(1, num_ant + 1):
            candidate = (last + step) % num_ant
            if candidate in eligible:
                order.append(candidate)
                last = candidate
                break
    return order


def test_rotation_and_settle(sim):
    """Round robin over eligible antennas only, with the settle time seen at the ports."""
    num_ant = sim.params["NUM_ANT"]
    if num_ant == 4:
        unmuted, enabled = {0, 2, 3}, {0, 1, 2}
    else:
        unmuted, enabled = {1}, {0, 1}
    settle = 100
    captures = 4 if num_ant == 4 else 3
    loop = Loop(sim.folder / "files", 0, predistort=False)
    plusargs = [p for p in loop.plusargs if not p.startswith("+RFLOG")]
    mask = lambda ants: f"{sum(1 << a for a in ants):x}"  # noqa: E731
    result = run_checked(
        sim, test="obs_rotation", dac=False,
        plusargs=plusargs + ["+SYMLEN=1024", f"+UNMUTED={mask(unmuted)}", f"+ENABLED={mask(enabled)}",
                             f"+SETTLE={settle}", f"+CAPTURES={captures}"],
    )
    eligible = unmuted & enabled
    tags = [r.tag & 3 for r in reg_events(result, "done")]
    assert tags == rotation_order(num_ant, eligible, captures), f"captured antennas {tags}"
    assert all(r.discards == 0 for r in reg_events(result, "done"))

    selections = edges(result, "obs_sel")
    settles = edges(result, "obs_settle")
    rises = [cycle for cycle, level in settles if level == 1]
    falls = [cycle for cycle, level in settles if level == 0]
    assert rises, "obs_settle never rose"
    # the run may end while the switch settles for the next capture
    assert len(rises) - len(falls) in (0, 1)
    for rise, fall in zip(rises, falls):
        assert fall - rise == settle, f"obs_settle high for {fall - rise} cycles from cycle {rise}"
    for cycle, _ in selections:
        assert cycle in rises, f"obs_ant_sel changed in cycle {cycle} outside a settle start"
    assert len(falls) == (captures if len(eligible) > 1 else 1)


# TDD


def slot_strobes(result):
    period, phase = (int(v) for v in result.events("obs_slot")[0].fields)
    return period, phase


def downlink_check(result, period, phase):
    """Every finished capture opened after alignment and covers downlink symbols only.

    The symbol at the tap in the first capture cycle is the last one that
    entered the path before it, because the path latency is shorter than a
    symbol.
    """
    sos_times = np.array([when for index, when in result.accepted(0) if index % SYMBOL == 0], dtype=np.int64)
    resets = [event.time for event in result.events("reset")]
    settings = [(event.time, int(event.fields[1], 16)) for event in result.events("obs_tdd")]
    pattern = PATTERN["dddsu"]
    problems = []
    for sos in sos_times[sos_times > settings[0][0]]:
        if not 0 < (sos - phase) % SYMBOL < 64:
            problems.append(f"start of symbol at {sos:x} is not just after the strobe grid")
    for seen in reg_events(result, "event"):
        if seen.done == 0:
            continue
        start = seen.time
        since = max([when for when in resets if when < start], default=0)
        t0 = [value for when, value in settings if since <= when < start]
        if not t0:
            problems.append(f"capture at {start:x} with no TDD_T0 written since the reset")
            continue
        align = phase + -(-(t0[0] - phase) // period) * period
        if start < align:
            problems.append(f"capture at {start:x} before alignment at {align:x}")
            continue
        first = sos_times[sos_times < start][-1]
        for sos in sos_times[(sos_times >= first) & (sos_times < first + CAP_BEATS)]:
            slot_start = phase + ((sos - phase) // period) * period
            symbol = (sos - slot_start) // SYMBOL
            slot = ((slot_start - align) // period) % len(pattern)
            if not (pattern[slot] >> symbol) & 1:
                problems.append(f"capture at {start:x} covers slot {slot} symbol {symbol}")
    return problems


@pytest.mark.parametrize("reset", ["engine", "hw"])
def test_tdd_alignment(sim, reset):
    """Reset in slot 2 of D D D S U with strobes running: captures on downlink symbols only."""
    loop = Loop(sim.folder / "files", 0, predistort=False)
    plusargs = [p for p in loop.plusargs if not p.startswith("+RFLOG")]
    result = run_checked(
        sim, test="obs_tdd", dac=False, acc=[0], watchdog=400_000,
        plusargs=plusargs + ["+SYMLEN=1024", f"+RESET={reset}"],
    )
    period, phase = slot_strobes(result)
    problems = downlink_check(result, period, phase)
    assert not problems, "\n".join(problems[:10])
    reset_time = result.events("obs_reset")[0].time
    after = [r for r in reg_events(result, "event") if r.time > reset_time and r.done]
    assert len(after) >= 2, "fewer than two captures after the reset"


# bus reads racing a capture


def test_reads_racing_capture(sim):
    """A read that reaches the buffer from the first capture cycle to the cycle before done is refused.

    The delay from the AR handshake to the capture port is not seen at the
    ports, so the rule must hold for one fixed delay of at most 8 cycles.
    """
    delay = 5
    loop = Loop(sim.folder / "files", 0, predistort=False)
    plusargs = [p for p in loop.plusargs if not p.startswith("+RFLOG")]
    result = run_checked(sim, test="obs_race", dac=False, plusargs=plusargs + ["+SYMLEN=1024", f"+DELAY={delay}"])
    done = reg_events(result, "done")[0]
    requests = [event.time for event in result.events("obs_ar")]
    responses = [int(event.fields[0]) for event in result.events("obs_r")]
    assert len(requests) == len(responses) and requests
    first, last = done.time, done.time + delay + CAP_BEATS
    assert requests[0] < first and requests[-1] > last + 8, "reads do not cover the capture"
    best = None
    for window in range(9):
        wrong = []
        for when, resp in zip(requests, responses):
            expected = regs.RESP_SLVERR if first <= when + window <= last else regs.RESP_OKAY
            if resp != expected:
                wrong.append(f"read accepted at {when:x}: resp {resp}, expected {expected} with a delay of {window}")
        if best is None or len(wrong) < len(best):
            best = wrong
    assert not best, "\n".join(best[:10])
