import argparse
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np
from scipy import signal as sps

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import hdfe_model as hm  # noqa: E402
import ofdm  # noqa: E402

DAC_RATE = 2 * ofdm.SAMPLE_RATE
CHANNEL_WIDTH = 100e6
OCCUPIED_WIDTH = ofdm.ACTIVE_SUBCARRIERS * ofdm.SUBCARRIER_SPACING
FULL_SCALE = 32768

LAGS = 4
ORDERS = 7
LAGGING = range(0, LAGS - 1)
LEADING = range(1, LAGS)

RX_STREAM = 8
TARGET_ACLR = -32.0
NOISE_DB = -60.0
TUNED_SCALE = 1.448
TUNING_SYMBOLS = 6

MASK32 = np.uint64(0xFFFFFFFF)


# coefficients


def base_shape():
    """Order and memory profile of the PA before the nonlinearity scale."""
    order_gain = [1.0, 0.05 + 0.02j, -0.55 + 0.18j, 0.08 - 0.03j, 0.32 - 0.10j, -0.04 + 0.02j, -0.06 + 0.02j]
    memory = [1.0, 0.18 * np.exp(-0.7j), 0.07 * np.exp(-1.6j), 0.025 * np.exp(-2.4j)]
    return order_gain, memory


@dataclass
class PaParams:
    main: np.ndarray = field(default_factory=lambda: np.zeros((ORDERS, LAGS), complex))
    lagging: np.ndarray = field(default_factory=lambda: np.zeros((ORDERS, LAGS), complex))
    leading: np.ndarray = field(default_factory=lambda: np.zeros((ORDERS, LAGS), complex))
    noise_rms: float = 0.0


def pa_params(scale=TUNED_SCALE, noise_rms=0.0):
    """GMP coefficients, every order k >= 1 multiplied by scale ** k."""
    order_gain, memory = base_shape()
    params = PaParams(noise_rms=noise_rms)
    params.main[0, :] = [1.0, 0.04 * np.exp(0.5j), -0.015 * np.exp(0.2j), 0.006]
    for order in range(1, ORDERS):
        weight = scale**order
        for lag in range(LAGS):
            params.main[order, lag] = weight * order_gain[order] * memory[lag]
        for lag in LAGGING:
            params.lagging[order, lag] = 0.12 * weight * order_gain[order] * memory[lag] * np.exp(0.4j)
        for lag in LEADING:
            params.leading[order, lag] = 0.08 * weight * order_gain[order] * memory[lag - 1] * np.exp(-0.9j)
    return params


@dataclass
class RxParams:
    delay: int = 7
    fraction: float = 0.3
    gain: complex = 0.85 + 0.0j
    phase: float = 0.4
    noise_rms: float = 1.0e-4

    def taps(self):
        """Cubic Lagrange interpolator for a delay of 1 + fraction samples."""
        delay = 1.0 + self.fraction
        taps = np.ones(4)
        for tap in range(4):
            for other in range(4):
                if other != tap:
                    taps[tap] *= (delay - other) / (tap - other)
        return taps


# noise shared with the testbench: a hash of the sample index, so any
# stretch of the stream can be rebuilt without replaying the others


def mix32(values):
    value = np.asarray(values, dtype=np.uint64) & MASK32
    value ^= value >> np.uint64(16)
    value = (value * np.uint64(0x85EBCA6B)) & MASK32
    value ^= value >> np.uint64(13)
    value = (value * np.uint64(0xC2B2AE35)) & MASK32
    value ^= value >> np.uint64(16)
    return value


def hash32(seed, stream, index):
    index = np.asarray(index, dtype=np.uint64)
    base = (np.uint64(seed) * np.uint64(0xC2B2AE3D) + np.uint64(stream) * np.uint64(0x85EBCA77)) & MASK32
    return mix32((index * np.uint64(0x9E3779B1) + base) & MASK32)


def gaussian(seed, stream, index, rms):
    """Complex noise of total rms for samples index (Box-Muller)."""
    index = np.asarray(index, dtype=np.uint64)
    first = (hash32(seed, stream, 2 * index).astype(np.float64) + 0.5) / 4294967296.0
    second = (hash32(seed, stream, 2 * index + 1).astype(np.float64) + 0.5) / 4294967296.0
    radius = np.sqrt(-2.0 * np.log(first)) * (rms / np.sqrt(2.0))
    angle = 2.0 * np.pi * second
    return radius * np.cos(angle) + 1j * radius * np.sin(angle)


# models


def pa_run(params, samples, seed=1, stream=0, first_index=0):
    """PA output for samples, zero history before the first."""
    samples = np.asarray(samples, dtype=complex)
    count = len(samples)
    padded = np.concatenate([np.zeros(LAGS, complex), samples])
    envelope = np.abs(padded)

    def delayed(values, lag):
        return values[LAGS - lag:LAGS - lag + count]

    out = np.zeros(count, complex)
    for order in range(ORDERS):
        for lag in range(LAGS):
            base = delayed(padded, lag)
            out += params.main[order, lag] * base * delayed(envelope, lag) ** order
            if order == 0:
                continue
            if lag in LAGGING:
                out += params.lagging[order, lag] * base * delayed(envelope, lag + 1) ** order
            if lag in LEADING:
                out += params.leading[order, lag] * base * delayed(envelope, lag - 1) ** order
    if params.noise_rms > 0:
        out += gaussian(seed, stream, first_index + np.arange(count), params.noise_rms)
    return out


def rx_run(params, pa_out, seed=1, first_index=0):
    """Receiver samples, 16-bit words, for the PA stream pa_out."""
    pa_out = np.asarray(pa_out, dtype=complex)
    count = len(pa_out)
    history = params.delay + 4
    padded = np.concatenate([np.zeros(history, complex), pa_out])
    taps = params.taps()
    filtered = np.zeros(count, complex)
    for tap in range(4):
        start = history - params.delay - tap
        filtered += taps[tap] * padded[start:start + count]
    rotation = params.gain * (np.cos(params.phase) + 1j * np.sin(params.phase))
    received = rotation * filtered
    if params.noise_rms > 0:
        received += gaussian(seed, RX_STREAM, first_index + np.arange(count), params.noise_rms)
    return quantize(received)


def quantize(values):
    i_part = np.clip(np.floor(np.real(values) * FULL_SCALE + 0.5), -FULL_SCALE, FULL_SCALE - 1)
    q_part = np.clip(np.floor(np.imag(values) * FULL_SCALE + 0.5), -FULL_SCALE, FULL_SCALE - 1)
    return hm.join_words(i_part.astype(np.int64), q_part.astype(np.int64))


# parameter file read by the testbench


@dataclass
class LoopParams:
    pa: PaParams
    rx: RxParams
    seed: int = 1

    def write(self, path):
        def text(value):
            return repr(float(value))

        lines = [f"seed {self.seed}"]
        for name, table in (("main", self.pa.main), ("lagging", self.pa.lagging), ("leading", self.pa.leading)):
            for order in range(ORDERS):
                for lag in range(LAGS):
                    value = table[order, lag]
                    if value != 0:
                        lines.append(f"{name} {order} {lag} {text(value.real)} {text(value.imag)}")
        lines.append(f"pa_noise {text(self.pa.noise_rms)}")
        lines.append(f"rx_delay {self.rx.delay}")
        for tap, value in enumerate(self.rx.taps()):
            lines.append(f"rx_tap {tap} {text(value)}")
        lines.append(f"rx_gain {text(self.rx.gain.real)} {text(self.rx.gain.imag)}")
        lines.append(f"rx_phase {text(self.rx.phase)}")
        lines.append(f"rx_noise {text(self.rx.noise_rms)}")
        pathlib.Path(path).write_text("\n".join(lines) + "\n")
        return path


def default_loop(delay=7, seed=1):
    pa = pa_params(noise_rms=output_noise_rms())
    return LoopParams(pa, RxParams(delay=delay), seed)


# replay of the testbench log


@dataclass
class LoopLog:
    cycle: np.ndarray
    select: np.ndarray
    pa_in: np.ndarray
    obs_out: np.ndarray
    taken: np.ndarray

    @classmethod
    def read(cls, path):
        rows = [line.split() for line in pathlib.Path(path).read_text().splitlines() if line.strip()]
        cycle = np.array([int(row[0]) for row in rows], dtype=np.int64)
        select = np.array([int(row[2]) for row in rows], dtype=np.int64)
        pa_in = np.array([int(row[3], 16) for row in rows], dtype=np.uint64)
        obs_out = np.array([int(row[4], 16) for row in rows], dtype=np.uint64)
        taken = np.array([int(row[5]) for row in rows], dtype=bool)
        return cls(cycle, select, pa_in, obs_out, taken)


def beats_to_complex(beats):
    beats = np.asarray(beats, dtype=np.uint64)
    words = np.empty(2 * len(beats), dtype=np.int64)
    words[0::2] = (beats & MASK32).astype(np.int64)
    words[1::2] = (beats >> np.uint64(32)).astype(np.int64)
    i_part, q_part = hm.split_words(words)
    return (i_part + 1j * q_part) / FULL_SCALE


def words_to_beats(words):
    words = np.asarray(words, dtype=np.int64) & 0xFFFFFFFF
    return (words[1::2].astype(np.uint64) << np.uint64(32)) | words[0::2].astype(np.uint64)


def replay_lead(params):
    """Cycles of history that the PA and the receiver need before a replay."""
    return 8 + params.rx.delay // 2


def replay(params, log, first, stop):
    """Beats the twin presents in cycles first + 1 to stop.

    The log must hold one selected antenna from replay_lead cycles before
    first on.
    """
    lead = replay_lead(params)
    where = np.nonzero((log.cycle >= first - lead) & (log.cycle < stop))[0]
    cycles = log.cycle[where]
    samples = beats_to_complex(log.pa_in[where])
    first_index = 2 * int(cycles[0])
    antenna = int(log.select[where[0]])
    pa_out = pa_run(params.pa, samples, params.seed, antenna, first_index)
    words = rx_run(params.rx, pa_out, params.seed, first_index)
    beats = words_to_beats(words)
    keep = cycles >= first
    return cycles[keep] + 1, beats[keep]


# ACLR on the 100 MHz test signal


def dac_signal(symbols=TUNING_SYMBOLS, seed=ofdm.DEFAULT_SEED):
    """Uncorrected DAC stream: CFR and predistortion off, unity trim."""
    carrier = ofdm.OfdmSignal(symbols, seed=seed)
    i_part, q_part = hm.split_words(carrier.words())
    i_part, q_part = hm.HalfbandInterp().run(i_part, q_part)
    return (i_part + 1j * q_part) / FULL_SCALE


def band_power(frequency, density, centre, width):
    inside = np.abs(frequency - centre) <= width / 2
    return float(np.sum(density[inside]))


def aclr_db(samples, rate=DAC_RATE):
    """Worse adjacent channel against the carrier, NR definition, in dBc."""
    frequency, density = sps.welch(
        samples, fs=rate, window="hann", nperseg=8192, noverlap=4096, return_onesided=False, detrend=False
    )
    carrier = band_power(frequency, density, 0.0, OCCUPIED_WIDTH)
    lower = band_power(frequency, density, -CHANNEL_WIDTH, OCCUPIED_WIDTH)
    upper = band_power(frequency, density, CHANNEL_WIDTH, OCCUPIED_WIDTH)
    return 10.0 * np.log10(max(lower, upper) / carrier)


def output_noise_rms(scale=TUNED_SCALE):
    """Noise 60 dB under the PA output power on the test signal."""
    pa_out = pa_run(pa_params(scale), dac_signal(2))
    power = np.mean(np.abs(pa_out) ** 2)
    return float(np.sqrt(power * 10.0 ** (NOISE_DB / 10.0)))


def measure(scale=TUNED_SCALE):
    params = pa_params(scale, output_noise_rms(scale))
    pa_out = pa_run(params, dac_signal())
    return aclr_db(pa_out), aclr_db(dac_signal())


def tune(target=TARGET_ACLR):
    low, high = 0.1, 3.0
    for _ in range(16):
        middle = 0.5 * (low + high)
        if measure(middle)[0] > target:
            high = middle
        else:
            low = middle
    return 0.5 * (low + high)


def main():
    parser = argparse.ArgumentParser(description="PA and observation receiver twin")
    parser.add_argument("--tune", action="store_true", help="search the nonlinearity scale for the target ACLR")
    parser.add_argument("--write", metavar="FILE", help="write the testbench parameter file")
    parser.add_argument("--delay", type=int, default=7, help="receiver integer delay in samples")
    args = parser.parse_args()

    scale = tune() if args.tune else TUNED_SCALE
    pa_aclr, dac_aclr = measure(scale)
    print(f"scale {scale:.4f}")
    print(f"ACLR uncorrected PA output: {pa_aclr:.2f} dBc")
    print(f"ACLR DAC input: {dac_aclr:.2f} dBc")
    if args.write:
        default_loop(args.delay).write(args.write)


if __name__ == "__main__":
    main()
