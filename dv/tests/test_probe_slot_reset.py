"""Start of slot of a start of symbol offered around the first cycle of a path reset."""

import numpy as np
import pytest

import hdfe_model as hm
import hdfe_model_regs as regs

SYMBOL = 1024
HOLD = 16
SETTLE = 16

# starts of slot, on the second start of symbol and on symbol 11 of its slot
FIRST_SLOT = SYMBOL
SECOND_SLOT = FIRST_SLOT + 11 * SYMBOL

# Humenne-DFE interface specification, Transmit path and Settings group
LATENCY = 443
RAMP_PAIRS = 64 // 2
# stages up to the actuator output, whose pair the capture tap shows
TAP_DELAY = 192 + 192 + 13 + 11 + 28


def fields(event):
    return {key: int(value) for key, value in (field.split("=") for field in event.fields)}


def symbol_indexes(tuser, sot, begin):
    """Symbol index at the tap of every start of symbol from sample begin on, None while unknown."""
    indexes = {}
    index = None
    for sample in np.nonzero(tuser)[0]:
        if sample < begin:
            continue
        if sot[sample]:
            index = 0
        elif index is not None:
            index = min(index + 1, 14)
        indexes[int(sample)] = index
    return indexes


def first_downlink(indexes, earliest, before):
    """First start of symbol in [earliest, before) that is downlink when every symbol of the slot is."""
    for sample, index in sorted(indexes.items()):
        if earliest <= sample < before and index is not None and index < 14:
            return sample
    return None


def run_placed(sim, offset):
    ant = sim.params["NUM_ANT"] - 1
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(17)
    (folder / "obs.txt").write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 256)))
    plusargs = [f"+ANT={ant}", "+RUN=0", f"+SYMLEN={SYMBOL}", f"+SLOT_OFFSET={offset}", f"+SLOT_HOLD={HOLD}",
                f"+OBS={folder / 'obs.txt'}", "+OBSLOOP"]
    result = sim.run(test="probe_slot_reset", dac=False, acc=[ant], watchdog=100_000, plusargs=plusargs)
    assert result.passed, result.summary()
    return ant, result


@pytest.mark.parametrize("offset", [-1, 0, 1], ids=["before", "on", "after"])
def test_start_of_slot_at_path_reset(sim, offset):
    """A start of symbol, the first after a slot strobe, offered around the first cycle of a path reset.

    Offered in the cycle before, it is accepted and takes the start of slot
    into the pipeline that the reset clears. The strobe is then no longer
    pending, so no later start of symbol carries a start of slot and no
    symbol of the antenna is downlink until the next strobe. Offered in the
    first or second cycle of the reset, it is not accepted, and the same
    beat offered again after release carries the start of slot, so the
    symbols of the slot are counted and the capture opens on symbol 1.
    """
    ant, result = run_placed(sim, offset)
    case = f"start of symbol offered {offset:+d} cycles from the first cycle of the path reset"

    # placement
    events = result.events("slot_reset")
    assert len(events) == 1, f"{len(events)} slot_reset lines in the event log\n{result.summary()}"
    seen = fields(events[0])
    assert seen["ready_low"] == seen["set"] + 2, \
        f"{case}: tready first low in cycle {seen['ready_low']}, SOFT_RESET written in cycle {seen['set']}"
    assert seen["offer"] == seen["ready_low"] + offset, \
        f"{case}: offered in cycle {seen['offer']}, reset from cycle {seen['ready_low']}"
    if offset < 0:
        assert seen["taken"] == seen["offer"], f"{case}: accepted in cycle {seen['taken']}, offered in {seen['offer']}"
    else:
        assert seen["taken"] > seen["release"], \
            f"{case}: accepted in cycle {seen['taken']}, reset released by the write in cycle {seen['release']}"

    # starts of slot from the model ingress, whose pending strobe a path reset keeps
    times = np.array([when for _, when in result.accepted(ant)], dtype=np.int64)
    tuser = (np.arange(len(times)) % SYMBOL) == 0
    strobes = [int(event.fields[0], 16) for event in result.events("slot_strobe")]
    assert len(strobes) == 2, f"{case}: {len(strobes)} slot strobes"
    strobe_samples = [int(np.searchsorted(times, when)) for when in strobes]
    sideband = hm.Ingress().run(tuser, hm.Schedule(len(times), regs.DEFAULT_GROUP, 0, []), strobe_samples)
    sot = (sideband >> hm.SB_SOT) & 1 == 1
    assert list(np.nonzero(sot)[0]) == [FIRST_SLOT, SECOND_SLOT], \
        f"{case}: the model marks starts of slot on samples {list(np.nonzero(sot)[0])}"

    # samples accepted before the reset never reach the tap, and the index
    # is unknown after it until a start of slot arrives
    released = int(np.searchsorted(times, seen["reset_time"]))
    indexes = symbol_indexes(tuser, sot, released)

    # the forced token leaves the output stage LATENCY samples after the
    # release, the unmute commit lands behind it and its token leaves LATENCY
    # later, then the ramp runs and the schedule settles
    quiet = released + 2 * LATENCY + RAMP_PAIRS + SETTLE + 2
    first_read = fields(result.events("slot_first")[0])
    second_read = fields(result.events("slot_second")[0])
    second_request = int(np.searchsorted(times, result.events("slot_first")[0].time))
    expected_first = first_downlink(indexes, quiet - TAP_DELAY, second_request)
    expected_second = first_downlink(indexes, second_request, len(times))
    assert expected_first == (FIRST_SLOT + SYMBOL if offset >= 0 else None), \
        f"{case}: the model opens the first capture on sample {expected_first}"
    assert expected_second == SECOND_SLOT, f"{case}: the model opens the second capture on sample {expected_second}"

    # the stages take a sample in the cycle after its acceptance
    assert second_read["discards"] == 0 and second_read["done"] == first_read["done"] + 1, \
        f"{case}: after the second strobe CAP_DONE {second_read['done']} and CAP_DISCARDS {second_read['discards']}"
    tap = second_read["time"] - times[SECOND_SLOT]
    assert tap == TAP_DELAY + 1, f"{case}: capture on the start of slot at sample {SECOND_SLOT} {tap} cycles after it"

    if expected_first is None:
        assert (first_read["done"], first_read["discards"]) == (0, 0), \
            f"{case}: CAP_DONE {first_read['done']} and CAP_DISCARDS {first_read['discards']} in the slot " \
            f"whose start of slot the reset cleared, no capture expected"
    else:
        start = times[expected_first] + tap
        assert (first_read["done"], first_read["discards"]) == (1, 0), \
            f"{case}: CAP_DONE {first_read['done']} and CAP_DISCARDS {first_read['discards']} before the second " \
            f"strobe, one capture expected from symbol 1 of the slot (time count {start})"
        assert first_read["time"] == start, \
            f"{case}: CAP_TIME {first_read['time']}, {start} expected (symbol 1 of the slot at the tap)"
