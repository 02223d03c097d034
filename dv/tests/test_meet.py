"""Requests that meet in one cycle: window reads against a capture or run start, beats on one memory,
an overpower fire in the first cycle of a path reset."""

import numpy as np
import pytest

import hdfe_model as hm
import hdfe_model_regs as regs
from test_obs_top import Loop
from test_prot_shutdown import THRESH, ProtBench

CAP_BEATS = 8192
MONITOR = ["+AXIMON=1", "+AXIGAP=0", "+AXIBP=0"]

# pace of each memory in cycles: read beats alone, write beats alone, a read and a write burst together
PACE = {
    "cap": (1, 3, 4),
    "pulse": (3, 3, 6),
    "lut": (2, 8, 10),
    "mat": (2, 1, 3),
}


class Part:
    """Window handshakes between two marks of the event log."""

    def __init__(self, name):
        self.name = name
        self.ar, self.r, self.aw, self.w, self.b = [], [], [], [], []

    def add(self, event):
        getattr(self, event.kind[4:]).append(event)


def split_parts(result, prefix):
    parts = {}
    current = None
    for event in result.events():
        if event.kind == "mark" and event.fields and event.fields[0] == prefix:
            current = Part(" ".join(event.fields[1:]))
            parts[current.name] = current
        elif event.kind.startswith("mon_") and current is not None:
            current.add(event)
    return parts


def reg_values(result):
    values = {}
    for event in result.events("meet_reg"):
        label = " ".join(event.fields[:-2])
        values[label] = int(event.fields[-1], 16)
    return values


def resp_of(event):
    return int(event.fields[0])


def data_of(event):
    return int(event.fields[1], 16)


def intervals(events):
    return [later.cycle - earlier.cycle for earlier, later in zip(events, events[1:])]


# capture buffer and matrix reads against the start of a capture and of its run


DELAY = 5
RUNS = {}


def start_run(sim):
    """One run per build, shared by the two tests below."""
    if sim.build not in RUNS:
        RUNS[sim.build] = start_problems(sim)
    return RUNS[sim.build]


def start_problems(sim):
    """Beats taken before the start answer OKAY with old data, from the start on SLVERR.

    Rounds 1 to 3 take beat 0 of a capture-buffer burst at c - 2, c - 1 and
    c. Rounds 4 and 5 take a matrix beat at r and at r + 1, r being the
    capture's last sample cycle. The matrix-only run starts in r + 1 and
    ENG_STATUS bit 0 is set from r + 2. Round 6 reads the buffer from
    r - 2 to r + 3, across the hand-over from the capture to the run. Each
    run is aborted by the engine soft reset once placed. Problems of the
    matrix beats taken at r + 1 and r + 2 are kept apart.
    """
    delay = DELAY
    loop = Loop(sim.folder / "files", 0, predistort=False)
    plusargs = [p for p in loop.plusargs if not p.startswith("+RFLOG")]
    result = sim.run(test="meet_cap_start", dac=False, watchdog=400_000,
                     plusargs=plusargs + MONITOR + ["+SYMLEN=1024", f"+DELAY={delay}"])
    if not result.passed:
        return [result.summary()], []
    parts = split_parts(result, "meet_round")
    values = reg_values(result)
    fills = {}
    for event in result.events("meet_fill"):
        fills.setdefault(int(event.fields[0]), []).append(int(event.fields[2], 16))
    # the reference burst follows its own mark
    matrix_reads = [event for event in result.events() if event.kind in ("mark", "mon_r")]
    reference = []
    collecting = False
    for event in matrix_reads:
        if event.kind == "mark":
            collecting = event.fields[0] == "meet_matrix_before"
            continue
        if collecting:
            assert resp_of(event) == regs.RESP_OKAY, "matrix read before any run refused"
            reference.append(data_of(event))
    assert len(reference) == 4, f"{len(reference)} reference matrix beats"

    problems = []
    late = []
    if len(parts) != 6:
        return [f"rounds logged: {sorted(parts)}"], late
    for name, part in sorted(parts.items()):
        number = int(name.split()[0])
        predicted = int(name.split()[1], 16)
        start = values[f"cap_time {number}"]
        if start != predicted & 0xFFFFFFFF:
            problems.append(f"round {number}: the capture started at {start:x}, {predicted:x} predicted, "
                            f"so the reads were not placed")
            continue
        if len(part.ar) != 1:
            problems.append(f"round {number}: {len(part.ar)} read bursts")
            continue
        handshake = part.ar[0].time
        beats = part.r
        last = start + delay + CAP_BEATS - 1
        if number <= 3:
            wanted = start - 2 + (number - 1)
            if handshake + 3 != wanted:
                problems.append(f"round {number}: beat 0 taken at {handshake + 3:x}, placed for {wanted:x}")
            for index, event in enumerate(beats):
                taken = handshake + 3 + index
                expected = regs.RESP_SLVERR if taken >= start else regs.RESP_OKAY
                if event.time != handshake + 8 + index:
                    problems.append(f"round {number} beat {index}: presented at {event.time:x}, "
                                    f"{handshake + 8 + index:x} expected")
                if resp_of(event) != expected:
                    problems.append(f"round {number} beat {index}: taken at c{taken - start:+d}, resp "
                                    f"{resp_of(event)}, {expected} expected")
                elif expected == regs.RESP_OKAY and data_of(event) != fills[number][index]:
                    problems.append(f"round {number} beat {index}: data {data_of(event):032x} is not the "
                                    f"buffer from before the capture ({fills[number][index]:032x})")
        elif number in (4, 5):
            run_start = last + 1
            wanted = last - 2 + (number - 4)
            if handshake + 3 != wanted:
                problems.append(f"round {number}: matrix beat 0 taken at {handshake + 3:x}, placed for {wanted:x}")
            refused = False
            for index, event in enumerate(beats):
                if refused:
                    if resp_of(event) != regs.RESP_SLVERR:
                        problems.append(f"round {number} beat {index}: resp {resp_of(event)} after a refused "
                                        f"beat while the run is in progress")
                    continue
                taken = handshake + 3 + 2 * index
                expected = regs.RESP_SLVERR if taken > run_start else regs.RESP_OKAY
                meeting = late if taken - run_start in (0, 1) else problems
                if event.time != taken + 5:
                    problems.append(f"round {number} beat {index}: presented at {event.time:x}, "
                                    f"{taken + 5:x} expected")
                if resp_of(event) != expected:
                    text = (f"round {number} beat {index}: taken at r{taken - last:+d}, resp "
                            f"{resp_of(event)}, {expected} expected")
                    meeting.append(text)
                elif expected == regs.RESP_OKAY and data_of(event) != reference[index]:
                    meeting.append(f"round {number} beat {index}: data {data_of(event):032x} is not the "
                                   f"matrix from before the run ({reference[index]:032x})")
                refused = expected == regs.RESP_SLVERR
        else:
            if handshake + 3 != last - 2:
                problems.append(f"round {number}: beat 0 taken at {handshake + 3:x}, placed for {last - 2:x}")
            for index, event in enumerate(beats):
                if event.time != handshake + 8 + index:
                    problems.append(f"round {number} beat {index}: presented at {event.time:x}, "
                                    f"{handshake + 8 + index:x} expected")
                if resp_of(event) != regs.RESP_SLVERR:
                    taken = handshake + 3 + index
                    problems.append(f"round {number} beat {index}: taken at r{taken - last:+d}, resp "
                                    f"{resp_of(event)}, SLVERR expected from capture into run")
        if number >= 4:
            if not values[f"eng_status {number}"] & 1:
                problems.append(f"round {number}: ENG_STATUS 0x{values[f'eng_status {number}']:08x}, no run started")
            if values[f"eng_after {number}"] & 1:
                problems.append(f"round {number}: the engine soft reset did not end the run")
        expected_beats = {1: 4, 2: 2, 3: 2, 4: 4, 5: 4, 6: 6}[number]
        if len(beats) != expected_beats:
            problems.append(f"round {number}: {len(beats)} beats, {expected_beats} expected")
    if values.get("aborts") != 3:
        problems.append(f"ENG_ABORTS {values.get('aborts')}, three aborted runs expected")
    return problems, late


def test_reads_meet_capture_and_run_start(sim):
    """Capture-buffer reads around c and r, and matrix reads up to r and from r + 3."""
    problems, _ = start_run(sim)
    assert not problems, "\n".join(problems)


def test_matrix_read_after_run_start(sim):
    """A matrix beat taken in the run's start cycle r + 1 answers OKAY with the old matrix, one at r + 2 SLVERR."""
    problems, late = start_run(sim)
    assert not problems, "\n".join(problems)
    assert not late, "\n".join(late)


# pace of the memories and read and write beats that meet on one memory


def test_memory_pace_and_turns(sim):
    """Each memory's pace alone and with both channels, turns from the first meeting after rst_n."""
    result = sim.run(test="meet_pace", dac=False, plusargs=MONITOR)
    assert result.passed, result.summary()
    parts = split_parts(result, "meet_part")
    problems = []

    # a streaming read meets each one-beat write; the read goes first at the
    # first meeting, the write at the next cycle, so the read waited last and
    # goes first again at every later write
    lone = parts["lone_cap_write"]
    latency = lone.b[0].cycle - lone.w[0].cycle
    meetings = parts["meetings"]
    delays = [b.cycle - w.cycle - latency for w, b in zip(meetings.w, meetings.b)]
    if delays != [1, 1, 1]:
        problems.append(f"meetings: write responses {delays} cycles later than a lone write, [1, 1, 1] expected "
                        f"(read first after rst_n, then turns)")
    handshake = meetings.ar[0].cycle
    gaps = intervals(meetings.r)
    if sorted(gaps)[-3:] != [4, 4, 4] or gaps.count(1) != len(gaps) - 3:
        problems.append(f"meetings: read beat intervals {sorted(set(gaps))}, three gaps of four expected")
    if meetings.r[0].cycle != handshake + 8:
        problems.append(f"meetings: first read beat at H+{meetings.r[0].cycle - handshake}, H+8 expected")

    for memory, (read_pace, write_pace, both) in PACE.items():
        reads = parts[f"{memory}_read"]
        got = intervals(reads.r)
        if set(got) != {read_pace}:
            problems.append(f"{memory} read alone: intervals {got}, {read_pace} expected")
        start = reads.ar[0].cycle
        if memory == "cap" and [e.cycle - start for e in reads.r] != [8 + i for i in range(len(reads.r))]:
            problems.append(f"cap read alone: beats at H+{[e.cycle - start for e in reads.r]}")
        if memory == "mat" and [e.cycle - start for e in reads.r] != [8 + 2 * i for i in range(len(reads.r))]:
            problems.append(f"mat read alone: beats at H+{[e.cycle - start for e in reads.r]}")
        writes = parts[f"{memory}_write"]
        got = intervals(writes.w)[-8:]
        if set(got) != {write_pace}:
            problems.append(f"{memory} write alone: steady intervals {got}, {write_pace} expected")
        pair = parts[f"{memory}_both"]
        read_steady = intervals(pair.r)[4:-4]
        write_steady = intervals(pair.w)[6:-6]
        if set(read_steady) != {both} or set(write_steady) != {both}:
            problems.append(f"{memory} read and write together: read intervals {read_steady}, write intervals "
                            f"{write_steady}, one of each every {both} cycles expected")

    # bursts on two memories pass in the same cycles
    pair = parts["cap_read_lut_write"]
    start = pair.ar[0].cycle
    if [e.cycle - start for e in pair.r] != [8 + i for i in range(len(pair.r))]:
        problems.append(f"cap read beside a LUT write: beats at H+{[e.cycle - start for e in pair.r]}")
    if set(intervals(pair.w)[-4:]) != {8}:
        problems.append(f"LUT write beside a cap read: intervals {intervals(pair.w)}")
    pair = parts["mat_read_cap_write"]
    start = pair.ar[0].cycle
    if [e.cycle - start for e in pair.r] != [8 + 2 * i for i in range(len(pair.r))]:
        problems.append(f"matrix read beside a cap write: beats at H+{[e.cycle - start for e in pair.r]}")
    if set(intervals(pair.w)[-6:]) != {3}:
        problems.append(f"cap write beside a matrix read: intervals {intervals(pair.w)}")
    pair = parts["lut_read_pulse_write"]
    if set(intervals(pair.r)) != {2} or set(intervals(pair.w)[-6:]) != {3}:
        problems.append(f"LUT read beside a pulse write: read intervals {intervals(pair.r)}, write intervals "
                        f"{intervals(pair.w)}")
    assert not problems, "\n".join(problems)


# overpower fire against the first cycle of a path soft reset

FIRE_AT = 1500


@pytest.mark.parametrize("offset", [-1, 0, 1], ids=["before", "first", "second"])
def test_overpower_fire_in_reset(sim, offset):
    """The fire lands one cycle before, in the first or in the second cycle of a path reset.

    Up to the first cycle the fire counts: fault, IRQ bit, and the output
    leaves the reset shut until the fault is cleared and an unmute commit
    lands. In the second cycle the check of the firing beat is dropped.
    """
    bench = ProtBench(sim, f"ovp_reset{offset + 1}", num_samples=5000, seed=47, gap=0, backpressure=0)
    ant = bench.num_ant - 1
    latency = bench.latency
    bench.burst(ant, FIRE_AT, 4)
    bench.step(ant, latency + 10)
    bench.commit(ant, out_ctrl=0, out_ramp=32, ovp_thresh=THRESH, ovp_ctrl=2)

    # the model's firing beat, from the whole stimulus as one segment
    record = bench.ants[ant]
    count = FIRE_AT + latency + 300
    words = record.words[:count]
    commits = bench.planned_commits(ant)[0]
    path = hm.TxPath(bench.num_lut, pulses=bench.model_pulses(ant), luts=bench.model_luts(ant))
    model = path.run(words, record.tuser[:count], commits, group=record.segments[0].group,
                     bank=record.segments[0].bank, protection=hm.Protection(False, [], stop=None))
    fires = list(path.output.fires)
    assert fires, "the model does not fire"
    fire_beat = (2 * latency + fires[0]) // 2
    model_beats = [int(beat) for beat in model.dac_beats(latency, len(words))]
    placed = fire_beat - offset

    bench.step(ant, count - record.count, wait=False)
    bench.line(f"apb_w_at_dac {ant} {placed} 0x{regs.REG_SOFT_RESET:04x} 0x{1 << ant:x}")
    bench.line("wait 16")
    bench.apb_w(regs.REG_SOFT_RESET, 0)
    bench.wait(ant)

    # the forced token of the release leaves before any commit is made
    bench.step(ant, latency + 50)
    bench.line("wait 100")
    bench.line(f"apb_log 0x{regs.ant_reg(ant, regs.ANT_OVP_STATUS):04x}")
    bench.line(f"apb_log 0x{regs.REG_IRQ_STATUS:04x}")

    # an unmute commit before the clear, then the clear and a second unmute
    bench.mark("unmute_held")
    bench.commit(ant, out_ctrl=0, out_ramp=32)
    bench.step(ant, 300)
    bench.line("wait 100")
    bench.clear_fault(ant)
    bench.mark("unmute_free")
    bench.commit(ant, out_ctrl=0, out_ramp=32)
    bench.step(ant, 400)
    bench.line("wait 200")
    result = bench.run()
    assert result.passed, result.summary()

    problems = []
    at_dac = result.events("dac_at")
    writes = [e for e in result.events("apb_w") if int(e.fields[0], 16) == regs.REG_SOFT_RESET
              and int(e.fields[1], 16) != 0]
    assert len(at_dac) == 1 and len(writes) == 1, "the placed reset was not logged"
    presented = at_dac[0].cycle
    write = writes[0]
    if write.cycle != presented + 2 or write.dac[ant] != placed + 3:
        problems.append(f"reset write at {write.cycle} with {write.dac[ant]} DAC beats, beat {placed} presented at "
                        f"{presented}: the path did not run at full rate or the write was not placed")
    reset = write.cycle + 2
    fire_cycle = presented + (fire_beat - placed) + 4
    print(f"fire in cycle {fire_cycle}, reset from cycle {reset} (offset {fire_cycle - reset})")

    # beats presented up to the cycle before the reset, R - 1
    seen = result.dac_beats(ant)
    kept = placed + 4
    if seen[:kept] != model_beats[:kept]:
        first = next(i for i, (a, b) in enumerate(zip(seen, model_beats)) if a != b)
        problems.append(f"DAC beat {first} before the reset differs from the model")
    logs = {int(e.fields[0], 16): int(e.fields[1], 16) for e in result.events("apb_r")}
    fault = logs[regs.ant_reg(ant, regs.ANT_OVP_STATUS)] & 1
    irq = (logs[regs.REG_IRQ_STATUS] >> (regs.IRQ_OVP_LSB + ant)) & 1
    counted = offset <= 0
    if fault != counted or irq != counted:
        problems.append(f"after the reset: fault {fault}, IRQ bit {irq}, both {int(counted)} expected")

    # zero from the reset until the unmute after the clear has landed
    marks = {e.fields[0]: e for e in result.events("mark")}
    free = marks["unmute_free"].dac[ant]
    held = marks["unmute_held"].dac[ant]
    power = hm.sample_power(*hm.beat_parts(seen))
    quiet_until = 2 * (free if counted else held)
    loud = np.nonzero(power[2 * kept:quiet_until])[0]
    if len(loud):
        problems.append(f"DAC sample {2 * kept + int(loud[0])} is not zero after the reset "
                        f"{'before the clear and unmute' if counted else 'before the unmute'}")
    if not np.any(power[quiet_until:]):
        problems.append("the output stays zero after the clear and the unmute commit")
    assert not problems, "\n".join(problems)

