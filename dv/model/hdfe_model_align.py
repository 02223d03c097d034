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
    lag = LAG_LOW + best

    # fractional lag
    mu = 0
    if LAG_LOW < lag < LAG_HIGH:
        top_e, top_m = keys[best]

        def level(index):
            exponent, mantissa = keys[index]
            shift = top_e - exponent
            return 0 if shift >= 30 else mantissa >> shift

        low = level(best - 1)
        high = level(best + 1)
        quotient = mul(norm(high - low), recip(norm(2 * top_m - low - high)))
        q_m, _, q_e = quotient
        mu = round_shift(q_m, -(q_e + 15))
        mu = min(max(mu, -32768), 32768)
    frac = pack(mu, -16)

    # interpolator
    base = lag - 1 if mu < 0 else lag
    taps = farrow(mu & 0xFFFF)
    index = np.arange(STREAM_FIRST, STREAM_STOP)
    a_i = np.zeros(len(index), np.int64)
    a_q = np.zeros(len(index), np.int64)
    for offset, tap in zip(range(-1, 3), taps):
        a_i += tap * y_i[index + base + offset]
        a_q += tap * y_q[index + base + offset]
    ya_i = np.clip((a_i + (1 << 13)) >> 14, -32768, 32767)
    ya_q = np.clip((a_q + (1 << 13)) >> 14, -32768, 32767)
    su_i = u_i[STREAM_FIRST:STREAM_STOP]
    su_q = u_q[STREAM_FIRST:STREAM_STOP]

    # gain
    g_i = int(np.dot(ya_i, su_i) + np.dot(ya_q, su_q))
    g_q = int(np.dot(ya_q, su_i) - np.dot(ya_i, su_q))
    w_sum = int(np.dot(su_i, su_i) + np.dot(su_q, su_q))
    if w_sum == 0 or (g_i == 0 and g_q == 0):
        return AlignResult(True, keys=keys)
    f_gain = mul(norm(g_i, g_q), recip(norm(w_sum)))
    f_conj = (f_gain[0], -f_gain[1], f_gain[2])
    h_i, h_q, h_e = mul(f_conj, recip(mag(f_gain)))
    shift = -h_e
    if not 1 <= shift <= 32:
        return AlignResult(True, keys=keys)

    # aligned stream
    v_i = ya_i * h_i - ya_q * h_q
    v_q = ya_i * h_q + ya_q * h_i
    half = 1 << (shift - 1)
    z_i = np.clip((v_i + half) >> shift, -Z_LIMIT - 1, Z_LIMIT)
    z_q = np.clip((v_q + half) >> shift, -Z_LIMIT - 1, Z_LIMIT)

    # error power and peak
    sx_i = x_i[STREAM_FIRST:STREAM_STOP]
    sx_q = x_q[STREAM_FIRST:STREAM_STOP]
    error = int(np.sum((z_i - sx_i) ** 2 + (z_q - sx_q) ** 2))
    x_sum = int(np.dot(sx_i, sx_i) + np.dot(sx_q, sx_q))
    if x_sum == 0:
        return AlignResult(True, keys=keys)
    err_m, _, err_e = mul(norm(error), recip(norm(x_sum)))
    peak = int(np.max(z_i * z_i + z_q * z_q))
    size = peak.bit_length()
    if size > 24:
        step = size - 24
        peak = ((peak + (1 << step) - 1) >> step) << step
    z_peak = fp32_bits(float(peak) * 2.0**-30)

    return AlignResult(
        False, lag, mu, frac, pack(f_gain[0], f_gain[2]), pack(f_gain[1], f_gain[2]), pack(err_m, err_e), z_peak,
        (z_i, z_q), (su_i, su_q), keys, shift,
    )
