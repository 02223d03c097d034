import math
import os
from pathlib import Path

import numpy as np
import pytest

import unit_bench as ub

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("HDFE_DPD_BUILD", ROOT / "build" / "dpd"))

RTL = [
    "rtl/hdfe_dpd_basis.v",
    "rtl/hdfe_dpd_basis_index.v",
    "rtl/hdfe_dpd_mag.v",
    "rtl/hdfe_sqrt.v",
    "rtl/hdfe_dpd_actuator.v",
    "rtl/hdfe_dpd_lut_lane.v",
    "rtl/hdfe_dpd_lut_port.v",
    "rtl/hdfe_dpd_lut_tree.v",
    "rtl/hdfe_ram_sp.v",
    "rtl/hdfe_ram_1r1w.v",
    "rtl/check/hdfe_dpd_check.sv",
    "dv/unit/dpd/tb_dpd.sv",
]

ENTRIES = 64
LATENCY = 28
CENTRE = 4
UNITY = 0x4000
SB_SOS, SB_SOT, SB_TOK, SB_FLIP = 1, 2, 4, 8
OP_WRITE, OP_READ = 1, 2
CTL_RESET, CTL_OWNER, CTL_BUSY, CTL_BANK = 1, 2, 4, 8
FINAL_SEGMENT = 15
PASS_LINE = "TB_DPD PASS"


# reference arithmetic

def magnitude(i, q):
    power = i * i + q * q
    root = math.isqrt(power)
    return root + 1 if power - root * root > root else root


def lut_index(mag, scale):
    return min((mag * scale + 4096) >> 13, 65535)


def interpolate(a, b, frac):
    return a + ((frac * (b - a) + 512) >> 10)


def clamp16(value):
    return max(-32768, min(32767, value))


class Settings:
    def __init__(self, num_lut, scale=UNITY, delays=None, bypass=0):
        self.scale = scale
        self.delays = delays if delays is not None else [(CENTRE, CENTRE)] * num_lut
        self.bypass = bypass

    def words(self):
        words = [0] * 16
        words[5] = (self.scale << 16) | self.bypass
        for k, (m, e) in enumerate(self.delays):
            words[6 + k // 4] |= ((e << 4) | m) << (8 * (k % 4))
        return words

    def hex_line(self):
        value = 0
        for position, word in enumerate(self.words()):
            value |= word << (32 * position)
        return f"{value:0128x}"


def model(samples, pair_settings, pair_bank, tables):
    """u for every sample of an (n, 2) array of I and Q"""
    count = len(samples)
    mags = [magnitude(int(samples[n, 0]), int(samples[n, 1])) for n in range(count)]

    def sample(n):
        if 0 <= n < count:
            return int(samples[n, 0]), int(samples[n, 1])
        return 0, 0

    # every index of an output sample is made with the scale of that sample
    def envelope(n, scale):
        return lut_index(mags[n], scale) if 0 <= n < count else 0

    out = np.zeros((count, 2), dtype=np.int64)
    saturated = np.zeros(count, dtype=bool)
    for n in range(count):
        settings = pair_settings[n // 2]
        if settings.bypass:
            out[n] = sample(n)
            continue
        table = tables[pair_bank[n // 2]]
        total_re = 0
        total_im = 0
        for k, (m, e) in enumerate(settings.delays):
            s_i, s_q = sample(n + CENTRE - m)
            position = envelope(n + CENTRE - e, settings.scale)
            j, frac = position >> 10, position & 1023
            a = table[k][j]
            b = table[k][min(j + 1, ENTRIES - 1)]
            l_i = interpolate(a[0], b[0], frac)
            l_q = interpolate(a[1], b[1], frac)
            total_re += s_i * l_i - s_q * l_q
            total_im += s_i * l_q + s_q * l_i
        u_i = (total_re + 8192) >> 14
        u_q = (total_im + 8192) >> 14
        saturated[n] = clamp16(u_i) != u_i or clamp16(u_q) != u_q
        out[n] = clamp16(u_i), clamp16(u_q)
    return out, saturated


# stimulus files

def pack_sample(i, q):
    return (int(i) & 0xFFFF) | ((int(q) & 0xFFFF) << 16)


def pack_pairs(samples):
    words = []
    for p in range(len(samples) // 2):
        words.append(pack_sample(*samples[2 * p]) | (pack_sample(*samples[2 * p + 1]) << 32))
    return words


def pack_entry(entry):
    return pack_sample(entry[0], entry[1])


class Case:
    def __init__(self, name, num_lut, rng, num_pairs):
        self.name = name
        self.num_lut = num_lut
        self.rng = rng
        self.num_pairs = num_pairs
        self.groups = [Settings(num_lut)]
        self.pair_group = [0] * num_pairs
        self.pair_sb = [0] * num_pairs
        self.pair_bank = [0] * num_pairs
        self.pair_segment = [0] * num_pairs
        self.bus = []
        self.mirror = {}
        self.expect_sat = None
        self.saturated = None
        self.min_stall = 0
        self.samples = None
        self.expected = None

    # tables and bus writes
    def table_write(self, bank, lut, table, segment, partial=True):
        order = self.rng.permutation(ENTRIES // 4)
        for quad in order:
            data = 0
            for slot in range(4):
                data |= pack_entry(table[4 * quad + slot]) << (32 * slot)
            address = 256 * bank + 16 * lut + int(quad)
            if partial and self.rng.random() < 0.3:
                junk = int.from_bytes(self.rng.bytes(16), "little")
                self.write(segment, address, junk, 0xF)
                mask = int(self.rng.integers(1, 15))
                self.write(segment, address, data, mask)
                self.write(segment, address, data, mask ^ 0xF)
            else:
                self.write(segment, address, data, 0xF)
        for quad in self.rng.choice(ENTRIES // 4, size=2, replace=False):
            self.read(segment, 256 * bank + 16 * lut + int(quad))

    def write(self, segment, address, data, wen, control=0, refused=False):
        self.bus.append((segment, OP_WRITE, control, int(refused), wen, address, data))
        if not refused:
            for slot in range(4):
                if wen & (1 << slot):
                    self.mirror[4 * address + slot] = (data >> (32 * slot)) & 0xFFFFFFFF

    def read(self, segment, address, control=0, refused=False):
        data = 0
        if not refused:
            for slot in range(4):
                data |= self.mirror[4 * address + slot] << (32 * slot)
        self.bus.append((segment, OP_READ, control, int(refused), 0, address, data))

    def tables(self, bank):
        result = []
        for lut in range(self.num_lut):
            entries = []
            for j in range(ENTRIES):
                word = self.mirror.get(4 * (256 * bank + 16 * lut) + j)
                if word is None:
                    entries.append(None)
                    continue
                i = word & 0xFFFF
                q = word >> 16
                entries.append((i - 0x10000 if i & 0x8000 else i, q - 0x10000 if q & 0x8000 else q))
            result.append(entries)
        return result

    # commits and flips
    def token(self, pair, settings=None, flip_bank=None):
        sideband = SB_TOK
        if settings is not None:
            self.groups.append(settings)
            group = len(self.groups) - 1
            for p in range(pair, self.num_pairs):
                self.pair_group[p] = group
        if flip_bank is not None:
            sideband |= SB_FLIP
            for p in range(pair, self.num_pairs):
                self.pair_bank[p] = flip_bank
        self.pair_sb[pair] |= sideband

    def flip(self, pair, bank):
        self.pair_sb[pair] |= SB_FLIP
        for p in range(pair, self.num_pairs):
            self.pair_bank[p] = bank

    def finish(self, samples, expected=None):
        self.samples = samples
        in_force = []
        settings = self.groups[0]
        for p in range(self.num_pairs):
            if self.pair_sb[p] & SB_TOK:
                settings = self.groups[self.pair_group[p]]
            in_force.append(settings)
        banks = {b: self.tables(b) for b in set(self.pair_bank)}
        for b, table in banks.items():
            for lut in table:
                assert all(entry is not None for entry in lut), "a bank in use is not fully written"
        out, saturated = model(samples, in_force, self.pair_bank, banks)
        if expected is not None:
            assert np.array_equal(out, expected), "the model disagrees with the independent result"
        self.expected = out
        self.saturated = saturated
        self.expect_sat = int(saturated.sum())

    def write_files(self, directory):
        directory.mkdir(parents=True, exist_ok=True)
        data = pack_pairs(self.samples)
        expect = pack_pairs(self.expected)
        with open(directory / "pairs.hex", "w") as handle:
            for p in range(self.num_pairs):
                line = ((self.pair_segment[p] << 80) | (self.pair_group[p] << 76) |
                        (self.pair_bank[p] << 72) | (self.pair_sb[p] << 64) | data[p])
                handle.write(f"{line:021x}\n")
        with open(directory / "groups.hex", "w") as handle:
            for position in range(16):
                group = self.groups[min(position, len(self.groups) - 1)]
                handle.write(group.hex_line() + "\n")
        with open(directory / "expect.hex", "w") as handle:
            for word in expect:
                handle.write(f"{word:016x}\n")
        with open(directory / "bus.hex", "w") as handle:
            for segment, op, control, refused, wen, address, value in self.bus:
                line = ((segment << 160) | (op << 156) | (control << 148) | (refused << 144) |
                        (wen << 140) | (address << 128) | value)
                handle.write(f"{line:041x}\n")


def random_samples(rng, count, amplitude):
    samples = rng.integers(-amplitude, amplitude, size=(count, 2), endpoint=True)
    # full-scale corners and zero
    corners = [(-32768, -32768), (32767, 32767), (-32768, 32767), (0, 0), (32767, -32768)]
    for offset, corner in enumerate(corners):
        position = int(rng.integers(8, count - 8))
        if amplitude >= 32767:
            samples[position] = corner
    return samples.astype(np.int64)


def random_table(rng, spread, gain=0):
    table = []
    for _ in range(ENTRIES):
        i = int(np.clip(gain + rng.integers(-spread, spread, endpoint=True), -32768, 32767))
        q = int(rng.integers(-spread, spread, endpoint=True))
        table.append((i, q))
    return table


def random_delays(rng, num_lut):
    return [(int(rng.integers(0, 8)), int(rng.integers(0, 8))) for _ in range(num_lut)]


def identity_tables(num_lut, lut):
    zero = [(0, 0)] * ENTRIES
    return [[(UNITY, 0)] * ENTRIES if k == lut else zero for k in range(num_lut)]


def load_bank(case, bank, tables, segment):
    for lut, table in enumerate(tables):
        case.table_write(bank, lut, table, segment)


def mark_segment(case, pair, segment):
    case.pair_segment[pair] = segment


# cases

def case_identity(num_lut, rng):
    num_pairs = 600
    case = Case("identity", num_lut, rng, num_pairs)
    lut = int(rng.integers(0, num_lut))
    load_bank(case, 1, identity_tables(num_lut, lut), 1)
    mark_segment(case, 0, 1)
    for settings_pair in (0, 300):
        delays = random_delays(rng, num_lut)
        delays[lut] = (CENTRE, CENTRE)
        settings = Settings(num_lut, int(rng.integers(0x1000, 0x10000)), delays, 0)
        case.token(settings_pair, settings, flip_bank=1 if settings_pair == 0 else None)
    for p in rng.choice(np.arange(1, num_pairs), size=40, replace=False):
        if p != 300:
            case.pair_sb[int(p)] |= int(rng.choice([SB_SOS, SB_SOS | SB_SOT]))
    samples = random_samples(rng, 2 * num_pairs, 32767)
    case.finish(samples, expected=samples)
    assert case.expect_sat == 0
    return case


def case_single(num_lut, rng):
    num_pairs = 500
    case = Case("single", num_lut, rng, num_pairs)
    lut = int(rng.integers(0, num_lut))
    tables = [[(0, 0)] * ENTRIES for _ in range(num_lut)]
    tables[lut] = random_table(rng, 6000, UNITY)
    load_bank(case, 1, tables, 1)
    mark_segment(case, 0, 1)
    case.token(0, Settings(num_lut, int(rng.integers(0x2000, 0x8000)), random_delays(rng, num_lut), 0),
               flip_bank=1)
    case.token(250, Settings(num_lut, int(rng.integers(0x2000, 0x8000)), random_delays(rng, num_lut), 0))
    samples = random_samples(rng, 2 * num_pairs, 23000)
    case.finish(samples)
    check_single(case, lut, tables[lut])
    return case


def check_single(case, lut, table):
    """second calculation of the single-LUT case, with NumPy arrays and complex numbers"""
    x = case.samples[:, 0] + 1j * case.samples[:, 1]
    power = case.samples[:, 0] ** 2 + case.samples[:, 1] ** 2
    root = np.array([math.isqrt(int(v)) for v in power])
    mag = root + (power - root * root > root)
    table_i = np.array([entry[0] for entry in table] + [table[-1][0]])
    table_q = np.array([entry[1] for entry in table] + [table[-1][1]])
    expected = np.zeros(len(x), dtype=complex)
    settings = case.groups[case.pair_group[0]]
    for n in range(len(x)):
        if case.pair_sb[n // 2] & SB_TOK:
            settings = case.groups[case.pair_group[n // 2]]
        m, e = settings.delays[lut]
        source = n + CENTRE - e
        if 0 <= source < len(x):
            position = min(int(mag[source]) * settings.scale + 4096 >> 13, 65535)
        else:
            position = 0
        j, frac = divmod(position, 1024)
        gain = complex(table_i[j] + np.floor((frac * (table_i[j + 1] - table_i[j]) + 512) / 1024),
                       table_q[j] + np.floor((frac * (table_q[j + 1] - table_q[j]) + 512) / 1024))
        signal = x[n + CENTRE - m] if 0 <= n + CENTRE - m < len(x) else 0
        value = signal * gain
        expected[n] = complex(np.clip(np.floor((value.real + 8192) / 16384), -32768, 32767),
                              np.clip(np.floor((value.imag + 8192) / 16384), -32768, 32767))
    got = case.expected[:, 0] + 1j * case.expected[:, 1]
    assert np.array_equal(got, expected), "the two calculations of the single-LUT case differ"


def case_multi(num_lut, rng):
    num_pairs = 450
    case = Case("multi", num_lut, rng, num_pairs)
    tables = [random_table(rng, 12000, UNITY if k % 3 == 0 else 0) for k in range(num_lut)]
    load_bank(case, 1, tables, 1)
    mark_segment(case, 0, 1)
    case.token(0, Settings(num_lut, int(rng.integers(0x3000, 0x6000)), random_delays(rng, num_lut), 0),
               flip_bank=1)
    case.token(150, Settings(num_lut, UNITY, random_delays(rng, num_lut), 1))
    case.token(300, Settings(num_lut, int(rng.integers(0x3000, 0x6000)), random_delays(rng, num_lut), 0))
    samples = random_samples(rng, 2 * num_pairs, 32767)
    case.finish(samples)
    assert case.expect_sat > 0
    return case


def case_flip(num_lut, rng):
    num_pairs = 520
    case = Case("flip", num_lut, rng, num_pairs)
    tables_one = [random_table(rng, 4000, UNITY if k == 0 else 0) for k in range(num_lut)]
    tables_zero = [random_table(rng, 4000, -UNITY // 2 if k == 0 else 0) for k in range(num_lut)]
    load_bank(case, 1, tables_one, 1)
    mark_segment(case, 0, 1)
    case.token(0, Settings(num_lut, UNITY, random_delays(rng, num_lut), 0), flip_bank=1)
    load_bank(case, 0, tables_zero, 2)
    mark_segment(case, 60, 2)
    case.flip(101, 0)
    case.token(201, Settings(num_lut, 0x5000, random_delays(rng, num_lut), 0), flip_bank=1)
    case.flip(303, 0)
    case.flip(405, 1)
    samples = random_samples(rng, 2 * num_pairs, 20000)
    case.finish(samples)
    return case


def case_refuse(num_lut, rng):
    num_pairs = 400
    case = Case("refuse", num_lut, rng, num_pairs)
    lut = int(rng.integers(0, num_lut))
    load_bank(case, 1, identity_tables(num_lut, lut), 1)
    mark_segment(case, 0, 1)
    delays = random_delays(rng, num_lut)
    delays[lut] = (CENTRE, CENTRE)
    case.token(0, Settings(num_lut, UNITY, delays, 0), flip_bank=1)

    # bank 1 is active and read, bank 0 is idle
    junk = int.from_bytes(rng.bytes(16), "little")
    target = 256 * 1 + 16 * lut + 5
    idle = 256 * 0 + 16 * lut + 5
    case.write(2, target, junk, 0xF, refused=True)
    case.write(2, idle, junk, 0xF, control=CTL_OWNER, refused=True)
    case.write(2, idle, junk, 0xF, control=CTL_BUSY, refused=True)
    case.write(2, idle, junk, 0x3, control=CTL_BANK, refused=True)
    case.write(2, target, junk, 0xF, control=CTL_BANK, refused=True)
    missing = 256 * 0 + 16 * num_lut + 2
    case.write(2, missing, junk, 0xF, refused=True)
    case.read(2, missing, refused=True)
    case.read(2, target)
    half_gain = [(UNITY // 2, 0)] * ENTRIES
    zero = [(0, 0)] * ENTRIES
    load_bank(case, 0, [half_gain if k == lut else zero for k in range(num_lut)], 2)
    mark_segment(case, 100, 2)

    # flip to bank 0 in flight: both banks refused
    case.token(200, None, flip_bank=0)
    case.write(3, target, junk, 0xF, refused=True)
    case.write(3, idle, junk, 0xF, refused=True)
    case.read(3, idle)
    mark_segment(case, 205, 3)

    # after the flip has passed, bank 1 is idle again
    case.write(4, 256 + 16 * lut + 7, pack_entry((UNITY, 0)) * 0x1_00000001_00000001_00000001, 0xF)
    case.write(4, idle, junk, 0xF, refused=True)
    mark_segment(case, 300, 4)

    # path reset refuses everything
    case.write(FINAL_SEGMENT, target, junk, 0xF, control=CTL_RESET, refused=True)
    case.read(FINAL_SEGMENT, target, control=CTL_RESET, refused=True)
    case.read(FINAL_SEGMENT, target)
    case.read(FINAL_SEGMENT, idle)
    samples = random_samples(rng, 2 * num_pairs, 32767)
    case.finish(samples)
    return case


def case_scale(num_lut, rng):
    num_pairs = 480
    case = Case("scale", num_lut, rng, num_pairs)
    case.min_stall = 40
    tables = [random_table(rng, 16000, UNITY if k % 4 == 0 else 0) for k in range(num_lut)]
    load_bank(case, 1, tables, 1)
    mark_segment(case, 0, 1)

    # every envelope delay of the window is in use
    envelope = list(rng.permutation(8)) + list(rng.integers(0, 8, size=num_lut - 8))
    delays = [(int(rng.integers(0, 8)), int(e)) for e in envelope]
    scales = [int(rng.integers(0x1000, 0x3000)), int(rng.integers(0x5000, 0x8000)),
              int(rng.integers(0x1800, 0x3800)), int(rng.integers(0xA000, 0x10000)),
              int(rng.integers(0x0800, 0x2000)), int(rng.integers(0x3000, 0x5000))]
    case.token(0, Settings(num_lut, scales[0], delays, 0), flip_bank=1)
    changes = [73, 150, 231, 312, 393]
    for pair, scale in zip(changes[:3], scales[1:4]):
        case.token(pair, Settings(num_lut, scale, delays, 0))
    # a commit that changes nothing
    case.token(270, Settings(num_lut, scales[3], delays, 0))
    for pair, scale in zip(changes[3:], scales[4:]):
        case.token(pair, Settings(num_lut, scale, delays, 0))
    samples = random_samples(rng, 2 * num_pairs, 32767)
    case.finish(samples)
    check_scale(case, tables, [2 * pair for pair in changes])
    return case


def scale_result(case, tables, per_source):
    """u of a case whose bypass is clear, from NumPy arrays

    The LUT index of output n is formed with the scale in force for n, or
    with the scale of the source sample when per_source is set.
    """
    count = len(case.samples)
    pad = CENTRE
    i_part = np.concatenate([np.zeros(pad, np.int64), case.samples[:, 0], np.zeros(pad, np.int64)])
    q_part = np.concatenate([np.zeros(pad, np.int64), case.samples[:, 1], np.zeros(pad, np.int64)])
    power = i_part * i_part + q_part * q_part

    # nearest integer to the square root, from 4 s against odd squares
    mag = np.floor(np.sqrt(power.astype(np.float64)) + 0.5).astype(np.int64)
    mag -= (mag > 0) & ((2 * mag - 1) ** 2 > 4 * power)
    mag += (2 * mag + 1) ** 2 <= 4 * power

    scale = np.zeros(count + 2 * pad, dtype=np.int64)
    group = 0
    for p in range(case.num_pairs):
        if case.pair_sb[p] & SB_TOK:
            group = case.pair_group[p]
        scale[pad + 2 * p:pad + 2 * p + 2] = case.groups[group].scale
    delays = case.groups[case.pair_group[0]].delays
    bank = case.pair_bank[-1]
    assert all(case.pair_bank[p] == bank for p in range(case.num_pairs))
    assert all(not case.groups[case.pair_group[p]].bypass for p in range(case.num_pairs))
    assert all(case.groups[case.pair_group[p]].delays == delays for p in range(case.num_pairs))

    output = np.arange(count) + pad
    total_re = np.zeros(count, dtype=np.int64)
    total_im = np.zeros(count, dtype=np.int64)
    for k, (m, e) in enumerate(delays):
        source = output + CENTRE - e
        used = scale[source] if per_source else scale[output]
        position = np.minimum((mag[source] * used + 4096) // 8192, 65535)
        position[(source < pad) | (source >= count + pad)] = 0
        j = position // 1024
        frac = position % 1024
        table = np.array(tables[k] + [tables[k][-1]], dtype=np.int64)
        a, b = table[j], table[j + 1]
        gain = a + (frac[:, None] * (b - a) + 512) // 1024
        s_i = i_part[output + CENTRE - m]
        s_q = q_part[output + CENTRE - m]
        total_re += s_i * gain[:, 0] - s_q * gain[:, 1]
        total_im += s_i * gain[:, 1] + s_q * gain[:, 0]
    return np.clip(np.stack([(total_re + 8192) // 16384, (total_im + 8192) // 16384], axis=1),
                   -32768, 32767)


def check_scale(case, tables, change_samples):
    """second calculation of the scale case, and proof that it sees the window"""
    expected = scale_result(case, tables, per_source=False)
    assert np.array_equal(case.expected, expected), "the two calculations of the scale case differ"
    mixed = scale_result(case, tables, per_source=True)
    for first in change_samples:
        near = slice(first - CENTRE, first + CENTRE)
        assert not np.array_equal(mixed[near], expected[near]), \
            f"the scale change at sample {first} does not reach the output"
    far = np.ones(len(expected), dtype=bool)
    for first in change_samples:
        far[first - CENTRE:first + CENTRE] = False
    assert np.array_equal(mixed[far], expected[far])


CASES = {
    "identity": case_identity,
    "single": case_single,
    "multi": case_multi,
    "flip": case_flip,
    "refuse": case_refuse,
    "scale": case_scale,
}
SEEDS = [(11, 0), (23, 30)]


# build and run

@pytest.fixture(scope="module", params=[12, 8], ids=["large", "small"])
def simulator(request):
    num_lut = request.param
    options = ub.QUIET + [f"-GNUM_LUT={num_lut}"] + ub.FAST
    return num_lut, ub.build(BUILD / f"obj_lut{num_lut}", "tb_dpd", RTL, options)


@pytest.mark.parametrize("seed,stall", SEEDS, ids=[f"seed{s}" for s, _ in SEEDS])
@pytest.mark.parametrize("name", list(CASES))
def test_dpd(simulator, name, seed, stall):
    num_lut, binary = simulator
    rng = np.random.default_rng(seed * 1000 + num_lut)
    case = CASES[name](num_lut, rng)
    stall = max(stall, case.min_stall)
    directory = BUILD / f"lut{num_lut}_{name}_seed{seed}"
    case.write_files(directory)
    plusargs = [f"+dir={directory}", f"+pairs={case.num_pairs}", f"+bus={len(case.bus)}",
                f"+stall={stall}", f"+seed={seed}", f"+sat={case.expect_sat}"]
    code, log = ub.run(binary, directory, plusargs, seed)
    ub.expect_pass(code, log, PASS_LINE)


@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_dpd_reset_on_saturated_pair(simulator, offset):
    """A path reset whose first cycle advances a saturated pair into the output register, or one either side.

    That pair never appears on m_data, so DPD_SAT counts the pairs before it only.
    """
    num_lut, binary = simulator
    rng = np.random.default_rng(9000 + num_lut)
    case = case_multi(num_lut, rng)
    per_pair = case.saturated.reshape(-1, 2).sum(axis=1)
    pair = next(p for p in range(100, case.num_pairs) if per_pair[p] and not per_pair[p - 1])
    reset_at = pair + LATENCY - 1 + offset
    expected = int(per_pair[:reset_at - LATENCY + 1].sum())
    assert expected == int(per_pair[:pair].sum()) + (per_pair[pair] if offset > 0 else 0)
    directory = BUILD / f"lut{num_lut}_reset_sat_{offset + 1}"
    case.write_files(directory)
    plusargs = [f"+dir={directory}", f"+pairs={case.num_pairs}", f"+bus={len(case.bus)}", "+stall=0",
                "+seed=5", f"+sat={expected}", f"+reset={reset_at}"]
    code, log = ub.run(binary, directory, plusargs, 5)
    ub.expect_pass(code, log, PASS_LINE)
