"""Symbol labels of the observation schedule across a long stall at a slot edge."""

import numpy as np
import pytest

import hdfe_model as hm
import hdfe_model_regs as regs
import ofdm

SYMBOL = 1024
SLOT_SYMBOLS = 7
SLOT = SLOT_SYMBOLS * SYMBOL
STROBE_LEAD = 4
FIRST_SLOT = 3 * SYMBOL
HOLD = 1200
INTO_SYMBOL = 100
CAP_SAMPLES = 16384
CAP_SYMBOLS = CAP_SAMPLES // 2 // SYMBOL
X_BEATS = 4

REG_OBS_CTRL = 0x0400
REG_OBS_SETTLE = 0x0404
REG_CAP_TAG = 0x040C
REG_CAP_TIME_LO = 0x0410
REG_CAP_REASON = 0x0418
REG_CAP_DONE = 0x041C
REG_CAP_DISCARDS = 0x0420
REG_TDD_CTRL = 0x0424
REG_TDD_T0_LO = 0x0428
REG_TDD_T0_HI = 0x042C
REG_DL_PATTERN = 0x0500
ANT_OBS_CTRL = 0x118
OBS_SINGLE = 1 << 1
REASON_UPLINK = 5

# U, then a slot whose last symbol is uplink, then two downlink slots
PATTERN = [0x00, 0x3F, 0x7F, 0x7F]

# the hold ends slot 1 (last symbol uplink, next slot downlink) and slot 3
# (last symbol downlink, next slot uplink)
EDGES = {"late_uplink": 1, "late_downlink": 3}


def slot_start(slot):
    return FIRST_SLOT + slot * SLOT


def is_downlink(slot, symbol):
    return symbol < 14 and (PATTERN[slot % len(PATTERN)] >> symbol) & 1 == 1


def labels(tuser, sot, slot_of):
    """(slot, symbol) of every start of symbol from the first start of slot on.

    slot_of gives the slot index of a start of slot from its sample index.
    """
    found = {}
    slot = -1
    symbol = 0
    for index in np.nonzero(tuser)[0]:
        if sot[index]:
            slot = slot_of(int(index))
            symbol = 0
        elif slot >= 0:
            symbol = min(symbol + 1, 14)
        if slot >= 0:
            found[int(index)] = (slot, symbol)
    return found


def expected_captures(starts, label, first):
    """First finished capture and the discards before it, from the symbol at `first` on.

    A capture opens on a downlink symbol and is discarded by the first
    symbol start within it that is not downlink.
    """
    symbols = [index for index in starts if index >= first]
    discards = 0
    position = 0
    while position < len(symbols):
        if not is_downlink(*label[symbols[position]]):
            position += 1
            continue
        covered = symbols[position + 1:position + CAP_SYMBOLS]
        if len(covered) < CAP_SYMBOLS - 1:
            return None, discards
        bad = [offset for offset, index in enumerate(covered) if not is_downlink(*label[index])]
        if not bad:
            return symbols[position], discards
        discards += 1
        position += 1 + bad[0]
    return None, discards


def reads(result, address):
    return [int(event.fields[1], 16) for event in result.events("apb_r") if int(event.fields[0], 16) == address]


@pytest.mark.parametrize("cause", ["gap", "stall"])
def test_labels_across_held_slot_edge(sim, hdfe_build, cause):
    """Captures open on downlink symbols of the slot their samples belong to."""
    count = slot_start(9)
    words = ofdm.random_words(count, seed=91, rms=0.25)
    tuser = (np.arange(count) % SYMBOL) == 0
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    ofdm.write_stim(folder / "stim0.txt", words, tuser)
    rng = np.random.default_rng(92)
    (folder / "obs.txt").write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 256)))

    lines = []
    apb_w = lambda address, value: lines.append(f"apb_w 0x{address:04x} 0x{value & 0xFFFFFFFF:08x}")  # noqa: E731
    log = lambda address: lines.append(f"apb_log 0x{address:04x}")  # noqa: E731

    # unmuted path, pattern and alignment ready before the first strobe
    lines.append("wait_acc 0 600")
    apb_w(regs.shadow_reg(0, regs.OUT_CTRL), 0)
    apb_w(regs.ant_reg(0, regs.ANT_COMMIT_CTRL), regs.commit_word(regs.MODE_SAMPLE))
    apb_w(REG_TDD_CTRL, len(PATTERN))
    for slot, word in enumerate(PATTERN):
        apb_w(REG_DL_PATTERN + 4 * slot, word)
    apb_w(REG_TDD_T0_LO, 0)
    apb_w(REG_TDD_T0_HI, 0)
    apb_w(REG_OBS_SETTLE, 16)
    apb_w(regs.ant_reg(0, ANT_OBS_CTRL), 1)
    lines.append(f"slot_sync 0 {SLOT} {STROBE_LEAD} {FIRST_SLOT}")

    for name, slot in EDGES.items():
        # the path holds the last symbol of the slot while the next strobe passes
        last_symbol = slot_start(slot) + (SLOT_SYMBOLS - 1) * SYMBOL
        lines.append(f"mark hold {name}")
        lines.append(f"wait_acc 0 {last_symbol + INTO_SYMBOL}")
        lines.append("stream 0 0" if cause == "gap" else "bp 0 100")
        apb_w(REG_OBS_CTRL, OBS_SINGLE)
        lines.append(f"wait {HOLD}")
        lines.append("stream 0 1" if cause == "gap" else "bp 0 0")

        # the strobes follow the late samples again from the next slot on
        lines.append(f"wait_acc 0 {slot_start(slot + 1) + 100}")
        lines.append(f"slot_sync 0 {SLOT} {STROBE_LEAD} {slot_start(slot + 2)}")
        lines.append(f"mark released {name}")
        lines.append(f"apb_poll 0x{REG_CAP_DONE:04x} {list(EDGES).index(name) + 1} 0xffffffff {4 * SLOT}")
        for address in (REG_CAP_DONE, REG_CAP_DISCARDS, REG_CAP_REASON, REG_CAP_TAG, REG_CAP_TIME_LO):
            log(address)
        lines.append(f"axi_r 0x000000 {X_BEATS} {folder / ('x_' + name + '.txt')} OKAY")
    lines.append(f"wait_acc 0 {count}")

    result = sim.run(script=lines, stim={0: folder / "stim0.txt"}, acc=[0], dac=False,
                     plusargs=["+RUN=1", "+AXIGAP=0", "+AXIBP=0", f"+OBS={folder / 'obs.txt'}", "+OBSLOOP"], watchdog=3 * count)
    assert result.passed, result.summary()

    # starts of slot as the ingress marks them, from the strobes and the accepted samples
    accepted = result.accepted(0)
    times = np.array([when for _, when in accepted], dtype=np.int64)
    strobes = []
    grids = [(event.time, int(event.fields[0]), int(event.fields[1])) for event in result.events("slot")]
    for number, (since, period, phase) in enumerate(grids):
        until = grids[number + 1][0] if number + 1 < len(grids) else times[-1] + 1
        first = phase + -(-(since + 1 - phase) // period) * period
        strobes += list(range(first, until + 1, period))
    strobe_samples = [int(np.searchsorted(times, when)) for when in strobes if when <= times[-1]]
    sideband = hm.Ingress().run(tuser[:len(times)], hm.Schedule(len(times), regs.DEFAULT_GROUP, 0, []),
                                strobe_samples)
    sot = (sideband >> hm.SB_SOT) & 1
    # a start of slot takes the index of the last strobe at or before its cycle, the first strobe aligning
    strobe_times = np.array(sorted(strobes), dtype=np.int64)
    label = labels(tuser[:len(times)], sot,
                   lambda index: int(np.searchsorted(strobe_times, times[index], side="right")) - 1)
    marked = sorted(index for index in label if label[index][1] == 0)
    assert marked[:6] == [slot_start(slot) for slot in range(6)], f"starts of slot at samples {marked[:6]}"

    commits = [event for event in result.events("apb_w")
               if int(event.fields[0], 16) == regs.ant_reg(0, regs.ANT_COMMIT_CTRL)]
    landing = commits[0].accepted[0]
    group = regs.make_group(hdfe_build, out_ctrl=0)
    model = hm.TxPath(sim.params["NUM_LUT"]).run(words[:len(times)], tuser[:len(times)], [hm.Commit(landing, group)])
    x_model = hm.join_words(*model.cap_x) & 0xFFFFFFFF

    starts = sorted(label)
    held_samples = [int(index) + 1 for index in np.nonzero(np.diff(times) > HOLD // 2)[0]]
    done_reads = reads(result, REG_CAP_DONE)
    discard_reads = reads(result, REG_CAP_DISCARDS)
    reason_reads = reads(result, REG_CAP_REASON)
    tag_reads = reads(result, REG_CAP_TAG)
    problems = []
    discards_before = 0
    for number, (name, slot) in enumerate(EDGES.items()):
        held = slot_start(slot) + (SLOT_SYMBOLS - 1) * SYMBOL
        pauses = [index for index in held_samples if held < index < held + 2 * INTO_SYMBOL]
        if len(pauses) != 1:
            problems.append(f"{name}: no hold of the input just after sample {held}, holds after {held_samples}")
        elif not any(times[pauses[0] - 1] < when < times[pauses[0]] for when in strobes):
            problems.append(f"{name}: no slot strobe while the input was held")
        expected_start, expected_discards = expected_captures(starts, label, held)

        beats = [int(line, 16) for line in (folder / f"x_{name}.txt").read_text().split()]
        x_seen = np.array([(beat >> (32 * lane)) & 0xFFFFFFFF for beat in beats for lane in range(4)],
                          dtype=np.int64)
        found = [index for index in starts
                 if np.array_equal(x_model[2 * index:2 * index + len(x_seen)], x_seen)]
        seen_start = found[0] if len(found) == 1 else None
        if seen_start is None:
            problems.append(f"{name}: the captured x matches {len(found)} starts of symbol")
        elif seen_start != expected_start:
            seen_label = label[seen_start]
            problems.append(
                f"{name}: capture opened on sample {seen_start} (slot {seen_label[0]} symbol {seen_label[1]}, "
                f"{'downlink' if is_downlink(*seen_label) else 'uplink'}), expected sample {expected_start} "
                f"(slot {label[expected_start][0]} symbol {label[expected_start][1]})")
        if done_reads[number] != number + 1:
            problems.append(f"{name}: CAP_DONE {done_reads[number]}, expected {number + 1}")
        discards = discard_reads[number] - discards_before
        if discards != expected_discards:
            problems.append(f"{name}: {discards} captures discarded, expected {expected_discards}")
        if expected_discards and reason_reads[number] != REASON_UPLINK:
            problems.append(f"{name}: CAP_REASON {reason_reads[number]}, expected {REASON_UPLINK}")
        if tag_reads[number] & 3 != 0 or tag_reads[number] >> 16 != 1:
            problems.append(f"{name}: CAP_TAG {tag_reads[number]:08x}")
        discards_before = discard_reads[number]
    assert not problems, "\n".join(problems)
