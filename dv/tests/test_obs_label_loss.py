import numpy as np

import hdfe_model as hm
import hdfe_model_regs as regs
import ofdm

SYMBOL = 64
SLOT = 14 * SYMBOL
BURST = SYMBOL
STROBE_LEAD = 4
COUNT = 64_000

# the tap lies after both CFR stages, the interpolator and the clip; the
# queue is modelled at both ends of this range and must agree
TAP_LATENCY = (368, 448)

REG_IRQ_STATUS = 0x0020
REG_OBS_CTRL = 0x0400
REG_OBS_SETTLE = 0x0404
REG_OBS_STATUS = 0x0408
REG_CAP_REASON = 0x0418
REG_CAP_DONE = 0x041C
REG_CAP_DISCARDS = 0x0420
REG_TDD_CTRL = 0x0424
REG_TDD_T0_LO = 0x0428
REG_TDD_T0_HI = 0x042C
REG_DL_PATTERN = 0x0500
ANT_OBS_CTRL = 0x118
OBS_SINGLE = 1 << 1
OBS_LOST_CLEAR = 1 << 3
STATUS_RUN = 1 << 0
STATUS_LOST = 1 << 6
IRQ_LOST = 1 << 30
REASON_LABEL = 7

# (name, sample at which the strobes change, strobe period, samples it lasts);
# the burst lasts a number of cycles, and the capture it discards is retried
# and finishes after it
PHASES = [
    ("normal", 4_000, SLOT, 12_000),
    ("burst", 20_000, BURST, 6 * BURST),
    ("after", 24_000, SLOT, 12_000),
    ("short", 40_000, BURST, 4_000),
    ("restored", 44_000, SLOT, 16_000),
]


def strobe_times(result, last):
    grids = [(event.time, int(event.fields[0]), int(event.fields[1])) for event in result.events("slot")]
    strobes = []
    for number, (since, period, phase) in enumerate(grids):
        until = grids[number + 1][0] if number + 1 < len(grids) else last + 1
        first = phase + -(-(since + 1 - phase) // period) * period
        strobes += list(range(first, until + 1, period))
    return strobes


def model_losses(result, tuser):
    """Lost labels and label_lost intervals (time counts) of antenna 0, the same at both tap latencies."""
    times = np.array([when for _, when in result.accepted(0)], dtype=np.int64)
    strobes = strobe_times(result, int(times[-1]))
    strobe_samples = [int(np.searchsorted(times, when)) for when in strobes if when <= times[-1]]
    sideband = hm.Ingress().run(tuser[:len(times)], hm.Schedule(len(times), regs.DEFAULT_GROUP, 0, []),
                                strobe_samples)
    starts = np.nonzero((sideband >> hm.SB_SOT) & 1)[0]
    pushes = [int(times[index]) + 2 for index in starts]
    found = [hm.label_queue(pushes, [push - 2 + latency for push in pushes]) for latency in TAP_LATENCY]
    lost = [flags for flags, _ in found]
    assert lost[0] == lost[1], "the scenario is too close to the queue's limit to model"
    return lost[0], found[0][1], found[1][1]


def test_label_loss(sim, hdfe_build):
    """Strobes closer than the label queue allows are flagged, discard the running capture and never finish one."""
    words = ofdm.random_words(COUNT, seed=71, rms=0.25)
    tuser = (np.arange(COUNT) % SYMBOL) == 0
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    ofdm.write_stim(folder / "stim0.txt", words, tuser)
    rng = np.random.default_rng(72)
    (folder / "obs.txt").write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 256)))

    lines = []
    apb_w = lambda address, value: lines.append(f"apb_w 0x{address:04x} 0x{value & 0xFFFFFFFF:08x}")  # noqa: E731

    def snapshot(name):
        lines.append(f"mark {name}")
        for address in (REG_CAP_DONE, REG_CAP_DISCARDS, REG_CAP_REASON, REG_OBS_STATUS, REG_IRQ_STATUS):
            lines.append(f"apb_log 0x{address:04x}")

    # every symbol of every slot is downlink
    lines.append("wait_acc 0 600")
    apb_w(regs.shadow_reg(0, regs.OUT_CTRL), 0)
    apb_w(regs.ant_reg(0, regs.ANT_COMMIT_CTRL), regs.commit_word(regs.MODE_SAMPLE))
    apb_w(REG_TDD_CTRL, 1)
    apb_w(REG_DL_PATTERN, 0x3FFF)
    apb_w(REG_TDD_T0_LO, 0)
    apb_w(REG_TDD_T0_HI, 0)
    apb_w(REG_OBS_SETTLE, 16)
    apb_w(regs.ant_reg(0, ANT_OBS_CTRL), 1)

    for name, first, period, length in PHASES:
        lines.append(f"wait_acc 0 {first - 200}")
        if name == "burst":
            # six strobes a symbol apart while a capture runs, then the slot grid again
            apb_w(REG_OBS_CTRL, OBS_SINGLE)
            lines.append(f"apb_poll 0x{REG_OBS_STATUS:04x} 0x{STATUS_RUN:x} 0x{STATUS_RUN:x} {4 * SLOT}")
            lines.append(f"slot_sync 0 {period} {STROBE_LEAD} 0")
            lines.append(f"wait {length}")
            lines.append(f"slot_sync 0 {SLOT} {STROBE_LEAD} 0")
            lines.append("wait 2000")
        else:
            lines.append(f"slot_sync 0 {period} {STROBE_LEAD} {first}")
            if name in ("normal", "short"):
                apb_w(REG_OBS_CTRL, OBS_SINGLE)
            lines.append(f"wait_acc 0 {first + length}")
        snapshot(name)
        if name == "after":
            apb_w(REG_OBS_CTRL, OBS_LOST_CLEAR)
            apb_w(REG_IRQ_STATUS, IRQ_LOST)
            snapshot("cleared")
    lines.append(f"wait_acc 0 {COUNT - 100}")

    result = sim.run(script=lines, stim={0: folder / "stim0.txt"}, acc=[0], dac=False,
                     plusargs=["+RUN=1", "+AXIGAP=0", "+AXIBP=0", f"+OBS={folder / 'obs.txt'}", "+OBSLOOP"],
                     watchdog=3 * COUNT)
    assert result.passed, result.summary()

    lost, early, late = model_losses(result, tuser)
    marks = {event.fields[0]: event.time for event in result.events("mark")}
    values = {}
    for event in result.events("apb_r"):
        label = max((name for name, when in marks.items() if when <= event.time), key=lambda n: marks[n],
                    default=None)
        values.setdefault(label, {})[int(event.fields[0], 16)] = int(event.fields[1], 16)

    problems = []
    if not any(lost):
        problems.append("the model loses no label, so the test shows nothing")
    ends = [marks[name] for name, *_ in PHASES]
    for number, (name, *_rest) in enumerate(PHASES):
        begin = ends[number - 1] if number else 0
        expected = any(begin <= first < ends[number] for first, _ in early + late)
        regs_now = values.get(name, {})
        flagged = bool(regs_now.get(REG_OBS_STATUS, 0) & STATUS_LOST)
        raised = bool(regs_now.get(REG_IRQ_STATUS, 0) & IRQ_LOST)
        if name in ("normal",) and (flagged or raised):
            problems.append(f"{name}: OBS_STATUS 0x{regs_now.get(REG_OBS_STATUS, 0):08x}, IRQ_STATUS "
                            f"0x{regs_now.get(REG_IRQ_STATUS, 0):08x} with no label lost")
        if expected and not (flagged and raised):
            problems.append(f"{name}: a label was lost but OBS_STATUS 0x{regs_now.get(REG_OBS_STATUS, 0):08x}, "
                            f"IRQ_STATUS 0x{regs_now.get(REG_IRQ_STATUS, 0):08x}")

    done = {name: values.get(name, {}).get(REG_CAP_DONE) for name, *_ in PHASES}
    discards = {name: values.get(name, {}).get(REG_CAP_DISCARDS) for name, *_ in PHASES}
    if done["normal"] != 1 or discards["normal"] != 0:
        problems.append(f"normal: CAP_DONE {done['normal']}, CAP_DISCARDS {discards['normal']}, one clean capture expected")
    if done["burst"] != 1 or discards["burst"] != 1 or values.get("burst", {}).get(REG_CAP_REASON) != REASON_LABEL:
        problems.append(f"burst: CAP_DONE {done['burst']}, CAP_DISCARDS {discards['burst']}, CAP_REASON "
                        f"{values.get('burst', {}).get(REG_CAP_REASON)}, the running capture must be discarded "
                        f"with reason {REASON_LABEL}")
    if done["after"] != 2:
        problems.append(f"after: CAP_DONE {done['after']}, the discarded capture must be retried and finish")
    cleared = values.get("cleared", {})
    if cleared.get(REG_OBS_STATUS, STATUS_LOST) & STATUS_LOST or cleared.get(REG_IRQ_STATUS, IRQ_LOST) & IRQ_LOST:
        problems.append(f"cleared: OBS_STATUS 0x{cleared.get(REG_OBS_STATUS, 0):08x}, IRQ_STATUS "
                        f"0x{cleared.get(REG_IRQ_STATUS, 0):08x} after the clears")
    if done["short"] != 2:
        problems.append(f"short: CAP_DONE {done['short']}, no capture may finish while labels are lost")
    if discards["short"] != discards["after"] and values.get("short", {}).get(REG_CAP_REASON) != REASON_LABEL:
        problems.append(f"short: CAP_REASON {values.get('short', {}).get(REG_CAP_REASON)}, reason "
                        f"{REASON_LABEL} expected")
    if done["restored"] != 3:
        problems.append(f"restored: CAP_DONE {done['restored']}, the request must finish once the labels are back")
    assert not problems, "\n".join(problems)
