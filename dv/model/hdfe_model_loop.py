import argparse
import pathlib
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import hdfe_model as hm  # noqa: E402
import hdfe_model_accum as accum  # noqa: E402
import hdfe_model_adapt as adapt  # noqa: E402
import hdfe_model_align as align  # noqa: E402
import ofdm  # noqa: E402
import pa_model  # noqa: E402

FP32_ONE_OVER = {40: np.float32(1.0) / np.float32(40), 24: np.float32(1.0) / np.float32(24)}

# relative error bound of a solve against lstsq, per unit of kappa
SOLVE_ERROR_PER_KAPPA = 1.0e-6


# PA parameter sets


def pa_gmp(linear, order_gain, memory, scale, lagging, leading, gain=1.0, noise_rms=None):
    """GMP of a linear memory, an order profile and a memory profile, every order k >= 1 times scale ** k.

    lagging and leading are (weight, rotation exponent) of the cross terms, and
    gain multiplies the whole PA. Without noise_rms the noise lies 60 dB under
    the output power on the test signal.
    """
    params = pa_model.PaParams()
    params.main[0, :] = linear
    for order in range(1, pa_model.ORDERS):
        weight = scale**order
        for lag in range(pa_model.LAGS):
            params.main[order, lag] = weight * order_gain[order] * memory[lag]
        for lag in pa_model.LAGGING:
            params.lagging[order, lag] = lagging[0] * weight * order_gain[order] * memory[lag] * np.exp(lagging[1])
        for lag in pa_model.LEADING:
            params.leading[order, lag] = leading[0] * weight * order_gain[order] * memory[lag - 1] * np.exp(leading[1])
    if gain != 1.0:
        for table in (params.main, params.lagging, params.leading):
            table *= gain
    if noise_rms is None:
        pa_out = pa_model.pa_run(params, pa_model.dac_signal(2))
        noise_rms = float(np.sqrt(np.mean(np.abs(pa_out) ** 2) * 10.0 ** (pa_model.NOISE_DB / 10.0)))
    params.noise_rms = noise_rms
    return params


def pa_second(scale=1.36, noise_rms=None):
    """Own order profile, memory and AM/PM, for antenna 1."""
    return pa_gmp(
        [1.0, 0.05 * np.exp(-0.3j), -0.02 * np.exp(0.9j), 0.004],
        [1.0, 0.03 - 0.04j, -0.48 - 0.22j, 0.06 + 0.05j, 0.26 + 0.16j, -0.03 - 0.01j, -0.05 - 0.03j],
        [1.0, 0.22 * np.exp(-1.1j), 0.05 * np.exp(-0.4j), 0.03 * np.exp(-2.9j)],
        scale, (0.10, -0.6j), (0.06, 1.2j), noise_rms=noise_rms,
    )


def pa_third(scale=1.16, noise_rms=None):
    """Long memory and a gain of 0.88 at 20 degrees, for antenna 2."""
    return pa_gmp(
        [1.0, 0.07 * np.exp(0.8j), -0.03 * np.exp(-0.5j), 0.01 * np.exp(1.9j)],
        [1.0, -0.04 + 0.03j, -0.50 + 0.26j, 0.02 - 0.07j, 0.30 - 0.18j, 0.02 + 0.03j, -0.07 + 0.04j],
        [1.0, 0.30 * np.exp(-0.9j), 0.11 * np.exp(-2.0j), 0.04 * np.exp(0.7j)],
        scale, (0.14, 0.9j), (0.05, -1.4j), gain=0.88 * np.exp(0.35j), noise_rms=noise_rms,
    )


def pa_fourth(scale=1.38, noise_rms=None):
    """Short memory and a gain of 1.12 at -34 degrees, for antenna 3."""
    return pa_gmp(
        [1.0, 0.02 * np.exp(-0.4j), -0.01 * np.exp(0.6j), 0.003],
        [1.0, 0.02 - 0.05j, -0.60 - 0.08j, 0.10 + 0.04j, 0.36 + 0.06j, -0.05 - 0.02j, -0.06 - 0.01j],
        [1.0, 0.10 * np.exp(-0.3j), 0.03 * np.exp(-1.2j), 0.01 * np.exp(-2.0j)],
        scale, (0.07, -0.2j), (0.09, 0.5j), gain=1.12 * np.exp(-0.6j), noise_rms=noise_rms,
    )


def pa_wrong():
    """A PA far from the default one, switched in to spoil one update."""
    return pa_second(scale=2.2)


# PA of each antenna in the four-antenna loop
ANTENNA_PA = ["default", "second", "third", "fourth"]
PA_NAMES = ANTENNA_PA + ["wrong"]


def pa_set(name):
    if name == "default":
        return pa_model.default_loop().pa
    makers = {"second": pa_second, "third": pa_third, "fourth": pa_fourth, "wrong": pa_wrong}
    if name not in makers:
        raise ValueError(f"unknown PA {name}")
    return makers[name]()


def write_pa(path, pa, seed=1):
    """PA lines only, in the format of the RF loop parameter file."""
    rx = pa_model.RxParams()
    pa_model.LoopParams(pa, rx, seed).write(path)
    keep = [line for line in pathlib.Path(path).read_text().splitlines()
            if line.split()[0] in ("main", "lagging", "leading", "pa_noise")]
    pathlib.Path(path).write_text("\n".join(keep) + "\n")
    return path


# stimulus


def carrier(count, seed=ofdm.DEFAULT_SEED, rms=adapt.STIM_RMS):
    """Channel-filtered 256-QAM carrier of count samples as words."""
    symbols = count // (ofdm.FFT_SIZE + ofdm.CP_NORMAL) + 2
    words, _ = adapt.stimulus(symbols, seed=seed, rms=rms)
    return np.asarray(words[:count])


def tone(count, frequency=7.2e6, amplitude=adapt.STIM_RMS):
    """Constant-envelope complex tone of the carrier's rms."""
    phase = 2.0 * np.pi * frequency / ofdm.SAMPLE_RATE * np.arange(count)
    return ofdm.complex_to_words(amplitude * np.exp(1j * phase))


# solves against numpy.linalg.lstsq


def fp32(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def entries_complex(pairs):
    """Coefficient entries (real bits, imaginary bits) as complex."""
    return np.array([fp32(real) + 1j * fp32(imag) for real, imag in pairs])


def matrix_complex(pairs, num_coef):
    """Matrix entries (bits 31:0, bits 63:32) as complex values after the solver's rounding to FP32."""
    return accum.solver_entries(pairs, num_coef)


def load_of(gram, delta_bits):
    """mu in float64 from the FP32 matrix image, as the solver forms it."""
    count = gram.shape[0]
    trace = float(np.sum(np.real(np.diag(gram))))
    return trace * float(FP32_ONE_OVER[count]) * fp32(delta_bits)


def reference_solve(phi, goal, mu):
    """lstsq of the basis stacked over sqrt(mu) I against u stacked over zeros."""
    count = phi.shape[1]
    stacked = np.vstack([phi, np.sqrt(mu) * np.eye(count)])
    rhs = np.concatenate([goal, np.zeros(count, complex)])
    return np.linalg.lstsq(stacked, rhs, rcond=None)[0]


def kappa(gram, mu):
    scale = 1.0 / np.sqrt(np.real(np.diag(gram)))
    loaded = (gram + mu * np.eye(gram.shape[0])) * np.outer(scale, scale)
    return float(np.linalg.cond(loaded))


def scaled_pivots(gram):
    """Pivots of the Jacobi-scaled Cholesky factor, the condition check's figures."""
    scale = 1.0 / np.sqrt(np.real(np.diag(gram)))
    scaled = gram * np.outer(scale, scale)
    count = gram.shape[0]
    work = scaled.copy()
    pivots = np.zeros(count)
    for index in range(count):
        pivot = np.real(work[index, index])
        pivots[index] = pivot
        if pivot <= 0:
            pivots[index:] = 0.0
            break
        row = work[index, index:] / np.sqrt(pivot)
        work[index:, index:] -= np.outer(np.conj(row), row)
    return pivots


# solver refusal


REFUSE_FEW = 1
REFUSE_EMPTY = 2
REFUSE_SINGULAR = 3
REFUSE_NONFINITE = 4
SMALLEST_PIVOT = 2.0**-125


def flush32(values):
    """FP32 results with subnormals flushed to zero of the same sign."""
    values = np.asarray(values, np.float32)
    tiny = (values != 0) & (np.abs(values) < np.float32(2.0**-126))
    return np.where(tiny, np.copysign(np.float32(0.0), values), values).astype(np.float32)


def rsqrt32(value):
    """Reciprocal square root of the solver: seed table and two Newton steps, in the unit's order."""
    x = np.asarray(value, dtype=np.float32)
    bits = x.view(np.uint32)
    scale = ((bits >> 23) & 0xFF).astype(np.int64) - 127
    index = ((bits >> 17) & 63).astype(np.int64)
    middle = 1 + (index + 0.5) / 64
    seed = np.where(scale % 2 == 0, 2 / np.sqrt(middle), np.sqrt(2 / middle))
    fraction = np.round(256 * (seed - 1)).astype(np.uint32)
    exponent = (126 - (scale >> 1)).astype(np.uint32)
    y = ((exponent << 23) | (fraction << 15)).astype(np.uint32).view(np.float32)
    half = (bits - np.uint32(1 << 23)).view(np.float32)
    with np.errstate(over="ignore", invalid="ignore"):
        for _ in range(2):
            t = flush32(half * y)
            t = flush32(t * y)
            t = flush32(np.float32(1.5) - t)
            y = flush32(y * t)
    return y


def _factor_rows(work_re, work_im, count, thresholds=None):
    """Right-looking factorization of the upper triangle in place.

    Returns the reason, the index of the failing pivot (count when none
    fails), the pivots, their reciprocal square roots and whether every value
    formed was finite.

    Columns past count - 1 (the cross vector of the solve factorization) are
    updated but never pivoted. thresholds gives the check factorization's tau.
    """
    width = work_re.shape[1]
    recips = np.zeros(count, np.float32)
    pivots = np.zeros(count, np.float32)
    finite = True
    with np.errstate(over="ignore", invalid="ignore"):
        for index in range(count):
            pivot = work_re[index, index]
            pivots[index] = pivot
            if not np.isfinite(pivot):
                return REFUSE_NONFINITE, index, pivots, recips, finite
            if not pivot > 0 or float(pivot) < SMALLEST_PIVOT:
                return (REFUSE_SINGULAR if thresholds is not None else REFUSE_NONFINITE), index, pivots, recips, finite
            if thresholds is not None and not pivot >= thresholds[index]:
                return REFUSE_SINGULAR, index, pivots, recips, finite
            recip = rsqrt32(pivot)
            recips[index] = recip
            row_re = flush32(recip * work_re[index, index:])
            row_im = flush32(recip * work_im[index, index:])
            finite &= bool(np.all(np.isfinite(row_re)) and np.all(np.isfinite(row_im)) and np.isfinite(recip))
            work_re[index, index:] = row_re
            work_im[index, index:] = row_im
            a_re, a_im = row_re[1:count - index], row_im[1:count - index]
            b_re, b_im = row_re[1:], row_im[1:]
            # c - conj(a) b: real a_r b_r + a_i b_i, imaginary a_r b_i - a_i b_r, each rounded
            real = flush32(flush32(np.outer(a_re, b_re)) + flush32(np.outer(a_im, b_im)))
            imag = flush32(flush32(np.outer(a_re, b_im)) - flush32(np.outer(a_im, b_re)))
            block = slice(index + 1, count), slice(index + 1, width)
            upper = np.triu(np.ones(real.shape, bool))
            new_re = np.where(upper, flush32(work_re[block] - real), work_re[block])
            new_im = np.where(upper, flush32(work_im[block] - imag), work_im[block])
            finite &= bool(np.all(np.isfinite(new_re[upper])) and np.all(np.isfinite(new_im[upper])))
            work_re[block] = new_re
            work_im[block] = new_im
    return 0, count, pivots, recips, finite


@dataclass
class SolverOutcome:
    reason: int
    pivot: int = -1
    scaled: float = float("nan")
    coefs: np.ndarray = None


def solver_outcome(entries, num_coef, delta_bits, pivot_bits, min_e_bits, min_n):
    """Refusal reason of the solver for matrix entries (bits 31:0, bits 63:32), 0 when accepted.

    pivot is the index of the failing pivot of the check factorization, and
    scaled the smallest scaled pivot d_i / G[i][i] of the loaded check
    matrix, up to the failing one.
    """
    pairs = accum.solver_pairs(entries[:accum.fp32_entry(num_coef) + 1], num_coef)
    values = np.array(pairs, dtype=np.uint32).view(np.float32)
    values = flush32(values)
    gram_n = num_coef * (num_coef + 1) // 2
    energy, terms = values[gram_n + num_coef]
    if not (np.isfinite(energy) and np.isfinite(terms)):
        return SolverOutcome(REFUSE_NONFINITE)
    if terms < np.float32(min_n):
        return SolverOutcome(REFUSE_FEW)
    min_e = np.uint32(min_e_bits).view(np.float32)
    if energy < min_e:
        return SolverOutcome(REFUSE_EMPTY)
    work_re = np.zeros((num_coef, num_coef + 1), np.float32)
    work_im = np.zeros((num_coef, num_coef + 1), np.float32)
    for j in range(num_coef):
        for i in range(j + 1):
            work_re[i, j], work_im[i, j] = values[j * (j + 1) // 2 + i]
    for i in range(num_coef):
        work_re[i, num_coef], work_im[i, num_coef] = values[gram_n + i]
    diagonal = work_re.diagonal().copy()
    trace = F32(0.0)
    for value in diagonal:
        trace = f_add(trace, value)
    if not np.isfinite(trace):
        return SolverOutcome(REFUSE_NONFINITE)
    if trace < min_e:
        return SolverOutcome(REFUSE_EMPTY)
    pivot = np.uint32(pivot_bits).view(np.float32)
    delta = np.uint32(delta_bits).view(np.float32)
    thresholds = flush32(pivot * diagonal)
    load = f_mul(f_mul(trace, FP32_ONE_OVER[num_coef]), delta)

    # check load eps = ADAPT_PIVOT / 8 on the diagonal, product and sum each rounded once
    check_load = flush32(pivot * np.float32(0.125))
    check_re = work_re[:, :num_coef].copy()
    check_im = work_im[:, :num_coef].copy()
    with np.errstate(over="ignore", invalid="ignore"):
        for i in range(num_coef):
            check_re[i, i] = flush32(check_re[i, i] + flush32(check_load * check_re[i, i]))
            check_im[i, i] = flush32(check_im[i, i] + flush32(check_load * check_im[i, i]))
    reason, index, pivots, _, finite = _factor_rows(check_re, check_im, num_coef, thresholds)
    last = min(index + 1, num_coef)
    with np.errstate(divide="ignore", invalid="ignore"):
        scaled = float(np.min(pivots[:last].astype(float) / diagonal[:last].astype(float)))
    if reason:
        return SolverOutcome(reason, index, scaled)
    for i in range(num_coef):
        work_re[i, i] = f_add(work_re[i, i], load)
    reason, _, _, recips, solved = _factor_rows(work_re, work_im, num_coef)
    if reason:
        return SolverOutcome(reason, -1, scaled)

    # back substitution, c - a b: real a_r b_r - a_i b_i, imaginary a_r b_i + a_i b_r
    y_re = work_re[:, num_coef].copy()
    y_im = work_im[:, num_coef].copy()
    w = np.zeros(num_coef, complex)
    with np.errstate(over="ignore", invalid="ignore"):
        for j in reversed(range(num_coef)):
            w_re = flush32(recips[j] * y_re[j])
            w_im = flush32(recips[j] * y_im[j])
            w[j] = complex(float(w_re), float(w_im))
            a_re, a_im = work_re[:j, j], work_im[:j, j]
            real = flush32(flush32(a_re * w_re) - flush32(a_im * w_im))
            imag = flush32(flush32(a_re * w_im) + flush32(a_im * w_re))
            y_re[:j] = flush32(y_re[:j] - real)
            y_im[:j] = flush32(y_im[:j] - imag)
    if not (finite and solved and np.all(np.isfinite(w))):
        return SolverOutcome(REFUSE_NONFINITE, -1, scaled)
    return SolverOutcome(0, -1, scaled, w)


# bit-exact LUT builder


F32 = np.float32
SMALLEST_NORMAL = 2.0**-126


def _flush(value):
    """One FP32 result with the units' rules: subnormals to signed zero, every NaN the same."""
    value = F32(value)
    if np.isnan(value):
        return F32(np.nan)
    if value != 0 and abs(float(value)) < SMALLEST_NORMAL:
        return F32(np.copysign(0.0, value))
    return value


def f_add(a, b):
    with np.errstate(over="ignore", invalid="ignore"):
        total = _flush(F32(_flush(a)) + F32(_flush(b)))
    # an exact zero sum of operands of opposite sign is +0
    return F32(0.0) if total == 0 and np.signbit(a) != np.signbit(b) else total


def f_mul(a, b):
    with np.errstate(over="ignore", invalid="ignore"):
        return _flush(F32(_flush(a)) * F32(_flush(b)))


def entry_powers(scale):
    """P_j[p] for j = 0 to 63 and p = 0 to 7, FP32."""
    step = F32(256.0 / (scale if scale else 1))
    powers = np.zeros((hm.LUT_ENTRIES, 8), np.float32)
    for entry in range(hm.LUT_ENTRIES):
        radius = f_mul(F32(entry), step)
        powers[entry, 0] = F32(1.0)
        powers[entry, 1] = radius
        for power in range(2, 8):
            powers[entry, power] = f_mul(powers[entry, power - 1], radius)
    return powers


def to_entry(value):
    """V 16384 rounded to the nearest integer, ties to even, clamped; a NaN clamps as a positive value."""
    if np.isnan(value):
        return 32767, True
    scaled = float(f_mul(value, F32(16384.0)))
    if np.isinf(scaled):
        return (32767 if scaled > 0 else -32768), True
    level = int(np.rint(scaled))
    clamped = min(max(level, -32768), 32767)
    return clamped, clamped != level


def build_exact(coef_bits, map_words, live, scale, mu_raw, num_lut):
    """Builder result for the coefficients (real bits, imaginary bits) and the live tables.

    live[k] is (I, Q) of LUT k in the capture's bank. Returns the new tables and
    the saturation count.
    """
    num_coef = len(coef_bits)
    fields = [((map_words[c // 4] >> (8 * (c % 4))) & 0xF, (map_words[c // 4] >> (8 * (c % 4) + 4)) & 7)
              for c in range(num_coef)]
    w_re = [F32(np.array([bits[0]], np.uint32).view(np.float32)[0]) for bits in coef_bits]
    w_im = [F32(np.array([bits[1]], np.uint32).view(np.float32)[0]) for bits in coef_bits]
    powers = entry_powers(scale)
    damping = F32(mu_raw / 32768.0)
    tables = []
    saturated = 0
    for table in range(num_lut):
        new_i = np.zeros(hm.LUT_ENTRIES, np.int64)
        new_q = np.zeros(hm.LUT_ENTRIES, np.int64)
        for entry in range(hm.LUT_ENTRIES):
            b_re = F32(0.0)
            b_im = F32(0.0)
            for coef, (lut, power) in enumerate(fields):
                if lut == table:
                    b_re = f_add(b_re, f_mul(w_re[coef], powers[entry, power]))
                    b_im = f_add(b_im, f_mul(w_im[coef], powers[entry, power]))
            clamped = False
            for part, built, out in ((0, b_re, new_i), (1, b_im, new_q)):
                level = F32(int(live[table][part][entry]) / 16384.0)
                diff = f_add(built, f_mul(F32(-1.0), level))
                value = f_add(level, f_mul(damping, diff))
                out[entry], hit = to_entry(value)
                clamped = clamped or hit
            saturated += int(clamped)
        tables.append((new_i, new_q))
    return tables, saturated


# ACLR at the PA output


def aclr_of_beats(beats, pa, seed=1, stream=0):
    """ACLR of the twin PA's output for DAC beats (two samples a beat)."""
    samples = pa_model.beats_to_complex(beats)
    return pa_model.aclr_db(pa_model.pa_run(pa, samples, seed, stream))


# floating-point closed loop with a PA of choice


def float_loop(build, pa_name, iterations=5, mu=adapt.MU):
    loop = adapt.AdaptLoop(build, mu=mu)
    loop.loop = pa_model.LoopParams(pa_set(pa_name), loop.loop.rx, loop.loop.seed)
    return loop.run(iterations)


# capture matrices of the model loop


@dataclass
class CaptureMatrix:
    build: str
    pa: str
    rms: float
    seed: int
    number: int
    entries: list
    fail: bool

    @property
    def label(self):
        return f"{self.build}_{self.pa}_r{self.rms:g}_s{self.seed}_i{self.number}"


def capture_matrices(build, pa_name, rms, seed, numbers=(0, 4), mu=adapt.MU, stimulus="carrier"):
    """Bit-exact matrix images of the loop's captures at the given iterations.

    The loop runs in floating point from the identity tables, and each capture
    is aligned and accumulated by the bit-exact models with the build's
    coefficient table. A tone stimulus has the carrier's length and rms.
    """
    loop = adapt.AdaptLoop(build, mu=mu, seed=seed, rms=rms)
    if stimulus == "tone":
        loop.words = tone(len(loop.words), amplitude=rms)
        loop.x_part = adapt.actuator_input(loop.words)
    loop.loop = pa_model.LoopParams(pa_set(pa_name), loop.loop.rx, loop.loop.seed)
    loop.run(max(numbers))
    found = []
    for number in numbers:
        words = [ofdm.complex_to_words(values) for values in loop.captures[number]]
        aligned = align.align(*words)
        entries = []
        if not aligned.fail:
            result = accum.accumulate(aligned.z, aligned.u, aligned.z_peak, loop.table.map_words(),
                                      loop.table.delay_words(), build)
            entries = [tuple(pair) for pair in result.entries]
        found.append(CaptureMatrix(build, pa_name, rms, seed, number, entries, aligned.fail))
    return found


# captures of the solver unit test: four levels from back-off to the polar clip, both PA models of
# the small build, the first and the fifth iteration, and a second seed at two levels
SOLVER_CASES = [(pa, rms, 1) for pa in ("default", "second") for rms in (0.05, 0.1, 0.2, 0.3)]
SOLVER_CASES += [(pa, rms, 2) for pa in ("default", "second") for rms in (0.1, 0.3)]
SOLVER_TONES = [("default", 0.1), ("second", 0.3)]


def solver_case_path(build):
    return pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / f"solver_captures_{build}.npz"


def write_solver_cases(build, path=None):
    """Matrix images of SOLVER_CASES and SOLVER_TONES, the used entries as (bits 31:0, bits 63:32) pairs."""
    num_coef = adapt.TABLES[build].num_coef
    used = num_coef * (num_coef + 1) // 2 + num_coef + 1
    found = []
    for pa_name, rms, seed in SOLVER_CASES:
        found += capture_matrices(build, pa_name, rms, seed)
    for pa_name, rms in SOLVER_TONES:
        found += capture_matrices(build, pa_name, rms, 1, numbers=(0,), stimulus="tone")
    if any(item.fail for item in found):
        raise RuntimeError("a capture of the solver cases cannot be aligned")
    path = path or solver_case_path(build)
    np.savez_compressed(
        path,
        entries=np.array([item.entries[:used] for item in found], np.uint32),
        pa=np.array([item.pa for item in found]),
        rms=np.array([item.rms for item in found]),
        seed=np.array([item.seed for item in found]),
        number=np.array([item.number for item in found]),
        tone=np.array([index >= 2 * len(SOLVER_CASES) for index in range(len(found))]),
    )
    return path


def read_solver_cases(build, path=None):
    """(CaptureMatrix, is a tone) pairs of the stored solver cases."""
    data = np.load(path or solver_case_path(build))
    cases = []
    for index in range(len(data["entries"])):
        entries = [tuple(int(part) for part in pair) for pair in data["entries"][index]]
        entries += [(0, 0)] * (1024 - len(entries))
        cases.append((CaptureMatrix(build, str(data["pa"][index]), float(data["rms"][index]),
                                    int(data["seed"][index]), int(data["number"][index]), entries, False),
                      bool(data["tone"][index])))
    return cases


def main():
    parser = argparse.ArgumentParser(description="floating-point closed loop per PA set")
    parser.add_argument("--build", default="small", choices=sorted(adapt.TABLES))
    parser.add_argument("--pa", default="second", choices=PA_NAMES)
    parser.add_argument("--iterations", type=int, default=5)
    parser.add_argument("--uncorrected", action="store_true", help="ACLR of each PA set without correction")
    parser.add_argument("--solver-cases", action="store_true",
                        help="write the capture matrices of the solver unit test for the build")
    args = parser.parse_args()
    if args.solver_cases:
        print(write_solver_cases(args.build))
        return
    if args.uncorrected:
        for name in PA_NAMES:
            pa_out = pa_model.pa_run(pa_set(name), pa_model.dac_signal())
            print(f"{name}: {pa_model.aclr_db(pa_out):.2f} dBc")
        return
    print("iteration  ACLR dBc  error dB  action")
    for item in float_loop(args.build, args.pa, args.iterations):
        print(f"{item.number:9d}  {item.aclr:8.2f}  {10 * np.log10(item.error):8.2f}  {item.action}")


if __name__ == "__main__":
    main()
