import argparse
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np
from scipy import signal as sps

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import hdfe_model as hm  # noqa: E402
import hdfe_model_accum as accum  # noqa: E402
import hdfe_model_align as align  # noqa: E402
import hdfe_model_regs as regs  # noqa: E402
import ofdm  # noqa: E402
import pa_model  # noqa: E402

CAP_SAMPLES = 16384
STREAM_OFFSET = 64
STREAM_SAMPLES = CAP_SAMPLES - 2 * STREAM_OFFSET
WINDOW = 8
LAG_LOW = -32
LAG_HIGH = 31
LUT_ONE = 1 << 14
FULL_SCALE = 32768

# channel filter of the closed-loop stimulus: the plain OFDM symbols leak
# about -42 dBc into the adjacent channel at their edges, above the target
CHANNEL_TAPS = 1023
CHANNEL_CUTOFF = 50.0e6
CHANNEL_BETA = 8.0
STIM_RMS = 0.2

# damping 0.5 (ADAPT_MU 0x4000) and rollback on a 6 dB rise of the error power
MU = 0.5
MARGIN = 4.0

# LUT index scale 1.5 (14 fraction bits), so entry 63 is at |x| = 0.656
INDEX_SCALE = 0x6000


# coefficient tables


@dataclass
class CoefTable:
    """Delays (m, e) per LUT and (LUT, power) per coefficient."""

    delays: list
    coefs: list

    @property
    def num_lut(self):
        return len(self.delays)

    @property
    def num_coef(self):
        return len(self.coefs)

    def map_words(self):
        """COEF_MAP0 to COEF_MAP15, coefficient 4 w + i in byte i of word w."""
        words = [0] * 16
        for index, (table, power) in enumerate(self.coefs):
            words[index // 4] |= ((table & 0xF) | ((power & 7) << 4)) << (8 * (index % 4))
        return words

    def delay_words(self):
        words = regs.dpd_delays(self.delays)
        if self.num_lut <= 8:
            words[2] = 0
        return words

    def group(self, scale=INDEX_SCALE):
        delay0, delay1, delay2 = self.delay_words()
        return regs.make_group(
            out_ctrl=0, dpd_ctrl=regs.dpd_ctrl(False, scale), dpd_delay0=delay0, dpd_delay1=delay1, dpd_delay2=delay2
        )


def _table(spec):
    delays = [pair for pair, _ in spec]
    coefs = [(table, power) for table, (_, powers) in enumerate(spec) for power in powers]
    return CoefTable(delays, coefs)


# centre tap 4 is x(n), tap 5 is x(n - 1) and tap 3 is x(n + 1)
TABLES = {
    "large": _table(
        [
            ((4, 4), range(0, 7)),
            ((5, 5), range(0, 5)),
            ((6, 6), range(0, 4)),
            ((7, 7), range(0, 3)),
            ((3, 3), range(0, 3)),
            ((4, 5), range(1, 4)),
            ((5, 6), range(1, 4)),
            ((6, 7), range(1, 3)),
            ((5, 4), range(1, 4)),
            ((6, 5), range(1, 4)),
            ((7, 6), range(1, 3)),
            ((4, 3), range(1, 3)),
        ]
    ),
    "small": _table(
        [
            ((4, 4), range(0, 7)),
            ((5, 5), range(0, 4)),
            ((6, 6), range(0, 3)),
            ((3, 3), range(0, 2)),
            ((4, 5), range(1, 3)),
            ((5, 4), range(1, 3)),
            ((5, 6), range(1, 3)),
            ((6, 5), range(1, 3)),
        ]
    ),
}


# stimulus


def stimulus(symbols=6, seed=ofdm.DEFAULT_SEED, rms=STIM_RMS):
    """Channel-filtered carrier at 368.64 Msps as sample words, and its tuser."""
    carrier = ofdm.OfdmSignal(symbols, seed=seed)
    taps = sps.firwin(CHANNEL_TAPS, CHANNEL_CUTOFF, window=("kaiser", CHANNEL_BETA), fs=ofdm.SAMPLE_RATE)
    filtered = sps.oaconvolve(carrier.samples, taps, mode="same")
    filtered *= rms / np.sqrt(np.mean(np.abs(filtered) ** 2))
    return ofdm.complex_to_words(filtered), carrier.tuser


def actuator_input(words):
    """x at 737.28 Msps with CFR off and the default clip ceiling."""
    i_part, q_part = hm.split_words(words)
    i_part, q_part = hm.HalfbandInterp().run(i_part, q_part)
    schedule = hm.Schedule(len(words), regs.DEFAULT_GROUP, 0, [])
    return hm.PolarClip().run(i_part, q_part, schedule)


def actuate(x_part, luts, table, scale=INDEX_SCALE, bank=0):
    """Bit-exact actuator output u for LUT contents luts[k] = (I, Q) of one bank."""
    num_lut = table.num_lut
    banks = []
    for entries_i, entries_q in luts:
        both_i = np.zeros((2, hm.LUT_ENTRIES), np.int64)
        both_q = np.zeros((2, hm.LUT_ENTRIES), np.int64)
        both_i[bank] = entries_i
        both_q[bank] = entries_q
        banks.append([both_i, both_q])
    schedule = hm.Schedule(len(x_part[0]) // 2, table.group(scale), bank, [])
    actuator = hm.DpdActuator(num_lut)
    u_part = actuator.run(x_part[0], x_part[1], schedule, banks)
    return u_part, actuator.saturated


def identity_luts(num_lut):
    luts = [(np.zeros(hm.LUT_ENTRIES, np.int64), np.zeros(hm.LUT_ENTRIES, np.int64)) for _ in range(num_lut)]
    luts[0][0][:] = LUT_ONE
    return luts


def lut_words(luts):
    return [[int(word) for word in hm.join_words(entries_i, entries_q)] for entries_i, entries_q in luts]


# alignment in float64


def fractional_shift(values, shift):
    """values(n + shift) for |shift| < 1, cubic Lagrange on n - 1 to n + 2."""
    delay = 1.0 - shift
    taps = np.ones(4)
    for tap in range(4):
        for other in range(4):
            if other != tap:
                taps[tap] *= (delay - other) / (tap - other)
    padded = np.concatenate([np.zeros(2, complex), values, np.zeros(3, complex)])
    count = len(values)
    out = np.zeros(count, complex)
    for tap in range(4):
        out += taps[tap] * padded[3 - tap:3 - tap + count]
    return out


def delayed(values, delay, half=64):
    """values(n - delay) by a Kaiser-windowed sinc of 2 half taps, zero outside."""
    whole = int(np.floor(delay))
    fraction = delay - whole
    offsets = np.arange(-half + 1, half + 1)
    position = (offsets - fraction) / half
    taps = np.sinc(offsets - fraction) * np.i0(8.0 * np.sqrt(np.clip(1 - position**2, 0, None))) / np.i0(8.0)
    out = np.convolve(np.asarray(values, complex), taps)
    # out[n + half - 1] is sum over k of taps[k] values(n - offsets[k]), centred on n - fraction
    out = out[half - 1:half - 1 + len(values)]
    result = np.zeros(len(values), complex)
    if whole >= 0:
        result[whole:] = out[:len(values) - whole]
    else:
        result[:whole] = out[-whole:]
    return result


def noise_to_signal(u, y, delay, gain, first=STREAM_OFFSET, stop=STREAM_OFFSET + STREAM_SAMPLES):
    """Power of y less gain u(n - delay), against the power of gain u(n - delay)."""
    ideal = gain * delayed(u, delay)[first:stop]
    return float(np.mean(np.abs(np.asarray(y)[first:stop] - ideal) ** 2) / np.mean(np.abs(ideal) ** 2))


@dataclass
class Alignment:
    lag: int
    fraction: float
    gain: complex
    error: float
    peak: float
    z: np.ndarray


def align_float(u, y, low=LAG_LOW, high=LAG_HIGH):
    """y delayed by lag + fraction against u, and z = gain y(n + lag + fraction) fitted to u.

    u and y are whole captures as complex samples of full scale one. The
    result z covers the stream samples.
    """
    u = np.asarray(u, complex)
    y = np.asarray(y, complex)
    first = STREAM_OFFSET
    stop = first + STREAM_SAMPLES
    target = u[first:stop]
    lags = np.arange(low, high + 1)
    score = np.array([np.abs(np.vdot(target, y[first + lag:stop + lag])) for lag in lags])
    best = int(np.argmax(score))
    lag = int(lags[best])
    fraction = 0.0
    if 0 < best < len(lags) - 1:
        left, middle, right = score[best - 1], score[best], score[best + 1]
        bend = left - 2.0 * middle + right
        if bend < 0:
            fraction = float(np.clip(0.5 * (left - right) / bend, -0.5, 0.5))
    shifted = fractional_shift(y, fraction)[first + lag:stop + lag]
    gain = np.vdot(shifted, target) / np.vdot(shifted, shifted).real
    z = gain * shifted
    error = float(np.mean(np.abs(z - target) ** 2))
    return Alignment(lag, fraction, complex(gain), error, float(np.max(np.abs(z) ** 2)), z)


# normal equations in float64


def basis(z, table):
    """Rows t = 7 to the end of the stream, one column per coefficient."""
    z = np.asarray(z, complex)
    count = len(z) - (WINDOW - 1)
    window = [z[WINDOW - 1 - tap:WINDOW - 1 - tap + count] for tap in range(WINDOW)]
    columns = []
    for lut, power in table.coefs:
        signal, envelope = table.delays[lut]
        columns.append(window[signal] * np.abs(window[envelope]) ** power)
    return np.stack(columns, axis=1)


def target(u_stream):
    u_stream = np.asarray(u_stream, complex)
    return u_stream[WINDOW - 1 - hm.DPD_CENTRE:len(u_stream) - hm.DPD_CENTRE]


def gram(z, u_stream, table):
    """G, b, sum of |u|^2 and the number of terms, as the matrix memory holds them."""
    phi = basis(z, table)
    goal = target(u_stream)
    return phi.conj().T @ phi, phi.conj().T @ goal, float(np.sum(np.abs(goal) ** 2)), len(goal)


def solve(z, u_stream, table):
    return np.linalg.lstsq(basis(z, table), target(u_stream), rcond=None)[0]


def matrix_system(values, num_coef):
    """Hermitian G and b from matrix memory entries as complex values."""
    gram = np.zeros((num_coef, num_coef), complex)
    for j in range(num_coef):
        for i in range(j + 1):
            gram[i, j] = values[j * (j + 1) // 2 + i]
            gram[j, i] = np.conj(gram[i, j])
    first = num_coef * (num_coef + 1) // 2
    return gram, values[first:first + num_coef]


def residual_rise(z, u_stream, values, table):
    """dB by which the solution of the matrix entries misses the float64 least-squares residual."""
    gram, cross = matrix_system(values, table.num_coef)
    phi = basis(z, table)
    goal = target(u_stream)
    best = np.linalg.lstsq(phi, goal, rcond=None)[0]
    found = np.linalg.solve(gram, cross)
    return 10 * np.log10(np.sum(np.abs(phi @ found - goal) ** 2) / np.sum(np.abs(phi @ best - goal) ** 2))


# LUT builder


def entry_magnitudes(scale=INDEX_SCALE):
    """Envelope at each LUT entry, full scale one."""
    return np.arange(hm.LUT_ENTRIES) * LUT_ONE / (hm.LUT_ENTRIES * scale)


def build_luts(coefs, table, scale=INDEX_SCALE):
    """Polynomial of every LUT at its entry magnitudes, complex float."""
    radius = entry_magnitudes(scale)
    built = np.zeros((table.num_lut, hm.LUT_ENTRIES), complex)
    for value, (lut, power) in zip(coefs, table.coefs):
        built[lut] += value * radius**power
    return built


def to_format(values):
    """Round half up and saturate to 16 bits with 14 fraction bits; count saturations."""
    raw_i = np.floor(np.real(values) * LUT_ONE + 0.5)
    raw_q = np.floor(np.imag(values) * LUT_ONE + 0.5)
    entries_i = np.clip(raw_i, -32768, 32767).astype(np.int64)
    entries_q = np.clip(raw_q, -32768, 32767).astype(np.int64)
    saturated = int(np.sum((entries_i != raw_i) | (entries_q != raw_q)))
    return entries_i, entries_q, saturated


def damp(live, built, mu):
    """live + mu (built - live) per LUT, in the LUT format."""
    luts = []
    saturated = 0
    for (entries_i, entries_q), values in zip(live, built):
        current = (entries_i + 1j * entries_q) / LUT_ONE
        new_i, new_q, count = to_format(current + mu * (values - current))
        luts.append((new_i, new_q))
        saturated += count
    return luts, saturated


# closed loop


@dataclass
class Iteration:
    number: int
    aclr: float
    error: float
    lag: int
    fraction: float
    gain: complex
    dpd_sat: int
    lut_sat: int
    action: str


@dataclass
class AdaptLoop:
    """Closed loop of actuator, PA, receiver, alignment, solve and LUT build."""

    build: str = "large"
    mu: float = MU
    margin: float = MARGIN
    scale: int = INDEX_SCALE
    symbols: int = 6
    capture_at: int = 40000
    rx_delay: int = 7
    exact: bool = False
    seed: int = ofdm.DEFAULT_SEED
    rms: float = STIM_RMS
    log: list = field(default_factory=list)
    captures: dict = field(default_factory=dict)

    def __post_init__(self):
        self.table = TABLES[self.build]
        self.words, self.tuser = stimulus(self.symbols, seed=self.seed, rms=self.rms)
        self.x_part = actuator_input(self.words)
        self.loop = pa_model.default_loop(self.rx_delay)

    def transmit(self, luts):
        u_part, saturated = actuate(self.x_part, luts, self.table, self.scale)
        u = (u_part[0] + 1j * u_part[1]) / FULL_SCALE
        pa_out = pa_model.pa_run(self.loop.pa, u, self.loop.seed, 0)
        y_words = pa_model.rx_run(self.loop.rx, pa_out, self.loop.seed)
        y = ofdm.words_to_complex(y_words)
        return u, y, pa_out, saturated

    def capture(self, u, y, number):
        start = self.capture_at + number * 2 * CAP_SAMPLES
        start %= len(u) - 2 * CAP_SAMPLES
        x = (self.x_part[0] + 1j * self.x_part[1]) / FULL_SCALE
        window = slice(start, start + CAP_SAMPLES)
        return x[window], u[window], y[window]

    def solve_exact(self, x_cap, u_cap, y_cap):
        """Coefficients from the bit-exact alignment and accumulator, solved in float64."""
        words = [ofdm.complex_to_words(values) for values in (x_cap, u_cap, y_cap)]
        found = align.align(*words)
        result = accum.accumulate(found.z, found.u, found.z_peak, self.table.map_words(), self.table.delay_words(),
                                  self.build)
        gram, cross = matrix_system(result.solver_entries(), self.table.num_coef)
        return np.linalg.solve(gram, cross)

    def run(self, iterations=5):
        live = identity_luts(self.table.num_lut)
        previous = None
        last_error = None
        self.log = []
        for number in range(iterations + 1):
            u, y, pa_out, dpd_sat = self.transmit(live)
            aclr = pa_model.aclr_db(pa_out)
            x_cap, u_cap, y_cap = self.capture(u, y, number)
            self.captures[number] = x_cap, u_cap, y_cap
            found = align_float(u_cap, y_cap)
            x_stream = x_cap[STREAM_OFFSET:STREAM_OFFSET + STREAM_SAMPLES]
            error = float(np.mean(np.abs(found.z - x_stream) ** 2) / np.mean(np.abs(x_stream) ** 2))
            action = "end"
            if number < iterations:
                if last_error is not None and error > self.margin * last_error and previous is not None:
                    live, previous, action = previous, None, "rollback"
                else:
                    u_stream = u_cap[STREAM_OFFSET:STREAM_OFFSET + STREAM_SAMPLES]
                    if self.exact:
                        coefs = self.solve_exact(x_cap, u_cap, y_cap)
                    else:
                        coefs = solve(found.z, u_stream, self.table)
                    built = build_luts(coefs, self.table, self.scale)
                    previous = live
                    live, lut_sat = damp(live, built, self.mu)
                    action = "update"
                    last_error = error
            self.log.append(
                Iteration(number, aclr, error, found.lag, found.fraction, found.gain, dpd_sat,
                          lut_sat if action == "update" else 0, action)
            )
        self.luts = live
        return self.log


def main():
    parser = argparse.ArgumentParser(description="floating-point closed loop of the adaptation engine")
    parser.add_argument("--build", default="large", choices=sorted(TABLES))
    parser.add_argument("--iterations", type=int, default=5)
    parser.add_argument("--mu", type=float, default=MU)
    parser.add_argument("--exact", action="store_true", help="solve from the bit-exact alignment and accumulator")
    args = parser.parse_args()

    loop = AdaptLoop(args.build, mu=args.mu, exact=args.exact)
    table = loop.table
    print(f"build {args.build}: {table.num_lut} LUTs, {table.num_coef} coefficients, index scale 0x{loop.scale:04x}")
    print(f"ADAPT_MU 0x{round(loop.mu * 32768):04x}, rollback margin {loop.margin}")
    print("DPD_DELAY " + " ".join(f"0x{word:08x}" for word in table.delay_words()))
    print("COEF_MAP " + " ".join(f"0x{word:08x}" for word in table.map_words()[:(table.num_coef + 3) // 4]))
    print("iteration  ACLR dBc  error dB  lag  fraction  DPD_SAT  LUT sat  action")
    for item in loop.run(args.iterations):
        print(
            f"{item.number:9d}  {item.aclr:8.2f}  {10 * np.log10(item.error):8.2f}  {item.lag:3d}  "
            f"{item.fraction:8.3f}  {item.dpd_sat:7d}  {item.lut_sat:7d}  {item.action}"
        )


if __name__ == "__main__":
    main()
