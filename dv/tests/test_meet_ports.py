import re

import numpy as np
import pytest

import dirlib_bench as db
import hdfe_model as hm
import hdfe_model_regs as regs
from test_prot_shutdown import THRESH, ProtBench

LATENCY = db.path_latency()
STATUS_BUSY = 0x3
STATUS_OWNER = 0x20
STATUS_FLIP = 0x40
REG_ADAPT_CTRL = 0x114
REG_COEF_MAP = 0x180
COEF_MAP0_DEFAULT = 0x3020_1000
IRQ_REFUSE_LSB = 4
REQUEST = regs.commit_word(regs.MODE_SAMPLE)
TAG_REQUEST = regs.commit_word(regs.MODE_TAG)
FLIP_REQUEST = regs.commit_word(regs.MODE_SAMPLE, flip=True)
ERROR_LINE = re.compile(r"apb write 0x([0-9a-f]{4}) data 0x([0-9a-f]{8}) strb f: pslverr 1, expected 0")


class Script:
    """Script lines, with the label of every logged read in order."""

    def __init__(self):
        self.lines = []
        self.labels = []

    def op(self, text):
        self.lines.append(text)

    def write(self, address, value, err=0):
        self.op(f"apb_w 0x{address:04x} 0x{value & 0xFFFFFFFF:08x} {err}")

    def log(self, label, address):
        self.labels.append(label)
        self.op(f"apb_log 0x{address:04x}")

    def at_beat(self, ant, beat, address, value):
        """Write that acts two cycles after DAC beat `beat` is presented."""
        self.op(f"apb_w_at_dac {ant} {beat} 0x{address:04x} 0x{value & 0xFFFFFFFF:08x}")

    def idle(self, ant, cycles=4000):
        self.op(f"apb_poll 0x{regs.ant_reg(ant, regs.ANT_COMMIT_STATUS):04x} 0 0x{STATUS_BUSY:x} {cycles}")


def logged(result, script):
    reads = result.events("apb_r")
    assert len(reads) == len(script.labels), f"{len(reads)} reads logged, {len(script.labels)} in the script"
    return {label: int(event.fields[1], 16) for label, event in zip(script.labels, reads)}


def placed_writes(result):
    """The apb_w event of every write placed on a DAC beat, in order."""
    writes = result.events("apb_w")
    found = []
    for mark in result.events("dac_at"):
        found.append(next(event for event in writes if event.cycle > mark.cycle))
    return found


def pslverr(event):
    return int(event.fields[3])


def check_errors(result, placed):
    """The run ended, and its only errors are placed writes that answered pslverr."""
    assert result.errors >= 0, result.summary()
    refused = {(int(event.fields[0], 16), int(event.fields[1], 16)) for event in placed if pslverr(event)}
    others = []
    for line in result.error_lines():
        match = ERROR_LINE.search(line)
        if match is None or (int(match.group(1), 16), int(match.group(2), 16)) not in refused:
            others.append(line)
    assert not others, "\n".join(others[:20])


def ant_of(sim):
    return sim.params["NUM_ANT"] - 1


# the exit cycle of a token still counts as in flight

EXIT_KINDS = ["request", "shadow", "tag_lo", "tag_hi", "ovp_clear"]
# placed beat against the token's beat: the write acts in X - 1, X and X + 1, X the exit cycle
EXIT_OFFSETS = {-4: -1, -3: 0, -2: 1}


def test_exit_cycle_refusals(sim):
    """A request, shadow, TAG_LO, TAG_HI or fault clear write one cycle before, in and after the exit cycle.

    The token of a sample commit that lands on input sample A leaves the
    output stage in cycle X, the cycle before DAC beat A + L is presented.
    Writes up to X are refused, and the first write taken is in X + 1.
    """
    ant = ant_of(sim)
    status = regs.ant_reg(ant, regs.ANT_COMMIT_STATUS)
    addresses = {
        "request": regs.ant_reg(ant, regs.ANT_COMMIT_CTRL),
        "shadow": regs.shadow_reg(ant, regs.TRIM),
        "tag_lo": regs.ant_reg(ant, regs.ANT_TAG_LO),
        "tag_hi": regs.ant_reg(ant, regs.ANT_TAG_HI),
        "ovp_clear": regs.ant_reg(ant, regs.ANT_OVP_STATUS),
    }
    script = Script()
    accepted = 1000
    script.op(f"step {ant} {accepted}")
    script.op(f"wait_acc {ant} {accepted}")
    script.log("epoch start", regs.ant_reg(ant, regs.ANT_EPOCH))
    rounds = []
    for kind in EXIT_KINDS:
        for offset, relative in EXIT_OFFSETS.items():
            number = len(rounds)
            value = {"request": REQUEST, "shadow": 0x0100_2000 + number, "tag_lo": 0x5A00_0000 + number,
                     "tag_hi": 0x00A5_0000 + number, "ovp_clear": 1 << regs.OVP_FAULT_BIT}[kind]
            samples = 1000 if kind == "request" else 520
            script.write(regs.REG_IRQ_STATUS, 0xFFFF_FFFF)
            script.write(addresses["request"], REQUEST)
            script.op(f"step {ant} {samples}")
            script.at_beat(ant, accepted + LATENCY + offset, addresses[kind], value)
            script.op(f"wait_acc {ant} {accepted + samples}")
            script.idle(ant)
            script.log(f"irq {number}", regs.REG_IRQ_STATUS)
            script.log(f"epoch {number}", regs.ant_reg(ant, regs.ANT_EPOCH))
            if kind in ("shadow", "tag_lo", "tag_hi"):
                script.log(f"value {number}", addresses[kind])
            rounds.append((kind, offset, relative, value, accepted))
            accepted += samples

    # COMMIT_STATUS read in X and in X + 1
    flights = []
    for relative in (0, 1):
        script.write(addresses["request"], REQUEST)
        script.op(f"step {ant} 520")
        script.op(f"wait_dac {ant} {accepted + LATENCY - 3 + relative}")
        script.log(f"flight {relative}", status)
        script.op(f"wait_acc {ant} {accepted + 520}")
        script.idle(ant)
        flights.append((relative, accepted))
        accepted += 520
    script.log("status end", status)
    result = sim.run(script=script.lines, plusargs=["+RUN=0"], dac=False)
    placed = placed_writes(result)
    check_errors(result, placed)
    values = logged(result, script)

    problems = []
    epoch = values["epoch start"]
    previous = {"shadow": regs.DEFAULT_GROUP[regs.TRIM], "tag_lo": 0, "tag_hi": 0}
    for number, ((kind, offset, relative, value, first), event) in enumerate(zip(rounds, placed)):
        name = f"{kind} in X{relative:+d}"
        beat = first + LATENCY + offset
        if event.dac[ant] != beat + 3:
            problems.append(f"{name}: write with {event.dac[ant]} DAC beats presented, {beat + 3} expected, "
                            f"so it was not placed")
            continue
        refused = relative <= 0
        if pslverr(event) != int(refused):
            problems.append(f"{name}: pslverr {pslverr(event)}, {int(refused)} expected")
        taken = not refused
        epoch += 1 + int(kind == "request" and taken)
        if values[f"epoch {number}"] != epoch:
            problems.append(f"{name}: EPOCH {values[f'epoch {number}']}, {epoch} expected")
            epoch = values[f"epoch {number}"]
        if kind == "request":
            bit = (values[f"irq {number}"] >> (IRQ_REFUSE_LSB + ant)) & 1
            if bit != int(refused):
                problems.append(f"{name}: refused bit {bit}, {int(refused)} expected")
        if kind in previous:
            wanted = value if taken else previous[kind]
            if values[f"value {number}"] != wanted:
                problems.append(f"{name}: reads 0x{values[f'value {number}']:08x}, 0x{wanted:08x} expected")
            previous[kind] = wanted
    reads = {label: event for label, event in zip(script.labels, result.events("apb_r"))}
    for relative, first in flights:
        event = reads[f"flight {relative}"]
        if event.dac[ant] != first + LATENCY + 1 + relative:
            problems.append(f"COMMIT_STATUS read in X{event.dac[ant] - first - LATENCY - 1:+d}, "
                            f"X{relative:+d} placed")
        elif (values[f"flight {relative}"] >> regs.STATUS_FLIGHT_BIT) & 1 != int(relative == 0):
            problems.append(f"COMMIT_STATUS 0x{values[f'flight {relative}']:08x} in X{relative:+d}, flight bit "
                            f"{int(relative == 0)} expected")
    assert not problems, "\n".join(problems)


# software hands the banks to the engine once a flip has left

def test_owner_change_after_flip_exit(sim):
    """ADAPT_CTRL set while a software flip is pending: the handover waits for the flip's exit cycle X.

    The engine takes the banks at the end of X + 1, so a COEF_MAP write in
    X + 1 is decided by software (taken) and one in X + 2 by the engine
    (pslverr). A software request with FLIP in X + 1 is taken, and the
    engine waits until that flip has left too.
    """
    ant = ant_of(sim)
    status = regs.ant_reg(ant, regs.ANT_COMMIT_STATUS)
    coef = regs.ant_reg(ant, REG_COEF_MAP)
    commit_ctrl = regs.ant_reg(ant, regs.ANT_COMMIT_CTRL)
    script = Script()
    accepted = 1000
    script.op(f"step {ant} {accepted}")
    script.op(f"wait_acc {ant} {accepted}")
    plans = [("coef", -2, 0x3020_1001, 600), ("coef", -1, 0x3020_1002, 600), ("flip", -2, FLIP_REQUEST, 1100)]
    for number, (kind, offset, value, samples) in enumerate(plans):
        script.write(regs.ant_reg(ant, REG_ADAPT_CTRL), 0)
        script.op(f"apb_poll 0x{status:04x} 0 0x{STATUS_OWNER:x} 2000")
        script.write(commit_ctrl, FLIP_REQUEST)
        script.write(regs.ant_reg(ant, REG_ADAPT_CTRL), 1)
        script.log(f"pending {number}", status)
        script.op(f"step {ant} {samples}")
        script.at_beat(ant, accepted + LATENCY + offset, coef if kind == "coef" else commit_ctrl, value)
        if kind == "flip":
            for index in range(3):
                script.log(f"second {number} {index}", status)
        script.op(f"wait_acc {ant} {accepted + samples}")
        script.op("wait 20")
        script.log(f"end {number}", status)
        script.log(f"coef {number}", coef)
        accepted += samples
    script.write(regs.ant_reg(ant, REG_ADAPT_CTRL), 0)
    result = sim.run(script=script.lines, plusargs=["+RUN=0"], dac=False)
    placed = placed_writes(result)
    check_errors(result, placed)
    values = logged(result, script)

    problems = []
    bank = 0
    coef_value = COEF_MAP0_DEFAULT
    for number, ((kind, offset, value, _), event) in enumerate(zip(plans, placed)):
        name = f"{kind} write in X{offset + 3:+d}"
        pending = values[f"pending {number}"]
        if pending & (STATUS_BUSY | STATUS_OWNER | STATUS_FLIP) != 0x1 | STATUS_FLIP:
            problems.append(f"{name}: COMMIT_STATUS 0x{pending:08x} with the flip pending and ADAPT_CTRL set")
        bank ^= 1
        refused = kind == "coef" and offset + 3 >= 2
        if pslverr(event) != int(refused):
            problems.append(f"{name}: pslverr {pslverr(event)}, {int(refused)} expected")
        if kind == "coef" and not refused:
            coef_value = value
        if values[f"coef {number}"] != coef_value:
            problems.append(f"{name}: COEF_MAP0 0x{values[f'coef {number}']:08x}, 0x{coef_value:08x} expected")
        if kind == "flip":
            bank ^= int(not pslverr(event))
            for index in range(3):
                seen = values[f"second {number} {index}"]
                if not seen & STATUS_BUSY or seen & STATUS_OWNER:
                    problems.append(f"{name}: COMMIT_STATUS 0x{seen:08x} while the second flip is pending or "
                                    f"in flight, busy and software owner expected")
        end = values[f"end {number}"]
        if not end & STATUS_OWNER or end & STATUS_BUSY:
            problems.append(f"{name}: COMMIT_STATUS 0x{end:08x} after the flights, engine owner expected")
        if (end >> regs.STATUS_BANK_BIT) & 1 != bank:
            problems.append(f"{name}: active bank {(end >> regs.STATUS_BANK_BIT) & 1}, {bank} expected")
            bank = (end >> regs.STATUS_BANK_BIT) & 1
    assert not problems, "\n".join(problems)


# a fault clear in the cycle a commit lands

def test_ovp_clear_in_landing_cycle(sim):
    """A write of one to OVP_STATUS bit 0 is taken while a tag commit is pending and refused from its landing cycle."""
    ant = ant_of(sim)
    script = Script()
    script.op("wait 1000")
    delays = [0, 1, 2, 3, 4, 5]
    for delay in delays:
        script.write(regs.REG_IRQ_STATUS, 0xFFFF_FFFF)
        script.op(f"tag_rel {ant} 14")
        script.write(regs.ant_reg(ant, regs.ANT_COMMIT_CTRL), TAG_REQUEST)
        if delay:
            script.op(f"wait {delay}")
        script.op(f"mark clear {delay}")
        script.write(regs.ant_reg(ant, regs.ANT_OVP_STATUS), 1 << regs.OVP_FAULT_BIT)
        script.idle(ant)
        script.log(f"irq {delay}", regs.REG_IRQ_STATUS)
    result = sim.run(script=script.lines, plusargs=[f"+RUN={1 << ant:x}"], acc=[ant], dac=False)
    assert result.errors >= 0, result.summary()
    values = logged(result, script)
    accepted = result.accepted(ant)
    tags = [int(event.fields[1], 16) for event in result.events("tag")]
    marks = [event for event in result.events("mark") if event.fields[0] == "clear"]
    writes = result.events("apb_w")
    clear_address = regs.ant_reg(ant, regs.ANT_OVP_STATUS)

    problems = []
    offsets = []
    refused_lines = [line for line in result.error_lines() if f"apb write 0x{clear_address:04x}" in line]
    others = [line for line in result.error_lines() if line not in refused_lines]
    if others:
        problems += others[:10]
    for delay, tag, mark in zip(delays, tags, marks):
        clear = next(event for event in writes if event.cycle > mark.cycle)
        landing = next(time for _, time in accepted if time >= tag)
        offset = clear.time - landing
        offsets.append(offset)
        landed = (values[f"irq {delay}"] >> (regs.IRQ_LANDED_LSB + ant)) & 1
        if not landed:
            problems.append(f"clear {offset:+d} cycles from the landing: the tag commit did not land")
        refused = offset >= 0
        if pslverr(clear) != int(refused):
            problems.append(f"clear {offset:+d} cycles from the landing: pslverr {pslverr(clear)}, "
                            f"{int(refused)} expected")
    assert -1 in offsets and 0 in offsets, f"clears placed at {offsets} cycles from the landings"
    assert not problems, "\n".join(problems)


# a path reset holds a request that was written during it

def test_request_held_in_reset(sim):
    """A request written while the path is held in soft reset stays pending and lands on the forced sample."""
    ant = ant_of(sim)
    status = regs.ant_reg(ant, regs.ANT_COMMIT_STATUS)
    trim = 0x2000_1000
    script = Script()
    script.op(f"step {ant} 1000")
    script.op(f"wait_acc {ant} 1000")
    script.log("epoch before", regs.ant_reg(ant, regs.ANT_EPOCH))
    script.write(regs.REG_SOFT_RESET, 1 << ant)
    script.op("wait 10")
    script.write(regs.shadow_reg(ant, regs.TRIM), trim)
    script.write(regs.ant_reg(ant, regs.ANT_COMMIT_CTRL), REQUEST)
    script.op("wait 40")
    script.log("held", status)
    script.write(regs.REG_SOFT_RESET, 0)
    script.op("wait 20")
    script.log("released", status)
    script.log("active released", regs.active_reg(ant, regs.TRIM))
    script.op(f"step {ant} 1")
    script.op(f"wait_acc {ant} 1001")
    script.op("wait 4")
    script.log("forced", status)
    script.log("active forced", regs.active_reg(ant, regs.TRIM))
    script.log("epoch after", regs.ant_reg(ant, regs.ANT_EPOCH))
    script.op(f"step {ant} {LATENCY + 20}")
    script.op(f"wait_acc {ant} {1001 + LATENCY + 20}")
    script.idle(ant)
    result = sim.run(script=script.lines, plusargs=["+RUN=0"], dac=False)
    assert result.passed, result.summary()
    values = logged(result, script)
    problems = []
    for label in ("held", "released"):
        if values[label] & STATUS_BUSY != 0x1:
            problems.append(f"{label}: COMMIT_STATUS 0x{values[label]:08x}, pending expected")
    if values["active released"] != regs.DEFAULT_GROUP[regs.TRIM]:
        problems.append(f"active TRIM 0x{values['active released']:08x} before any sample after release")
    if values["forced"] & STATUS_BUSY != 0x2:
        problems.append(f"COMMIT_STATUS 0x{values['forced']:08x} after the forced sample, in flight expected")
    if values["active forced"] != trim:
        problems.append(f"active TRIM 0x{values['active forced']:08x} after the forced sample, 0x{trim:08x} expected")
    if values["epoch after"] != values["epoch before"] + 2:
        problems.append(f"EPOCH {values['epoch before']} to {values['epoch after']}, one step for the reset "
                        f"and one for the landing expected")
    assert not problems, "\n".join(problems)


# meter window ends against METER_STATUS clears and METER_LEN writes

FIRST_WINDOW = regs.METER_LEN_DEFAULT // 2


def test_meter_meets(sim):
    """METER_LEN written in a window and in its start cycle, and both W1C bits in the cycle a window ends.

    Window 0 keeps the default length. With the path at full rate a window
    whose last beat is presented in cycle P ends in P + 2, and a write
    placed on beat b acts in the cycle after P + 1, so a write placed on a
    window's last beat acts in the cycle the window ends.
    """
    ant = ant_of(sim)
    meter_len = regs.ant_reg(ant, regs.ANT_METER_LEN)
    meter_status = regs.ant_reg(ant, regs.ANT_METER_STATUS)
    lengths = [(0, regs.METER_LEN_DEFAULT)]
    ends = []
    start = regs.METER_LEN_DEFAULT
    for length in (512, 1024, 512, 512, 512):
        lengths.append((start, length))
        start += length
        ends.append(start // 2 - 1)
    snapshot = regs.snapshot_regs(ant)[:4]

    def log_snapshot(label):
        script.log(f"{label} status", meter_status)
        for index, address in enumerate(snapshot):
            script.log(f"{label} {index}", address)

    script = Script()
    script.op("wait 1000")
    script.write(regs.shadow_reg(ant, regs.OUT_CTRL), 0)
    script.write(regs.ant_reg(ant, regs.ANT_COMMIT_CTRL), REQUEST)
    script.write(meter_len, 512)
    script.at_beat(ant, FIRST_WINDOW - 1, meter_len, 1024)
    log_snapshot("window 0")
    script.write(meter_status, 1 << regs.METER_READY_BIT)
    script.at_beat(ant, ends[0] + 7, meter_len, 512)
    script.log("window 1 status", meter_status)
    script.log("window 1 0", snapshot[0])
    script.at_beat(ant, ends[1], meter_status, 1 << regs.METER_READY_BIT)
    log_snapshot("window 2")
    script.at_beat(ant, ends[2], meter_status, 1 << regs.METER_OVERRUN_BIT)
    script.log("window 3 status", meter_status)
    script.log("window 3 0", snapshot[0])
    script.write(meter_status, 0x3)
    script.log("cleared status", meter_status)

    # reads in the cycle a snapshot is taken and in the cycle after
    script.op(f"wait_dac {ant} {ends[3]}")
    script.log("window 4 taking", snapshot[1])
    log_snapshot("window 4")
    script.write(meter_status, 1 << regs.METER_READY_BIT)
    script.op(f"wait_dac {ant} {ends[4] + 1}")
    script.log("window 5 taken", snapshot[1])
    result = sim.run(script=script.lines, plusargs=[f"+RUN={1 << ant:x}"], dac=[ant])
    assert result.passed, result.summary()
    values = logged(result, script)

    problems = []
    placed = placed_writes(result)
    for event, beat in zip(placed, [FIRST_WINDOW - 1, ends[0] + 7, ends[1], ends[2]]):
        if event.dac[ant] != beat + 3:
            problems.append(f"write placed on beat {beat} with {event.dac[ant]} beats presented, so not placed")
    power = hm.sample_power(*hm.beat_parts(result.dac_beats(ant)))
    windows = hm.meter_windows(power, lengths, [(0, [0] * regs.CCDF_BINS)])
    assert len(windows) >= 6, f"{len(windows)} complete windows in the DAC log"
    if not windows[2].power_sum:
        problems.append("the output stayed zero, so the snapshots cannot be told apart by power")
    expected_status = {"window 0": 0x1, "window 1": 0x1, "window 2": 0x1, "window 3": 0x3, "cleared": 0x0,
                       "window 4": 0x1}
    for label, wanted in expected_status.items():
        seen = values[f"{label} status"] & 0x3
        if seen != wanted:
            problems.append(f"{label}: METER_STATUS {seen}, {wanted} expected")
    for label, number in (("window 0", 0), ("window 2", 2), ("window 4", 4)):
        wanted = hm.snapshot_words(windows[number])[:4]
        seen = [values[f"{label} {index}"] for index in range(4)]
        if seen != wanted:
            problems.append(f"{label}: snapshot {[hex(v) for v in seen]}, model {[hex(v) for v in wanted]}")
    for label, wanted in (("window 1 0", 512), ("window 3 0", 1024)):
        if values[label] != wanted:
            problems.append(f"{label[:8]}: METER_WINDOW {values[label]}, {wanted} expected")

    # a read that acts in the snapshot cycle E sees the snapshot before, one in E + 1 the new one
    anchor = result.events("dac_at")[-1]
    presented = anchor.time - int(anchor.fields[1])
    reads = {label: event for label, event in zip(script.labels, result.events("apb_r"))}
    sums = [window.power_sum & 0xFFFFFFFF for window in windows[:6]]
    for label, window, delay, wanted, other in (("window 4 taking", 4, 0, 2, 4), ("window 5 taken", 5, 1, 5, 4)):
        act = reads[label].time - 1
        end = presented + ends[window - 1] + 2
        if act != end + delay:
            problems.append(f"{label}: POWER_SUM_LO read at E{act - end:+d}, E{delay:+d} placed")
        elif sums[wanted] == sums[other]:
            problems.append(f"{label}: windows {wanted} and {other} have the same POWER_SUM_LO")
        elif values[label] != sums[wanted]:
            problems.append(f"{label}: POWER_SUM_LO 0x{values[label]:08x} in E{delay:+d}, window {wanted} "
                            f"(0x{sums[wanted]:08x}) expected")
    assert not problems, "\n".join(problems)


# overpower fire and a fault clear in one cycle

FIRE_AT = 1500


@pytest.mark.parametrize("offset", [0, 1], ids=["same", "after"])
def test_overpower_fire_meets_clear(sim, offset):
    """A write of one to OVP_STATUS bit 0 in the cycle of the last fire leaves the fault set, a cycle later clears it."""
    bench = ProtBench(sim, f"ovp_clear{offset}", num_samples=2600, seed=53, gap=0, backpressure=0)
    ant = bench.num_ant - 1
    latency = bench.latency
    bench.burst(ant, FIRE_AT, 4)
    bench.step(ant, latency + 10)
    bench.commit(ant, out_ctrl=0, out_ramp=32, ovp_thresh=THRESH, ovp_ctrl=2)

    record = bench.ants[ant]
    count = FIRE_AT + latency + 300
    words = record.words[:count]
    commits = bench.planned_commits(ant)[0]
    path = hm.TxPath(bench.num_lut, pulses=bench.model_pulses(ant), luts=bench.model_luts(ant))
    model = path.run(words, record.tuser[:count], commits, group=record.segments[0].group,
                     bank=record.segments[0].bank, protection=hm.Protection(False, [], stop=None))
    fires = list(path.output.fires)
    assert fires, "the model does not fire"

    # the burst fires on more than one pair, and the clear meets the last of them
    power = hm.sample_power(*hm.beat_parts(model.dac_beats(latency, len(words))))
    window = np.convolve(power, np.ones(4, dtype=np.int64))[:len(power)]
    pairs = sorted({int(sample) // 2 for sample in np.nonzero(window >= THRESH * 4)[0]})
    assert pairs[0] == (2 * latency + fires[0]) // 2, "the first firing pair is not the model's fire"
    assert pairs == list(range(pairs[0], pairs[-1] + 1)), f"firing pairs {pairs} are not one run"

    # the check of a beat finishes four cycles after it is presented, and a
    # write placed on a beat acts two cycles after it
    placed = pairs[-1] + 2 + offset
    bench.step(ant, count - record.count, wait=False)
    bench.line(f"apb_w_at_dac {ant} {placed} 0x{regs.ant_reg(ant, regs.ANT_OVP_STATUS):04x} 0x1")
    bench.wait(ant)
    bench.line("wait 20")
    bench.line(f"apb_log 0x{regs.ant_reg(ant, regs.ANT_OVP_STATUS):04x}")
    bench.line(f"apb_log 0x{regs.REG_IRQ_STATUS:04x}")
    result = bench.run()
    assert result.passed, result.summary()

    at_dac = result.events("dac_at")
    clears = [event for event in result.events("apb_w") if int(event.fields[0], 16) == regs.ant_reg(ant, regs.ANT_OVP_STATUS)]
    assert len(at_dac) == 1 and len(clears) == 1, "the placed clear was not logged"
    assert clears[0].cycle == at_dac[0].cycle + 2 and clears[0].dac[ant] == placed + 3, (
        "the path did not run at full rate, so the clear was not placed")
    logs = {int(event.fields[0], 16): int(event.fields[1], 16) for event in result.events("apb_r")}
    fault = logs[regs.ant_reg(ant, regs.ANT_OVP_STATUS)] & 1
    irq = (logs[regs.REG_IRQ_STATUS] >> (regs.IRQ_OVP_LSB + ant)) & 1
    wanted = int(offset == 0)
    assert (fault, irq) == (wanted, 1), f"clear {offset} cycles after the fire: fault {fault}, IRQ bit {irq}, " \
                                        f"fault {wanted} and IRQ bit 1 expected"


# single-shot requests around the last busy cycle of a capture

REG_OBS_CTRL = 0x0400
REG_OBS_SETTLE = 0x0404
REG_OBS_STATUS = 0x0408
REG_CAP_TIME_LO = 0x0410
REG_CAP_DONE = 0x041C
REG_CAP_DISCARDS = 0x0420
REG_TDD_CTRL = 0x0424
REG_TDD_T0_LO = 0x0428
REG_DL_PATTERN = 0x0500
ANT_OBS_CTRL = 0x118
REG_ENG_CTRL = 0x0800
REG_ENG_STATUS = 0x0840
ENGINE_RESET = 1 << 8
OBS_SINGLE = 1 << 1
OBS_LOST_CLEAR = 1 << 3
STATUS_LOST = 1 << 6
IRQ_LABEL_LOST = 30
CAP_BEATS = 8192
SYMBOL = 1024


def capture_prefix(script, folder, engine_mode=0):
    """Unmuted antenna 0, every symbol downlink, then one single-shot request and a mark."""
    rng = np.random.default_rng(81)
    (folder / "obs.txt").write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 256)))
    script.op("wait_acc 0 600")
    script.write(regs.shadow_reg(0, regs.OUT_CTRL), 0)
    script.write(regs.ant_reg(0, regs.ANT_COMMIT_CTRL), REQUEST)
    script.write(REG_TDD_CTRL, 1)
    script.write(REG_DL_PATTERN, 0x3FFF)
    script.write(REG_TDD_T0_LO, 0)
    script.write(REG_OBS_SETTLE, 16)
    script.write(regs.ant_reg(0, ANT_OBS_CTRL), 1)
    script.write(REG_ENG_CTRL, engine_mode)
    script.op(f"slot_sync 0 {14 * SYMBOL} 4 {3 * SYMBOL}")
    script.op("wait_acc 0 6000")
    script.write(REG_OBS_CTRL, OBS_SINGLE)
    script.op("mark request")
    return [f"+OBS={folder / 'obs.txt'}", "+OBSLOOP", "+RUN=1", f"+SYMLEN={SYMBOL}"]


def test_single_shot_at_capture_end(sim):
    """A single-shot write two cycles before, one cycle before and in the last busy cycle L of a capture.

    L is the last cycle in which OBS_STATUS bit 0 reads one, c + D + 8192
    with c the cycle whose time count CAP_TIME records, and bit 1 reads one
    from L + 1. The request is taken in the cycle after its write, so only
    the first write is cleared by the capture, and the other two ask for a
    second capture.
    """
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    probe = Script()
    plusargs = capture_prefix(probe, folder)
    probe.op(f"apb_poll 0x{REG_CAP_DONE:04x} 1 0xffffffff 30000")
    probe.log("start", REG_CAP_TIME_LO)
    result = sim.run(script=probe.lines, plusargs=plusargs, dac=False, outdir=sim.folder / "probe")
    assert result.passed, result.summary()
    start = logged(result, probe)["start"]
    mark = next(event for event in result.events("mark") if event.fields[0] == "request")
    last = start + CAP_BEATS
    assert last - mark.time > 100, "the capture ends too soon after the request to place a write"

    # OBS_STATUS bits 1:0 in L, then a write and a read three cycles after it in each run
    problems = []
    script = Script()
    capture_prefix(script, folder)
    script.op(f"wait {last - (mark.time & 0xFFFFFFFF) - 2}")
    script.log("last", REG_OBS_STATUS)
    result = sim.run(script=script.lines, plusargs=plusargs, dac=False, outdir=sim.folder / "status")
    assert result.passed, result.summary()
    read = result.events("apb_r")[-1]
    if (read.time & 0xFFFFFFFF) - 1 != last:
        problems.append(f"OBS_STATUS read at time 0x{read.time - 1:x}, placement failed")
    elif logged(result, script)["last"] & 0x3 != 0x1:
        problems.append(f"OBS_STATUS bits 1:0 read {logged(result, script)['last'] & 0x3:#x} in L, 0x1 expected")
    for offset, second in ((-2, False), (-1, True), (0, True)):
        script = Script()
        capture_prefix(script, folder)
        script.op(f"wait {(last + offset) - (mark.time & 0xFFFFFFFF) - 2}")
        script.op("mark placed")
        script.write(REG_OBS_CTRL, OBS_SINGLE)
        script.log("after", REG_OBS_STATUS)
        script.op("wait 12000")
        for label, address in (("done", REG_CAP_DONE), ("discards", REG_CAP_DISCARDS), ("status", REG_OBS_STATUS),
                               ("start", REG_CAP_TIME_LO)):
            script.log(label, address)
        result = sim.run(script=script.lines, plusargs=plusargs, dac=False, outdir=sim.folder / f"last{offset}")
        assert result.passed, result.summary()
        values = logged(result, script)
        placed = next(event for event in result.events("mark") if event.fields[0] == "placed")
        write = next(event for event in result.events("apb_w") if event.cycle > placed.cycle)
        name = f"single shot written in L{offset:+d}"
        if (write.time & 0xFFFFFFFF) != last + offset:
            problems.append(f"{name}: written at time 0x{write.time:x}, placement failed")
            continue
        if values["after"] & 0x3 != 0x2:
            problems.append(f"{name}: OBS_STATUS bits 1:0 read {values['after'] & 0x3:#x} in L{offset + 3:+d}, "
                            f"0x2 expected")
        done = values["done"]
        if done != 1 + int(second):
            problems.append(f"{name}: CAP_DONE {done}, {1 + int(second)} expected "
                            f"(CAP_DISCARDS {values['discards']}, OBS_STATUS 0x{values['status']:x})")
        elif not second and values["start"] != start:
            problems.append(f"{name}: CAP_TIME_LO 0x{values['start']:x}, the first capture 0x{start:x} expected")
    assert not problems, "\n".join(problems)


# ENG_CTRL and COEF_MAP written around the start cycle of a run

def test_run_start_meets_writes(sim):
    """ENG_CTRL written in the cycle S - 1 and in the start cycle S of a run, COEF_MAP written in S and S + 1.

    S is c + D + 8192, the cycle before ENG_STATUS bit 0 rises. Software
    owns the banks, so only a matrix-only run starts. The run takes the mode
    in S, so a write in S - 1 decides it and one in S does not. A COEF_MAP
    write in S is taken, one in S + 1 meets the run and is refused. Every
    run is ended by the engine soft reset once ENG_STATUS has been read.
    """
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    probe = Script()
    plusargs = capture_prefix(probe, folder, engine_mode=1)
    probe.op(f"apb_poll 0x{REG_CAP_DONE:04x} 1 0xffffffff 30000")
    probe.log("start", REG_CAP_TIME_LO)
    result = sim.run(script=probe.lines, plusargs=plusargs, dac=False, outdir=sim.folder / "probe")
    assert result.passed, result.summary()
    start = logged(result, probe)["start"]
    mark = next(event for event in result.events("mark") if event.fields[0] == "request")
    run_start = start + CAP_BEATS

    coef = regs.ant_reg(0, REG_COEF_MAP)
    cases = [
        ("ENG_CTRL 1 to 0 in S - 1", 1, REG_ENG_CTRL, 0, -1, False, False),
        ("ENG_CTRL 1 to 0 in S", 1, REG_ENG_CTRL, 0, 0, True, False),
        ("ENG_CTRL 0 to 1 in S - 1", 0, REG_ENG_CTRL, 1, -1, True, False),
        ("ENG_CTRL 0 to 1 in S", 0, REG_ENG_CTRL, 1, 0, False, False),
        ("COEF_MAP0 in S", 1, coef, 0x3020_1001, 0, True, False),
        ("COEF_MAP0 in S + 1", 1, coef, 0x3020_1002, 1, True, True),
    ]
    problems = []
    for number, (name, mode, address, value, offset, running, refused) in enumerate(cases):
        script = Script()
        capture_prefix(script, folder, engine_mode=mode)
        script.op(f"wait {(run_start + offset) - (mark.time & 0xFFFFFFFF) - 2}")
        script.op("mark placed")
        script.write(address, value)
        script.log("engine", REG_ENG_STATUS)
        script.log("coef", coef)
        script.write(regs.REG_SOFT_RESET, ENGINE_RESET)
        script.write(regs.REG_SOFT_RESET, 0)
        script.log("start", REG_CAP_TIME_LO)
        result = sim.run(script=script.lines, plusargs=plusargs, dac=False, outdir=sim.folder / f"case{number}")
        marker = next((event for event in result.events("mark") if event.fields[0] == "placed"), None)
        assert marker is not None, result.summary()
        write = next(event for event in result.events("apb_w") if event.cycle > marker.cycle)
        check_errors(result, [write])
        values = logged(result, script)
        if values["start"] != start or (write.time & 0xFFFFFFFF) != run_start + offset:
            problems.append(f"{name}: capture at 0x{values['start']:x} and write at 0x{write.time:x}, "
                            f"placement failed")
            continue
        if values["engine"] & 1 != int(running):
            problems.append(f"{name}: ENG_STATUS 0x{values['engine']:08x} after the start, "
                            f"{'a run' if running else 'no run'} expected")
        if pslverr(write) != int(refused):
            problems.append(f"{name}: pslverr {pslverr(write)}, {int(refused)} expected")
        if address == coef:
            wanted = COEF_MAP0_DEFAULT if refused else value
            if values["coef"] != wanted:
                problems.append(f"{name}: COEF_MAP0 0x{values['coef']:08x}, 0x{wanted:08x} expected")
    assert not problems, "\n".join(problems)


# a slot label lost in the cycle of the OBS_CTRL bit 3 clear

LABEL_SYMBOL = 64
FIRST_SLOT = 1024


def test_label_loss_meets_clear(sim):
    """Strobes at every symbol from sample FIRST_SLOT on fill the label queue, so the fifth start of slot is lost.

    Accepted in cycle t, it enters the queue in t + 2 and the loss event
    sets OBS_STATUS bit 6 at the end of t + 3. A clear in t + 2 or t + 3
    leaves the bit set, one in t + 4 clears it.
    """
    fifth = FIRST_SLOT + 4 * LABEL_SYMBOL
    problems = []
    offsets = []
    for count in (fifth, fifth + 1, fifth + 2):
        script = Script()
        script.write(regs.ant_reg(0, ANT_OBS_CTRL), 1)
        script.op(f"wait_acc 0 {FIRST_SLOT - 24}")
        script.op(f"slot_sync 0 {LABEL_SYMBOL} 4 {FIRST_SLOT}")
        script.op(f"wait_acc 0 {count}")
        script.op("mark clear")
        script.write(REG_OBS_CTRL, OBS_LOST_CLEAR)
        script.op("wait 10")
        script.log("status", REG_OBS_STATUS)
        script.log("irq", regs.REG_IRQ_STATUS)
        result = sim.run(script=script.lines, plusargs=["+RUN=1", f"+SYMLEN={LABEL_SYMBOL}"], acc=[0], dac=False,
                         outdir=sim.folder / f"clear{count}")
        assert result.passed, result.summary()
        values = logged(result, script)
        accepted = dict(result.accepted(0))
        mark = next(event for event in result.events("mark") if event.fields[0] == "clear")
        write = next(event for event in result.events("apb_w") if event.cycle > mark.cycle)
        offset = write.time - accepted[fifth]
        offsets.append(offset)
        if not (values["irq"] >> IRQ_LABEL_LOST) & 1:
            problems.append(f"clear at t{offset:+d}: no label was lost (IRQ_STATUS 0x{values['irq']:08x})")
            continue
        wanted = int(offset <= 3)
        seen = int(bool(values["status"] & STATUS_LOST))
        if seen != wanted:
            problems.append(f"clear at t{offset:+d}: OBS_STATUS bit 6 reads {seen}, {wanted} expected")
    assert 3 in offsets and 4 in offsets, f"clears placed at t{offsets}"
    assert not problems, "\n".join(problems)
