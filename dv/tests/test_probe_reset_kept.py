"""Path resets whose first cycle meets an update of state that the reset keeps."""

import numpy as np

import hdfe_model_run as mrun

METER = {
    "meter_timing": "a window whose last beat is presented in P ends in P + 2",
    "meter_placed": "the reset holds from the placed cycle, with the DAC side at full rate before it",
    "meter_before": "the snapshot before the reset is the window of the DAC samples",
    "meter_snapshot": "a window that ends before the reset is snapshot, one that ends in its first cycle or "
                      "later is abandoned",
    "meter_status": "ready, overrun and IRQ_STATUS bit 20 + a change only for a window that ends before the "
                    "reset",
    "meter_restart": "window 0 after the release holds only the DAC samples after it",
}
OVP = {
    "ovp_timing": "the check of a DAC beat finishes four cycles after the beat is presented",
    "ovp_placed": "the reset holds from the placed cycle, with the path at full rate before it",
    "ovp_fault": "a fire up to the first cycle of the reset sets the fault and IRQ_STATUS bit 16 + a, a "
                 "later one is dropped",
    "ovp_shut": "the output leaves the reset shut exactly when the fault is set",
}
COUNTS = {
    "counts_full_rate": "at full rate neither STALL_COUNT nor GAP_COUNT counts the reset, GAP_COUNT counts "
                        "the two empty cycles after the release",
    "counts_stall": "with the DAC side held, STALL_COUNT counts every cycle before the reset and none from "
                    "its first cycle on",
    "counts_gap": "with the input stopped, GAP_COUNT counts every cycle before the reset and none from its "
                  "first cycle on",
    "counts_burst_placed": "the reset holds from the placed cycle around the end of a full-rate burst",
    "counts_burst_gap": "the first empty cycle after a burst counts only before the reset",
    "counts_clip": "CLIP_COUNT is kept through the reset, stands still in it and counts on after it",
    "counts_sat": "DPD_SAT is kept through the reset, stands still in it and counts on after it",
}
CAPTURE = {
    "capture_timing": "a capture starts on the first downlink symbol start at the tap after its request",
    "capture_placed": "the reset holds from the placed cycle of the capture",
    "capture_start": "no capture starts in the first cycle of the reset, one that started before it is "
                     "discarded with reason 6",
    "capture_end": "a reset from the last sample cycle discards the capture with reason 6, one from the last "
                   "busy cycle lets it finish",
    "capture_run": "a run starts in the last busy cycle only with the path out of reset, and the reset "
                   "aborts it from the next cycle",
}


def run_kept(sim, test, plusargs=()):
    latency = mrun.spec_latency()
    assert latency is not None, "the path latency L is not stated in Humenne-DFE interface specification"
    return sim.run(test=test, dac=False, plusargs=[f"+LATENCY={latency}", *plusargs])


def check(result, checks):
    verdicts = {event.fields[0]: event.fields[1:] for event in result.events("probe")}
    problems = []
    for name, meaning in checks.items():
        if name not in verdicts:
            problems.append(f"{name}: the run wrote no verdict")
            continue
        bad, seen, first = int(verdicts[name][0]), int(verdicts[name][1]), " ".join(verdicts[name][2:])
        if seen == 0:
            problems.append(f"{name}: nothing was checked")
        elif bad:
            problems.append(f"{name} ({meaning}): {bad} of {seen} broken, first {first}")
    breaks = [" ".join(event.fields) for event in result.events("kept_break")]
    assert result.passed and not problems, "\n".join([result.summary(), *problems, "every break:", *breaks])


def test_meter_window_end(sim):
    """Window end and the compare of its last sample against the first cycle of a reset, ready bit clear or set."""
    check(run_kept(sim, "kept_meter"), METER)


def test_overpower_fire(sim):
    """Overpower fire one cycle before, in and one cycle after the first cycle of a reset."""
    check(run_kept(sim, "kept_ovp"), OVP)


def test_path_counters(sim):
    """Stall, gap, clip and saturation counts across resets placed on their events."""
    check(run_kept(sim, "kept_counts"), COUNTS)


def test_capture_start_and_end(sim):
    """Capture start and last sample and busy cycles against the first cycle of a reset."""
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(91)
    obs = folder / "obs.txt"
    obs.write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 512)))
    check(run_kept(sim, "kept_capture", [f"+OBS={obs}", "+OBSLOOP", "+SYMLEN=1024"]), CAPTURE)
