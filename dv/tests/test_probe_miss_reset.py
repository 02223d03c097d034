"""CFR miss counts when a path reset meets the allocation of a missed peak."""

import numpy as np
import pytest

import hdfe_model as hm
import hdfe_model_regs as regs
import hdfe_sim

THRESH = 0x4000
HALF = 128
LOW = 100
HIGH = 30000
SPACING = 6
PHASE = 3
LEAD = 8
TAIL = 32
MISSED_BEFORE = 60

# Humenne-DFE transmit ingress and CFR arithmetic (Allocation, Latency and output)
ALLOCATE_AFTER = 25
STAGE_LATENCY = 192


def pattern(count):
    """LOW everywhere and HIGH on every SPACING-th sample, so all eight generators stay busy."""
    words = np.full(count, LOW, dtype=np.int64)
    words[PHASE::SPACING] = HIGH
    return words


def model_misses(words, stage):
    """Peaks of each stage that find no generator, by input sample, with only the given stage enabled."""
    group = list(regs.DEFAULT_GROUP)
    if stage == 1:
        group[regs.CFR1_THRESH], group[regs.CFR1_CTRL] = THRESH, regs.cfr_ctrl(1, 0, HALF)
    else:
        group[regs.CFR2_THRESH], group[regs.CFR2_CTRL] = THRESH, regs.cfr_ctrl(1, 0, HALF)
    schedule = hm.Schedule(len(words), group, 0, ())
    i_part, q_part = hm.split_words(words)
    misses = []
    for model in (hm.CfrStage(0), hm.CfrStage(1)):
        found, *_ = model.detect(i_part, q_part, schedule)
        i_part, q_part = model.run(i_part, q_part, schedule, hm.zero_pulses())
        allocated = {peak.index for peak in model.peaks}
        misses.append([int(index) for index in found if int(index) not in allocated])
    return misses


def allocation_sample(peak, stage):
    """Input sample whose advance allocates the stage's peak on input sample peak."""
    return peak + ALLOCATE_AFTER + STAGE_LATENCY * (stage - 1)


def run_placed(sim, stage, offset):
    ant = sim.params["NUM_ANT"] - 1
    peak = model_misses(pattern(2000), stage)[stage - 1][MISSED_BEFORE]
    alloc = allocation_sample(peak, stage)
    words = np.concatenate([pattern(alloc + 2), np.full(TAIL, LOW, dtype=np.int64)])
    stim = sim.folder / "stim.txt"
    hdfe_sim.write_samples(stim, [(0, word) for word in np.concatenate([np.full(LEAD, LOW), words])])
    others = ((1 << sim.params["NUM_ANT"]) - 1) & ~(1 << ant)
    plusargs = [f"+ANT={ant}", f"+RUN={others:x}", f"+MISS_STAGE={stage}", f"+MISS_OFFSET={offset}",
                f"+MISS_LEAD={LEAD}", f"+MISS_ALLOC={alloc}", f"+MISS_LENGTH={len(words)}",
                f"+MISS_THRESH={THRESH}", f"+MISS_CTRL={regs.cfr_ctrl(1, 0, HALF)}"]
    result = sim.run(test="probe_miss_reset", stim={ant: stim}, dac=False, watchdog=100_000, plusargs=plusargs)
    assert result.passed, result.summary()
    events = result.events("miss_reset")
    assert len(events) == 1, f"{len(events)} miss_reset lines in the event log\n{result.summary()}"
    seen = {key: int(value) for key, value in (field.split("=") for field in events[0].fields)}
    return seen, words, peak, alloc


@pytest.mark.parametrize("offset", [-1, 0, 1], ids=["before", "on", "after"])
@pytest.mark.parametrize("stage", [1, 2])
def test_miss_count_at_path_reset(sim, stage, offset):
    """Path reset one cycle before, on or after the advance that allocates a missed peak.

    The peak counts as a miss only when its allocation comes before the
    first cycle of the reset, and the count then holds every miss among the
    peaks allocated before the reset.
    """
    seen, words, peak, alloc = run_placed(sim, stage, offset)
    case = (f"stage {stage}, peak on input sample {peak} allocated by sample {alloc}, "
            f"first reset cycle {offset:+d} from the allocation")

    # placement, from the cycles in which samples were accepted: at full rate
    # sample k is accepted in cycle first + k and taken by the stages in the next
    first, set_at = seen["first"], seen["set"]
    assert seen["steady"] >= alloc + offset + 1, \
        f"{case}: only {seen['steady']} samples accepted at full rate from cycle {first}"
    allocation = first + alloc + 1
    assert set_at + 2 == allocation + offset, \
        f"{case}: SOFT_RESET written in cycle {set_at}, allocation in cycle {allocation}"
    assert seen["ready_low"] == set_at + 2, \
        f"{case}: tready first low in cycle {seen['ready_low']}, SOFT_RESET written in cycle {set_at}"

    # the advances before the reset took samples up to last
    last = set_at - first
    misses = model_misses(words, stage)
    assert peak in misses[stage - 1], f"{case}: the model allocates the peak, the stimulus misses the case"
    expected = [sum(allocation_sample(index, number + 1) <= last for index in found)
                for number, found in enumerate(misses)]
    assert expected[stage - 1] == MISSED_BEFORE + (offset > 0), \
        f"{case}: the model counts {expected[stage - 1]} misses before the reset"
    counted = [seen["cfr1_after"] - seen["cfr1_before"], seen["cfr2_after"] - seen["cfr2_before"]]
    problems = [f"CFR{number + 1}_MISS rose by {counted[number]}, {expected[number]} expected"
                for number in range(2) if counted[number] != expected[number]]
    assert not problems, f"{case}: " + ", ".join(problems)
