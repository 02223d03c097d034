from dataclasses import dataclass

import numpy as np

from hdfe_model_align import bits_fp32

MATRIX_ENTRIES = 1024
WINDOW = 8
TARGET_TAP = 4
SAMPLE_LIMIT = 131071
CROSS_LANES = 4
SUM_FRACTION = 34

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


def powers(zn_i, zn_q):
    """a1 to a7 of every sample, index p - 1."""
    power = zn_i * zn_i + zn_q * zn_q
    a1 = np.minimum(isqrt_nearest(power), SAMPLE_LIMIT)
    a2 = np.minimum(round17(power), SAMPLE_LIMIT)
    a3 = round17(a2 * a1)
    a4 = round17(a2 * a2)
    a5 = round17(a4 * a1)
    a6 = round17(a4 * a2)
    a7 = round17(a4 * a3)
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


@dataclass
class AccumResult:
    entries: list
    q: int
    passes: int
    terms: int
    phi: tuple
    exponents: list

    def entry(self, index):
        return self.entries[index]

    def complex_entries(self):
        return np.array([complex(bits_fp32(low), bits_fp32(high)) for low, high in self.entries])


def accumulate(z, u, z_peak_bits, map_words, delay_words, build):
    """hdfe_ne_accum on one aligned stream: z (I, Q) s18.15 and u words or (I, Q)."""
    params = BUILDS[build]
    num_coef = params["NUM_COEF"]
    num_lut = params["NUM_LUT"]
    lanes = params["NUM_LANES"]
    q = block_exponent(z_peak_bits)

    zn_i = normalize(z[0], q)
    zn_q = normalize(z[1], q)
    amplitude = powers(zn_i, zn_q)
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
        exponents.append(q * (power + 1))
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
        entries[j * (j + 1) // 2 + i] = (to_fp32(gram_re[i, j], exponent), to_fp32(gram_im[i, j], exponent))
    first = num_coef * (num_coef + 1) // 2
    for index in range(num_coef):
        exponent = exponents[index] - SUM_FRACTION
        entries[first + index] = (to_fp32(cross_re[index], exponent), to_fp32(cross_im[index], exponent))
    entries[first + num_coef] = (to_fp32(energy, -SUM_FRACTION), to_fp32(count, 0))

    gram_entries = num_coef * (num_coef + 1) // 2
    passes = -(-gram_entries // lanes)
    passes = max(passes, -(-(num_coef + 1) // CROSS_LANES))
    return AccumResult(entries, q, passes, count, (phi_i, phi_q), exponents)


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
    """Matrix entries (real bits, imaginary bits) from 128-bit window beats."""
    entries = []
    for beat in beats:
        for half in range(2):
            word = (int(beat) >> (64 * half)) & ((1 << 64) - 1)
            entries.append((word & 0xFFFFFFFF, word >> 32))
    return entries
