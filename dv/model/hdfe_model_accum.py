import math
from dataclasses import dataclass
from fractions import Fraction

import numpy as np

from hdfe_model_align import bits_fp32

MATRIX_ENTRIES = 1024
WINDOW = 8
TARGET_TAP = 4
SAMPLE_LIMIT = 131071
CROSS_LANES = 4
SUM_FRACTION = 34
MANTISSA_BITS = 28
MANTISSA_MASK = (1 << MANTISSA_BITS) - 1
MANTISSA_LIMIT = 1 << (MANTISSA_BITS - 1)
WORD_EXPONENT_OFFSET = 153
# floor((2^(k/8) - 1) 2^23), k = 0 to 7
SHIFT_THRESHOLDS = (0, 759233, 1587184, 2490070, 3474675, 4548394, 5719292, 6996166)

BUILDS = {
    "large": {"NUM_LUT": 12, "NUM_COEF": 40, "NUM_LANES": 64},
    "small": {"NUM_LUT": 8, "NUM_COEF": 24, "NUM_LANES": 32},
}


def block_exponent(z_peak_bits):
    field = (int(z_peak_bits) >> 23) & 0xFF
    if field == 0:
        return -14
    if field == 255:
        return 3
    return min(max((field - 125) >> 1, -14), 3)


def peak_sixteenths(z_peak_bits):
    """f, a lower bound of -log2 of the normalized peak envelope in sixteenths."""
    field = (int(z_peak_bits) >> 23) & 0xFF
    if field in (0, 255) or not -14 <= (field - 125) >> 1 <= 3:
        return 0
    above = sum(1 for threshold in SHIFT_THRESHOLDS if int(z_peak_bits) & 0x7F_FFFF > threshold)
    if (field - 125) % 2 == 0:
        return min(16 - above, 15)
    return 8 - above


def power_shifts(z_peak_bits):
    """s_p for p = 0 to 7."""
    sixteenths = peak_sixteenths(z_peak_bits)
    return [(power * sixteenths) >> 4 for power in range(8)]


def sat18(values):
    return np.clip(values, -SAMPLE_LIMIT - 1, SAMPLE_LIMIT)


def isqrt_nearest(values):
    values = np.asarray(values, dtype=np.int64)
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    root -= (root * root > values).astype(np.int64)
    root += ((root + 1) * (root + 1) <= values).astype(np.int64)
    return root + (values - root * root > root).astype(np.int64)


def round17(values):
    return (values + (1 << 16)) >> 17


def powers(zn_i, zn_q, shifts=(0,) * 8):
    """a1 to a7 of every sample, index p - 1, with the power shifts s_p."""
    def product(a, b, extra):
        return np.minimum(round17((a * b) << extra), SAMPLE_LIMIT)

    s = shifts
    power = zn_i * zn_i + zn_q * zn_q
    a1 = np.minimum(isqrt_nearest(power), SAMPLE_LIMIT)
    a2 = np.minimum(round17(power << s[2]), SAMPLE_LIMIT)
    a3 = product(a2, a1, s[3] - s[2])
    a4 = product(a2, a2, s[4] - 2 * s[2])
    a5 = product(a4, a1, s[5] - s[4])
    a6 = product(a4, a2, s[6] - s[4] - s[2])
    a7 = product(a4, a3, s[7] - s[4] - s[3])
    return [a1, a2, a3, a4, a5, a6, a7]


def normalize(z_part, q):
    shift = 2 - q
    if shift >= 0:
        return sat18(np.asarray(z_part, np.int64) << shift)
    return sat18((np.asarray(z_part, np.int64) + 1) >> 1)


def coef_fields(map_words, num_coef):
    fields = []
    for index in range(num_coef):
        byte = (int(map_words[index // 4]) >> (8 * (index % 4))) & 0xFF
        fields.append((byte & 0xF, (byte >> 4) & 7))
    return fields


def delay_fields(delay_words, num_lut):
    fields = []
    for table in range(num_lut):
        byte = (int(delay_words[table // 4]) >> (8 * (table % 4))) & 0xFF
        fields.append((byte & 7, (byte >> 4) & 7))
    return fields


def entry_sequence(num_coef, lanes):
    """(i, j) of every Gram lane in pass order."""
    tile = 1
    while (2 * tile) ** 2 <= lanes:
        tile *= 2
    blocks = num_coef // tile
    order = []
    for row in range(blocks - 1):
        for column in range(row + 1, blocks):
            for r in range(tile):
                for s in range(tile):
                    order.append((tile * row + r, tile * column + s))
    for block in range(blocks):
        for j in range(tile):
            for i in range(j + 1):
                order.append((tile * block + i, tile * block + j))
    return order


def to_fp32(total, exponent):
    """Round an exact integer sum times 2^exponent to FP32 bits, flushing below the normal range."""
    total = int(total)
    if total == 0:
        return 0
    sign = 0x8000_0000 if total < 0 else 0
    size = abs(total)
    top = size.bit_length() - 1
    if top > 23:
        drop = top - 23
        keep = size >> drop
        rest = size & ((1 << drop) - 1)
        half = 1 << (drop - 1)
        if rest > half or (rest == half and keep & 1):
            keep += 1
        if keep == 1 << 24:
            keep >>= 1
            top += 1
    else:
        keep = size << (23 - top)
    field = 127 + top + exponent
    if field <= 0:
        return sign
    if field >= 255:
        return sign | 0x7F80_0000
    return sign | (field << 23) | (keep & 0x7F_FFFF)


def round_even(value, drop):
    """value / 2^drop rounded to nearest even, for any integer value and drop >= 0."""
    if drop <= 0:
        return value << -drop
    size = abs(value)
    keep = size >> drop
    rest = size & ((1 << drop) - 1)
    half = 1 << (drop - 1)
    if rest > half or (rest == half and keep & 1):
        keep += 1
    return -keep if value < 0 else keep


def block_word(total_re, total_im, exponent):
    """64-bit complex block word of the sums (total_re + j total_im) 2^exponent."""
    total_re = int(total_re)
    total_im = int(total_im)
    if total_re == 0 and total_im == 0:
        return 0
    top = max(abs(total_re), abs(total_im)).bit_length() - 1
    field = 127 + top + exponent
    if field <= 0:
        return 0
    parts = []
    for total in (total_re, total_im):
        mantissa = min(max(round_even(total, top - 26), -MANTISSA_LIMIT), MANTISSA_LIMIT - 1)
        parts.append(mantissa & MANTISSA_MASK)
    return ((field & 0xFF) << 56) | (parts[1] << MANTISSA_BITS) | parts[0]


def word_fields(word):
    """(X, m_re, m_im) of a block word, the mantissas signed."""
    word = int(word)

    def signed(value):
        return value - (1 << MANTISSA_BITS) if value & MANTISSA_LIMIT else value

    return (word >> 56) & 0xFF, signed(word & MANTISSA_MASK), signed((word >> MANTISSA_BITS) & MANTISSA_MASK)


def block_value(word):
    """Exact complex value of a block word."""
    field, m_re, m_im = word_fields(word)
    scale = 2.0 ** (field - WORD_EXPONENT_OFFSET)
    return complex(m_re * scale, m_im * scale)


def block_fp32(word):
    """(real, imaginary) FP32 bits of a block word as the solver reads it."""
    field, m_re, m_im = word_fields(word)
    return to_fp32(m_re, field - WORD_EXPONENT_OFFSET), to_fp32(m_im, field - WORD_EXPONENT_OFFSET)


def split_word(word):
    """(bits 31:0, bits 63:32) of a 64-bit entry."""
    return int(word) & 0xFFFF_FFFF, int(word) >> 32


def join_pair(pair):
    low, high = pair
    return int(low) | (int(high) << 32)


def fp32_entry(num_coef):
    """Address of the entry G_N + K, the only one held as two FP32 values."""
    return num_coef * (num_coef + 1) // 2 + num_coef


def decode_entries(pairs, num_coef):
    """Exact complex values of matrix entries given as (bits 31:0, bits 63:32) pairs."""
    energy_entry = fp32_entry(num_coef)
    values = []
    for index, pair in enumerate(pairs):
        if index == energy_entry:
            values.append(complex(bits_fp32(pair[0]), bits_fp32(pair[1])))
        else:
            values.append(block_value(join_pair(pair)))
    return np.array(values)


def solver_pairs(pairs, num_coef):
    """(real, imaginary) FP32 bits of matrix entries as the solver reads them."""
    energy_entry = fp32_entry(num_coef)
    return [tuple(int(part) for part in pair) if index == energy_entry else block_fp32(join_pair(pair))
            for index, pair in enumerate(pairs)]


def solver_entries(pairs, num_coef):
    """Complex values of matrix entries as the solver reads them."""
    return np.array([complex(bits_fp32(low), bits_fp32(high)) for low, high in solver_pairs(pairs, num_coef)])


def complex_to_word(value):
    """Block word of a float64 complex value, rounded by the accumulator's rule."""
    value = complex(value)
    parts = [value.real, value.imag]
    if not all(np.isfinite(parts)):
        raise ValueError("a block word holds finite values only")
    exponent = min(math.frexp(part)[1] - 53 for part in parts if part != 0) if any(parts) else 0
    totals = [int(Fraction(part) / Fraction(2) ** exponent) for part in parts]
    return block_word(totals[0], totals[1], exponent)


@dataclass
class AccumResult:
    entries: list
    q: int
    passes: int
    terms: int
    phi: tuple
    exponents: list
    num_coef: int = 0
    shifts: list = None

    def entry(self, index):
        return self.entries[index]

    def complex_entries(self):
        """Values of the written words: Gram and cross exactly, entry G_N + K as FP32."""
        return decode_entries(self.entries, self.num_coef)

    def solver_entries(self):
        """Values of the written words after the solver's rounding to FP32."""
        return solver_entries(self.entries, self.num_coef)


def accumulate(z, u, z_peak_bits, map_words, delay_words, build):
    """hdfe_ne_accum on one aligned stream: z (I, Q) s18.15 and u words or (I, Q)."""
    params = BUILDS[build]
    num_coef = params["NUM_COEF"]
    num_lut = params["NUM_LUT"]
    lanes = params["NUM_LANES"]
    q = block_exponent(z_peak_bits)
    shifts = power_shifts(z_peak_bits)

    zn_i = normalize(z[0], q)
    zn_q = normalize(z[1], q)
    amplitude = powers(zn_i, zn_q, shifts)
    u_i = np.asarray(u[0], np.int64)
    u_q = np.asarray(u[1], np.int64)

    count = len(zn_i) - (WINDOW - 1)

    def tap(values, j):
        return values[WINDOW - 1 - j:WINDOW - 1 - j + count]

    coefs = coef_fields(map_words, num_coef)
    delays = delay_fields(delay_words, num_lut)
    phi_i = np.zeros((count, num_coef), np.int64)
    phi_q = np.zeros((count, num_coef), np.int64)
    exponents = []
    for index, (table, power) in enumerate(coefs):
        exponents.append(q * (power + 1) - shifts[power])
        if table >= num_lut:
            continue
        signal, envelope = delays[table]
        s_i = tap(zn_i, signal)
        s_q = tap(zn_q, signal)
        if power == 0:
            phi_i[:, index] = s_i
            phi_q[:, index] = s_q
        else:
            level = tap(amplitude[power - 1], envelope)
            phi_i[:, index] = round17(s_i * level)
            phi_q[:, index] = round17(s_q * level)
    target_i = 4 * tap(u_i, TARGET_TAP)
    target_q = 4 * tap(u_q, TARGET_TAP)

    # exact integer sums, conj(X) Y
    gram_re = phi_i.T @ phi_i + phi_q.T @ phi_q
    gram_im = phi_i.T @ phi_q - phi_q.T @ phi_i
    cross_re = phi_i.T @ target_i + phi_q.T @ target_q
    cross_im = phi_i.T @ target_q - phi_q.T @ target_i
    energy = int(np.dot(target_i, target_i) + np.dot(target_q, target_q))

    entries = [(0, 0)] * MATRIX_ENTRIES
    for i, j in entry_sequence(num_coef, lanes):
        exponent = exponents[i] + exponents[j] - SUM_FRACTION
        entries[j * (j + 1) // 2 + i] = split_word(block_word(gram_re[i, j], gram_im[i, j], exponent))
    first = num_coef * (num_coef + 1) // 2
    for index in range(num_coef):
        exponent = exponents[index] - SUM_FRACTION
        entries[first + index] = split_word(block_word(cross_re[index], cross_im[index], exponent))
    entries[first + num_coef] = (to_fp32(energy, -SUM_FRACTION), to_fp32(count, 0))

    gram_entries = num_coef * (num_coef + 1) // 2
    passes = -(-gram_entries // lanes)
    passes = max(passes, -(-(num_coef + 1) // CROSS_LANES))
    return AccumResult(entries, q, passes, count, (phi_i, phi_q), exponents, num_coef, shifts)


def float_gram(z, u, map_words, delay_words, build):
    """G, b and the energy in float64 from the same stream, in true units."""
    params = BUILDS[build]
    num_coef = params["NUM_COEF"]
    num_lut = params["NUM_LUT"]
    z = (np.asarray(z[0], float) + 1j * np.asarray(z[1], float)) / 32768.0
    u = (np.asarray(u[0], float) + 1j * np.asarray(u[1], float)) / 32768.0
    count = len(z) - (WINDOW - 1)

    def tap(values, j):
        return values[WINDOW - 1 - j:WINDOW - 1 - j + count]

    columns = []
    for table, power in coef_fields(map_words, num_coef):
        if table >= num_lut:
            columns.append(np.zeros(count, complex))
            continue
        signal, envelope = delay_fields(delay_words, num_lut)[table]
        columns.append(tap(z, signal) * np.abs(tap(z, envelope)) ** power)
    phi = np.stack(columns, axis=1)
    goal = tap(u, TARGET_TAP)
    return phi.conj().T @ phi, phi.conj().T @ goal, float(np.sum(np.abs(goal) ** 2)), count


def unpack_matrix(beats):
    """Matrix entries (bits 31:0, bits 63:32) from 128-bit window beats."""
    entries = []
    for beat in beats:
        for half in range(2):
            word = (int(beat) >> (64 * half)) & ((1 << 64) - 1)
            entries.append((word & 0xFFFFFFFF, word >> 32))
    return entries
