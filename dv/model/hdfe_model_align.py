import struct
from dataclasses import dataclass

import numpy as np

CAP_SAMPLES = 16384
STREAM_FIRST = 64
STREAM_SAMPLES = 16256
STREAM_STOP = STREAM_FIRST + STREAM_SAMPLES
CORR_FIRST = 64
CORR_STOP = 2112
LAG_LOW = -32
LAG_HIGH = 31
MANTISSA_BITS = 14
Z_LIMIT = 131071


# scalar arithmetic


def bit_len(value):
    value = int(value)
    return (value if value >= 0 else ~value).bit_length()


def round_shift(value, shift):
    """value / 2^shift rounded half up, or value 2^-shift for shift <= 0."""
    value = int(value)
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


def norm(v_i, v_q=0, exponent=0):
    shift = max(bit_len(v_i), bit_len(v_q)) - MANTISSA_BITS
    return round_shift(v_i, shift), round_shift(v_q, shift), exponent + shift


def mul(complex_value, real_value):
    a_i, a_q, a_e = complex_value
    k, _, k_e = real_value
    return norm(a_i * k, a_q * k, a_e + k_e)


def mag(complex_value):
    a_i, a_q, a_e = complex_value
    return norm(a_i * a_i + a_q * a_q, 0, 2 * a_e)


SEEDS = [(2 * (1 << 28) + (8192 + 64 * index + 32)) // (2 * (8192 + 64 * index + 32)) for index in range(128)]


def recip(real_value):
    m, _, exponent = real_value
    if m <= 0:
        raise ValueError("reciprocal of a value that is not positive")
    index = min((m - 8192) >> 6, 127)
    seed = SEEDS[index]
    product = m * seed
    delta = ((1 << 28) - product + 32) >> 6
    result = (seed << 13) + ((seed * delta + 256) >> 9)
    return norm(result, 0, -41 - exponent)


def fp32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_fp32(bits):
    return struct.unpack("<f", struct.pack("<I", int(bits) & 0xFFFFFFFF))[0]


def pack(m, exponent):
    """FP32 bits of m 2^exponent, zero or infinity beyond the normal range."""
    m = int(m)
    if m == 0:
        return 0
    sign = 0x8000_0000 if m < 0 else 0
    size = abs(m)
    if size >= 1 << 24:
        raise ValueError("pack of a mantissa of 24 bits or more")
    field = size.bit_length() - 1 + exponent + 127
    if field < 1:
        return sign
    if field > 254:
        return sign | 0x7F80_0000
    return fp32_bits(float(m) * 2.0**exponent)


# alignment


def split(words):
    words = np.asarray(words, dtype=np.int64) & 0xFFFFFFFF
    i_part = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    q_part = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return i_part, q_part


def peak_key(c_i, c_q):
    shift = max(0, max(bit_len(c_i), bit_len(c_q)) - 14)
    r_i = round_shift(c_i, shift)
    r_q = round_shift(c_q, shift)
    power = r_i * r_i + r_q * r_q
    if power == 0:
        return 0, 0
    size = power.bit_length()
    return 2 * shift + size, power << (30 - size)


def farrow(fraction):
    t1 = fraction
    t2 = (t1 * t1 + (1 << 15)) >> 16
    t3 = (t2 * t1 + (1 << 15)) >> 16
    return [
        ((-t3 + 3 * t2 - 2 * t1) * 10923 + (1 << 17)) >> 18,
        (t3 - 2 * t2 - t1 + 131072 + 4) >> 3,
        (-t3 + t2 + 2 * t1 + 4) >> 3,
        ((t3 - t1) * 10923 + (1 << 17)) >> 18,
    ]


D_LOW = 65536 * LAG_LOW - 32768
D_HIGH = 65536 * LAG_HIGH + 32767
DELAY_STEPS = 2


@dataclass
class AlignResult:
    fail: bool
    lag: int = 0
    mu: int = 0
    frac: int = 0
    gain_i: int = 0
    gain_q: int = 0
    err: int = 0
    z_peak: int = 0
    z: tuple = None
    u: tuple = None
    keys: list = None
    shift: int = 0
    peak: int = 0
    delays: list = None

    def registers(self):
        """ALIGN_LAG to ALIGN_PEAK as the engine registers show them."""
        return {
            "ALIGN_LAG": self.lag & 0xFF,
            "ALIGN_FRAC": self.frac,
            "ALIGN_GAIN_I": self.gain_i,
            "ALIGN_GAIN_Q": self.gain_q,
            "ALIGN_ERR": self.err,
            "ALIGN_PEAK": self.z_peak,
        }

    def delay(self):
        return self.lag + self.mu / 65536.0

    def gain(self):
        return complex(bits_fp32(self.gain_i), bits_fp32(self.gain_q))


def to_steps(quotient, offset):
    """Mantissa and exponent as a count of 2^-16 samples, clamped to half a sample."""
    q_m, _, q_e = quotient
    return min(max(round_shift(q_m, -(q_e + offset)), -32768), 32768)


def interpolate(y_i, y_q, delay):
    """ya(n) of the stream samples at the delay D (units of 2^-16 samples)."""
    base = delay >> 16
    taps = farrow(delay & 0xFFFF)
    index = np.arange(STREAM_FIRST, STREAM_STOP)
    a_i = np.zeros(len(index), np.int64)
    a_q = np.zeros(len(index), np.int64)
    for offset, tap in zip(range(-1, 3), taps):
        a_i += tap * y_i[index + base + offset]
        a_q += tap * y_q[index + base + offset]
    return np.clip((a_i + (1 << 13)) >> 14, -32768, 32767), np.clip((a_q + (1 << 13)) >> 14, -32768, 32767)


def gain_solve(ya_i, ya_q, su_i, su_q):
    """(gain, inverse gain, shift r), or None when the solve fails."""
    g_i = int(np.dot(ya_i, su_i) + np.dot(ya_q, su_q))
    g_q = int(np.dot(ya_q, su_i) - np.dot(ya_i, su_q))
    w_sum = int(np.dot(su_i, su_i) + np.dot(su_q, su_q))
    if w_sum == 0 or (g_i == 0 and g_q == 0):
        return None
    f_gain = mul(norm(g_i, g_q), recip(norm(w_sum)))
    f_conj = (f_gain[0], -f_gain[1], f_gain[2])
    inverse = mul(f_conj, recip(mag(f_gain)))
    shift = -inverse[2]
    if not 1 <= shift <= 32:
        return None
    return f_gain, inverse, shift


def normalized(ya_i, ya_q, inverse, shift):
    h_i, h_q, _ = inverse
    v_i = ya_i * h_i - ya_q * h_q
    v_q = ya_i * h_q + ya_q * h_i
    half = 1 << (shift - 1)
    return np.clip((v_i + half) >> shift, -Z_LIMIT - 1, Z_LIMIT), np.clip((v_q + half) >> shift, -Z_LIMIT - 1, Z_LIMIT)


def delay_step(z_i, z_q, u_i, u_q):
    """DELTA of one step pass from z and the whole capture's u."""
    index = np.arange(STREAM_FIRST, STREAM_STOP)
    e_i = np.clip(z_i - u_i[index], -32768, 32767)
    e_q = np.clip(z_q - u_q[index], -32768, 32767)
    d_i = u_i[index + 1] - u_i[index - 1]
    d_q = u_q[index + 1] - u_q[index - 1]
    slope = int(np.dot(e_i, d_i) + np.dot(e_q, d_q))
    energy = int(np.dot(d_i, d_i) + np.dot(d_q, d_q))
    if energy == 0:
        return 0
    return to_steps(mul(norm(slope), recip(norm(energy))), 17)


def align(x_words, u_words, y_words):
    """hdfe_align on one capture of sample words."""
    x_i, x_q = split(x_words)
    u_i, u_q = split(u_words)
    y_i, y_q = split(y_words)

    # correlation
    window = slice(CORR_FIRST, CORR_STOP)
    keys = []
    for lag in range(LAG_LOW, LAG_HIGH + 1):
        shifted = slice(CORR_FIRST + lag, CORR_STOP + lag)
        c_i = int(np.dot(y_i[shifted], u_i[window]) + np.dot(y_q[shifted], u_q[window]))
        c_q = int(np.dot(y_q[shifted], u_i[window]) - np.dot(y_i[shifted], u_q[window]))
        keys.append(peak_key(c_i, c_q))
    best = 0
    for index in range(1, len(keys)):
        if keys[index] > keys[best]:
            best = index
    if keys[best] == (0, 0):
        return AlignResult(True, keys=keys)
    peak = LAG_LOW + best

    # first fractional lag
    mu = 0
    if LAG_LOW < peak < LAG_HIGH:
        top_e, top_m = keys[best]

        def level(index):
            exponent, mantissa = keys[index]
            shift = top_e - exponent
            return 0 if shift >= 30 else mantissa >> shift

        low = level(best - 1)
        high = level(best + 1)
        mu = to_steps(mul(norm(high - low), recip(norm(2 * top_m - low - high))), 15)
    delay = 65536 * peak + mu
    delays = [delay]
    su_i = u_i[STREAM_FIRST:STREAM_STOP]
    su_q = u_q[STREAM_FIRST:STREAM_STOP]

    # first gain, then the delay steps with its inverse gain
    solved = gain_solve(*interpolate(y_i, y_q, delay), su_i, su_q)
    if solved is None:
        return AlignResult(True, keys=keys, peak=peak, delays=delays)
    _, first_inverse, first_shift = solved
    for _ in range(DELAY_STEPS):
        z_i, z_q = normalized(*interpolate(y_i, y_q, delay), first_inverse, first_shift)
        delay = min(max(delay - delay_step(z_i, z_q, u_i, u_q), D_LOW), D_HIGH)
        delays.append(delay)

    # gain at the final delay
    ya_i, ya_q = interpolate(y_i, y_q, delay)
    solved = gain_solve(ya_i, ya_q, su_i, su_q)
    if solved is None:
        return AlignResult(True, keys=keys, peak=peak, delays=delays)
    f_gain, inverse, shift = solved
    z_i, z_q = normalized(ya_i, ya_q, inverse, shift)

    # error power and peak
    sx_i = x_i[STREAM_FIRST:STREAM_STOP]
    sx_q = x_q[STREAM_FIRST:STREAM_STOP]
    error = int(np.sum((z_i - sx_i) ** 2 + (z_q - sx_q) ** 2))
    x_sum = int(np.dot(sx_i, sx_i) + np.dot(sx_q, sx_q))
    if x_sum == 0:
        return AlignResult(True, keys=keys, peak=peak, delays=delays)
    err_m, _, err_e = mul(norm(error), recip(norm(x_sum)))
    largest = int(np.max(z_i * z_i + z_q * z_q))
    size = largest.bit_length()
    if size > 24:
        step = size - 24
        largest = ((largest + (1 << step) - 1) >> step) << step
    z_peak = fp32_bits(float(largest) * 2.0**-30)

    lag = (delay + 32768) >> 16
    fraction = delay - 65536 * lag
    return AlignResult(
        False, lag, fraction, pack(fraction, -16), pack(f_gain[0], f_gain[2]), pack(f_gain[1], f_gain[2]),
        pack(err_m, err_e), z_peak, (z_i, z_q), (su_i, su_q), keys, shift, peak, delays,
    )
