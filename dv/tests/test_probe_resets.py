"""Each reset alone against the ports behind it, cycle by cycle."""

import numpy as np
import pytest

RUNS = {}

HARDWARE = {
    "hw_placed": "rst_n low exactly in the placed cycles, with both bursts in flight",
    "hw_tx_ready": "s_axis_tx_tready low in every cycle of the reset, tvalid held high",
    "hw_dac_valid": "m_axis_dac_tvalid low in every cycle of the reset, tready held high",
    "hw_obs_ready": "s_axis_obs_tready low in the reset and the cycle after, high otherwise",
    "hw_apb_ready": "pready low from the second cycle of the reset to its end",
    "hw_axi_held": "no AR, AW, W, R or B handshake while rst_n is low",
    "hw_axi_first": "addresses presented through the reset are taken in the first cycle after",
    "hw_axi_dropped": "the bursts the reset met end without a response",
    "hw_streams": "every antenna's input and DAC streams run again",
}
PATH = {
    "path_tx_ready": "tready low from the second cycle after the setting write to the second after the "
                     "clearing write, high in the third",
    "path_dac_valid": "DAC tvalid low while the reset holds",
    "path_others": "the other antennas run at full rate",
    "path_obs_ready": "s_axis_obs_tready stays high",
    "path_lut_read": "a LUT read burst answers SLVERR only on one run of beats inside the reset",
    "path_lut_other": "a LUT write burst of another antenna across the reset is stored",
    "path_apb_first": "an EPOCH read set up in the first cycle after the reset reads one step up",
}
ENGINE = {
    "eng_obs_ready": "s_axis_obs_tready low in the reset and the cycle after, high otherwise",
    "eng_streams": "every antenna runs at full rate",
    "eng_cap_read": "capture buffer beats taken while the reset holds answer SLVERR, the others OKAY",
    "eng_mat_read": "a matrix read burst across the reset answers OKAY with the data from before",
    "eng_lut_write": "a LUT write burst across the reset is stored",
    "eng_apb_first": "an OBS_SETTLE read set up in the first cycle after the reset returns the written "
                     "value",
}


def run_probe(sim, test):
    """One run of an SV test a build, shared by the checks that read it."""
    key = (sim.build, test)
    if key not in RUNS:
        folder = sim.folder / test
        folder.mkdir(parents=True, exist_ok=True)
        rng = np.random.default_rng(83)
        obs = folder / "obs.txt"
        obs.write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 512)))
        result = sim.run(test=test, dac=False, watchdog=400_000, outdir=folder / "run",
                         plusargs=[f"+OBS={obs}", "+OBSLOOP", "+AXIGAP=0", "+AXIBP=0"])
        RUNS[key] = result
    return RUNS[key]


def verdict(result, check, meaning):
    found = [event.fields for event in result.events("probe") if event.fields[0] == check]
    assert found, f"the run wrote no verdict for {check}\n{result.summary()}"
    bad, seen, first = int(found[0][1]), int(found[0][2]), " ".join(found[0][3:])
    assert seen > 0, f"{check}: nothing was checked"
    assert bad == 0, f"{check} ({meaning}): {bad} of {seen} broken, first {first}"
    assert result.passed, result.summary()


@pytest.mark.parametrize("check", list(HARDWARE))
def test_hardware_reset(sim, check):
    verdict(run_probe(sim, "probe_reset_hw"), check, HARDWARE[check])


@pytest.mark.parametrize("check", list(PATH))
def test_path_reset(sim, check):
    verdict(run_probe(sim, "probe_reset_path"), check, PATH[check])


@pytest.mark.parametrize("check", list(ENGINE))
def test_engine_reset(sim, check):
    verdict(run_probe(sim, "probe_reset_engine"), check, ENGINE[check])
