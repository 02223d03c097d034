from dataclasses import dataclass, field

import numpy as np
import pytest

import hdfe_model as hm
import hdfe_model_accum as accum
import hdfe_model_adapt as adapt
import hdfe_model_align as align
import hdfe_model_regs as regs
import ofdm
import pa_model

SYMBOL = 1024
PROCESS_CYCLES = 330_000
SETUP_CYCLES = 60_000
ABORT_CYCLES = 40_000
ENG_BUSY = 1
ENG_MATRIX = 2
IRQ_MATRIX = 1 << 27
WIN_CAP = {"x": 0x000000, "u": 0x010000, "y": 0x020000}
WIN_MAT = 0x300000
WIN_COEF = 0x302000
RESP = {0: "OKAY", 2: "SLVERR", 3: "DECERR"}

REG_NAMES = {
    0x0840: "ENG_STATUS",
    0x0844: "ENG_MAT_CYC",
    0x0848: "ENG_ACC_CYC",
    0x084C: "ENG_PASSES",
    0x0850: "ALIGN_LAG",
    0x0854: "ALIGN_FRAC",
    0x0858: "ALIGN_GAIN_I",
    0x085C: "ALIGN_GAIN_Q",
    0x0860: "ALIGN_ERR",
    0x0864: "ALIGN_PEAK",
    0x0868: "ENG_VALID",
    0x086C: "ENG_ABORTS",
    0x040C: "CAP_TAG",
    0x0410: "CAP_TIME_LO",
    0x041C: "CAP_DONE",
    0x0408: "OBS_STATUS",
    0x0020: "IRQ_STATUS",
}

# samples from a DAC beat to the observation beat that carries it, before the receiver delay
LOOP_SAMPLES = 3

NOISE_SNR_DB = 40.0

# an alignment takes 49,443 cycles, so its registers are read this long after the
# end of capture and the run is then aborted by a path reset to free the buffer
ALIGN_WAIT = 55_000
STIM_RMS = 0.2


# stimulus and files


def carrier_words(count, seed, levels=((0, STIM_RMS),)):
    """Filtered OFDM at 368.64 Msps, tuser every SYMBOL samples; levels lists (first sample, rms)."""
    symbols = count // (ofdm.FFT_SIZE + ofdm.CP_NORMAL) + 2
    words, _ = adapt.stimulus(symbols, seed=seed)
    samples = ofdm.words_to_complex(np.asarray(words[:count]))
    bounds = [first for first, _ in levels] + [count]
    for (first, rms), stop in zip(levels, bounds[1:]):
        samples[first:stop] *= rms / STIM_RMS
    tuser = (np.arange(count) % SYMBOL) == 0
    return ofdm.complex_to_words(samples), tuser


def linear_pa():
    pa = pa_model.PaParams()
    pa.main[0, 0] = 1.0
    return pa


@dataclass
class EngRun:
    """Files and plusargs of one engine run on antenna ant."""

    folder: object
    build: str
    ant: int
    rx: pa_model.RxParams
    pa: pa_model.PaParams = None
    steps: list = field(default_factory=list)
    predistort: bool = False
    levels: tuple = ((0, STIM_RMS),)
    seed: int = 5
    loop_log: bool = False

    def __post_init__(self):
        self.folder.mkdir(parents=True, exist_ok=True)
        self.table = adapt.TABLES[self.build]
        if self.pa is None:
            self.pa = linear_pa()
        self.params = pa_model.LoopParams(self.pa, self.rx, self.seed)
        self.params.write(self.folder / "rfloop.txt")
        self.map_words = self.table.map_words()
        self.delay_words = self.table.delay_words()

    def setup_lines(self):
        lines = []
        for word in range(-(-self.table.num_coef // 4)):
            lines.append((regs.ant_reg(self.ant, 0x180 + 4 * word), self.map_words[word]))
        for index, word in enumerate(self.delay_words[:2 if self.build == "small" else 3]):
            lines.append((regs.shadow_reg(self.ant, regs.DPD_DELAY0 + index), word))
        return lines

    def cycles(self):
        """Cycles the run may take: a processed capture, or a capture and its abort."""
        return SETUP_CYCLES + sum(step["at"] + ABORT_CYCLES if step.get("abort") else PROCESS_CYCLES
                                  for step in self.steps)

    def plusargs(self):
        cycles = self.cycles()
        words, tuser = carrier_words(cycles, 100 + self.seed, self.levels)
        ofdm.write_stim(self.folder / "stim.txt", words, tuser)
        setup = self.folder / "setup.txt"
        setup.write_text("".join(f"{address:04x} {value:08x}\n" for address, value in self.setup_lines()))
        args = [
            f"+RFLOOP={self.folder / 'rfloop.txt'}",
            f"+ANT={self.ant}",
            f"+SETUP={setup}",
            f"+CAPTURES={len(self.steps)}",
            "+SYMLEN=1024",
        ]
        if self.loop_log:
            args.append(f"+RFLOG={self.folder / 'rflog.txt'}")
        if self.predistort:
            luta = self.folder / "luta.txt"
            write_lut(luta, lut_curve(0.30, 0.05))
            args.append(f"+LUTA={luta}")
        for index, step in enumerate(self.steps):
            args.append(f"+DELAY{index}={step.get('delay', 0)}")
            if step.get("abort"):
                args += [f"+ABORT{index}={step['abort']}", f"+ABORT_AT{index}={step['at']}"]
            if step.get("dump"):
                args.append(f"+DUMP{index}=1")
            if step.get("probe"):
                args.append(f"+PROBE{index}=1")
        return args, {self.ant: self.folder / "stim.txt"}

    def run(self, sim):
        args, stim = self.plusargs()
        watchdog = self.cycles() + 100_000
        return sim.run(test="eng_run", stim=stim, dac=False, plusargs=args, watchdog=watchdog, timeout=1800)


def lut_curve(curve, tilt):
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


# logs


def buffer_words(path):
    beats = [int(line, 16) for line in path.read_text().split()]
    words = [(beat >> (32 * index)) & 0xFFFFFFFF for beat in beats for index in range(4)]
    return np.asarray(words, dtype=np.int64)


def capture(result, step):
    return [buffer_words(result.outdir / f"cap{step}_{name}.txt") for name in ("x", "u", "y")]


def matrix(result, step):
    beats = [int(line, 16) for line in (result.outdir / f"mat{step}.txt").read_text().split()]
    return accum.unpack_matrix(beats)


def registers(result, label):
    """Register values logged under label, by name."""
    found = {}
    for event in result.events("eng_reg"):
        if event.fields[0] == label:
            address = int(event.fields[1], 16)
            assert int(event.fields[3]) == 0, f"{label}: read of 0x{address:04x} answered pslverr"
            found[REG_NAMES.get(address, f"0x{address:04x}")] = int(event.fields[2], 16)
    return found


def probes(result, label):
    return {
        (event.fields[1], int(event.fields[2], 16)): RESP[int(event.fields[3])]
        for event in result.events("eng_probe")
        if event.fields[0] == label
    }


def passes(build):
    params = accum.BUILDS[build]
    entries = params["NUM_COEF"] * (params["NUM_COEF"] + 1) // 2
    return -(-entries // params["NUM_LANES"])


def fp32(bits):
    return align.bits_fp32(bits)


# checks against the bit-exact models


def check_align(run, result, step, label):
    """Alignment registers logged under label against the model on the capture read back."""
    x_words, u_words, y_words = capture(result, step)
    seen = registers(result, label)
    found = align.align(x_words, u_words, y_words)
    assert not found.fail, "the model cannot align the capture"
    problems = [
        f"{name} 0x{seen[name]:08x}, model 0x{value:08x}"
        for name, value in found.registers().items()
        if seen[name] != value
    ]
    return found, problems


def check_step(run, result, step):
    """Alignment registers and every matrix entry against the models; returns the models' results."""
    seen = registers(result, f"done{step}")
    problems = []

    status = seen["ENG_STATUS"]
    if status & (ENG_BUSY | ENG_MATRIX) != ENG_MATRIX or (status >> 4) & 3 != run.ant:
        problems.append(f"ENG_STATUS 0x{status:08x} after the matrix of antenna {run.ant}")
    if not seen["IRQ_STATUS"] & IRQ_MATRIX:
        problems.append("IRQ_STATUS bit 27 (matrix ready) is clear")

    found, wrong_regs = check_align(run, result, step, f"done{step}")
    problems += wrong_regs

    result_accum = accum.accumulate(found.z, found.u, found.z_peak, run.map_words, run.delay_words, run.build)
    entries = matrix(result, step)
    wrong = [index for index, pair in enumerate(entries) if tuple(pair) != tuple(result_accum.entries[index])]
    if wrong:
        first = wrong[0]
        problems.append(
            f"matrix: {len(wrong)} entries differ, first {first}: "
            f"{accum.join_pair(entries[first]):016x}, model {accum.join_pair(result_accum.entries[first]):016x}"
        )
    if seen["ENG_PASSES"] != passes(run.build):
        problems.append(f"ENG_PASSES {seen['ENG_PASSES']}, expected {passes(run.build)}")
    if seen["ENG_VALID"] != result_accum.terms:
        problems.append(f"ENG_VALID {seen['ENG_VALID']}, expected {result_accum.terms}")
    assert not problems, f"step {step}:\n" + "\n".join(problems)
    return found, result_accum


def true_delay(run, result, step):
    """Delay of y against u from the RF loop settings, with the tap-to-DAC cycles taken from the loop log."""
    log = pa_model.LoopLog.read(run.folder / "rflog.txt")
    times = pa_model_times(run.folder / "rflog.txt")
    _, u_words, _ = capture(result, step)
    beats = pa_model.words_to_beats(u_words)
    label = f"pre{step}" if run.steps[step].get("abort") else f"done{step}"
    tap_cycle = times.get(registers(result, label)["CAP_TIME_LO"])
    assert tap_cycle is not None, "no cycle of the loop log has the capture time"
    rows = np.nonzero((log.pa_in == beats[0]) & (log.cycle >= tap_cycle))[0]
    dac_cycle = next(
        (int(log.cycle[row]) for row in rows if np.array_equal(log.pa_in[row:row + 64], beats[:64])), None
    )
    assert dac_cycle is not None, "the captured u never reached the DAC"
    start = [event for event in result.events("eng_start") if int(event.fields[0]) == step][0]
    delay = int(start.fields[1])
    return 2 * (dac_cycle - tap_cycle) + LOOP_SAMPLES + run.rx.delay + run.rx.fraction - 2 * delay


def pa_model_times(path):
    """Low 32 bits of the time count -> cycle, from the loop log."""
    found = {}
    with open(path) as log:
        for line in log:
            words = line.split(maxsplit=2)
            found[int(words[1], 16) & 0xFFFFFFFF] = int(words[0])
    return found


# alignment against the receiver model

# (rx delay, fraction, gain, phase, coarse delays): with 8 cycles from the tap to
# the DAC the delay is 19 + rx delay + fraction - 2 D samples
ALIGN_CASES = {
    "ends_low": (1, 0.0, 0.85, 0.4, [26, 10]),
    "ends_high": (12, 0.0, 1.5, -2.2, [0, 19]),
    "ends_fraction": (0, 0.7, 1.2, 1.7, [26, 0]),
    "ends_high_fraction": (12, 0.4, 0.3, -1.0, [0, 7]),
    "fraction": (7, 0.3, 0.5, 2.9, [9, 21]),
    "near_half": (30, 0.45, 1.1, -0.7, [30, 10]),
    "late": (3, 0.85, 0.3, 1.2, [2, 27]),
    "past_half": (20, 0.62, 0.7, 0.0, [12, 34]),
}


def noise_rms(gain):
    return STIM_RMS * abs(gain) * 10 ** (-NOISE_SNR_DB / 20)


RUNS = {}


def align_run(sim, build, case):
    """One run per case and build, shared by the tests of this file."""
    if (build, case) not in RUNS:
        rx_delay, fraction, gain, phase, delays = ALIGN_CASES[case]
        rx = pa_model.RxParams(delay=rx_delay, fraction=fraction, gain=gain + 0j, phase=phase,
                               noise_rms=noise_rms(gain))
        ant = sim.params["NUM_ANT"] - 1
        steps = [{"delay": d, "abort": "path", "at": ALIGN_WAIT, "dump": True} for d in delays]
        run = EngRun(sim.folder / "files", build, ant, rx, steps=steps, loop_log=True)
        result = run.run(sim)
        assert result.passed, result.summary()
        RUNS[build, case] = run, result
    return RUNS[build, case]


DELAY_TOL = 0.004
HALF_TOL = 0.004
GAIN_TOL = 0.001
PHASE_TOL = 0.05
ERR_MARGIN_DB = 0.5
FLOOR_DB = -65.0


def noise_gain(tau):
    """Power gain of the exact Lagrange weights on white noise at the fraction of tau."""
    t = tau - np.floor(tau)
    weights = [-t * (t - 1) * (t - 2) / 6, (t + 1) * (t - 1) * (t - 2) / 2, -(t + 1) * t * (t - 2) / 2,
               (t + 1) * t * (t - 1) / 6]
    return float(np.sum(np.square(weights)))


def err_limits(run, result, step, tau, truth):
    """ALIGN_ERR bounds in dB from the noise-to-signal ratio of y against the true delay and gain."""
    _, u_words, y_words = capture(result, step)
    nsr = adapt.noise_to_signal(ofdm.words_to_complex(u_words), ofdm.words_to_complex(y_words), tau, truth)
    ng_db = 10 * np.log10(nsr * noise_gain(tau))
    return ng_db - ERR_MARGIN_DB, 10 * np.log10(10 ** (ng_db / 10) + 10 ** (FLOOR_DB / 10)) + ERR_MARGIN_DB


@pytest.mark.parametrize("case", list(ALIGN_CASES))
def test_align_receiver(sim, hdfe_build, case):
    """Lag, fraction, gain and z against the receiver model, and bit for bit against the models."""
    run, result = align_run(sim, hdfe_build, case)
    truth = run.rx.gain * np.exp(1j * run.rx.phase)
    problems = []
    for step in range(len(run.steps)):
        found, wrong = check_align(run, result, step, f"pre{step}")
        problems += [f"step {step}: {text}" for text in wrong]
        tau = true_delay(run, result, step)
        lag, estimate = found.lag, found.delay()
        print(f"{hdfe_build} {case} step {step}: true delay {tau:.3f}, lag {lag}, estimate {estimate:.4f}, "
              f"gain {abs(found.gain()):.5f} at {np.degrees(np.angle(found.gain())):.3f} deg")
        if not align.D_LOW <= round(tau * 65536) <= align.D_HIGH:
            problems.append(f"step {step}: true delay {tau} is outside the searched range")
            continue
        if abs(tau - np.floor(tau) - 0.5) > HALF_TOL and lag != int(np.floor(tau + 0.5)):
            problems.append(f"step {step}: lag {lag}, true delay {tau:.3f}")
        if abs(estimate - tau) > DELAY_TOL:
            problems.append(f"step {step}: delay {estimate:.4f}, true {tau:.3f}")
        if abs(abs(found.gain()) / abs(truth) - 1) > GAIN_TOL:
            problems.append(f"step {step}: gain magnitude {abs(found.gain()):.5f}, true {abs(truth):.5f}")
        turn = np.degrees(np.angle(found.gain() / truth))
        if abs(turn) > PHASE_TOL:
            problems.append(f"step {step}: gain phase off by {turn:.3f} degrees")
        low, high = err_limits(run, result, step, tau, truth)
        z = (found.z[0] + 1j * found.z[1]) / 32768
        u = (found.u[0] + 1j * found.u[1]) / 32768
        ratio = 10 * np.log10(np.mean(np.abs(z - u) ** 2) / np.mean(np.abs(u) ** 2))
        if not low <= ratio <= high:
            problems.append(f"step {step}: z against u at {ratio:.2f} dB, bounds {low:.2f} to {high:.2f}")
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("case", list(ALIGN_CASES))
def test_align_err(sim, hdfe_build, case):
    """ALIGN_ERR within the bounds of the accuracy table against the true delay and gain."""
    run, result = align_run(sim, hdfe_build, case)
    truth = run.rx.gain * np.exp(1j * run.rx.phase)
    problems = []
    for step in range(len(run.steps)):
        tau = true_delay(run, result, step)
        low, high = err_limits(run, result, step, tau, truth)
        seen = 10 * np.log10(max(fp32(registers(result, f"pre{step}")["ALIGN_ERR"]), 1e-30))
        print(f"{hdfe_build} {case} step {step}: ALIGN_ERR {seen:.2f} dB, bounds {low:.2f} to {high:.2f} dB")
        if not low <= seen <= high:
            problems.append(f"step {step}: ALIGN_ERR {seen:.2f} dB, bounds {low:.2f} to {high:.2f} dB")
    assert not problems, "\n".join(problems)
