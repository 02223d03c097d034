from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

import unit_bench as ub

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "builder" / "unit"

RTL = [
    "rtl/hdfe_fp_add.v",
    "rtl/hdfe_fp_mul.v",
    "rtl/hdfe_ram_1r1w.v",
    "rtl/hdfe_lut_builder_pow.v",
    "rtl/hdfe_lut_builder_dp.v",
    "rtl/hdfe_lut_builder.v",
    "rtl/check/hdfe_lut_builder_check.sv",
    "rtl/check/hdfe_builder_ready_check.sv",
    "dv/unit/builder/tb_builder.sv",
]

PASS_LINE = "TB_BUILDER PASS"
BUILDS = {"large": (12, 40), "small": (8, 24)}
NUM_ANT = 2
ENTRIES = 64
LUT_SLOTS = 16
COEF_WORDS = 64
CYCLE_BUDGET = 8000
SMALLEST = np.float32(2.0 ** -126)


@pytest.fixture(scope="module", params=sorted(BUILDS), ids=sorted(BUILDS))
def simulator(request):
    num_lut, num_coef = BUILDS[request.param]
    options = ub.QUIET + [f"-DTB_NUM_LUT={num_lut}", f"-DTB_NUM_COEF={num_coef}"]
    return num_lut, num_coef, ub.build(BUILD / f"obj_{request.param}", "tb_builder", RTL, options)


# FP32 in the units' manner: round to nearest even, subnormals flushed to zero


def flush(x):
    x = np.asarray(x, dtype=np.float32)
    return np.where(np.abs(x) < SMALLEST, np.copysign(np.float32(0), x), x).astype(np.float32)


def f32_mul(a, b):
    with np.errstate(over="ignore", invalid="ignore"):
        return flush(flush(a) * flush(b))


def f32_add(a, b):
    with np.errstate(over="ignore", invalid="ignore"):
        return flush(flush(a) + flush(b))


def nearest_f32(value):
    """FP32 nearest to an exact fraction, ties to even."""
    guess = np.float32(float(value))
    best = None
    for candidate in (np.nextafter(guess, np.float32(0)), guess, np.nextafter(guess, np.float32(np.inf))):
        error = abs(Fraction(float(candidate)) - value)
        even = (int(candidate.view(np.uint32)) & 1) == 0
        key = (error, not even)
        if best is None or key < best[0]:
            best = (key, candidate)
    return np.float32(best[1])


def power_table(scale):
    q = nearest_f32(Fraction(256, max(scale, 1)))
    radius = f32_mul(np.arange(ENTRIES, dtype=np.float32), q)
    table = [np.ones(ENTRIES, dtype=np.float32), radius]
    for _ in range(2, 8):
        table.append(f32_mul(table[-1], radius))
    return table


def to_entry(value):
    """v * 16384 to nearest, ties to even, clamped, NaN as positive; flags of the clamped ones."""
    wide = np.asarray(value, dtype=np.float64)
    wide = np.where(np.isnan(wide), np.inf, wide)
    with np.errstate(invalid="ignore", over="ignore"):
        raw = np.rint(wide * 16384.0)
    clamped = np.clip(raw, -32768, 32767)
    return clamped.astype(np.int64), raw != clamped


def expected_tables(coefs, coef_map, live, scale, mu, num_lut):
    """New entries of every LUT and the saturation count, from the builder's specification."""
    table = power_table(scale)
    m = np.float32(mu / 32768.0)
    minus_one = np.float32(-1.0)
    result = []
    saturated = 0
    for k in range(num_lut):
        built_re = np.zeros(ENTRIES, dtype=np.float32)
        built_im = np.zeros(ENTRIES, dtype=np.float32)
        for c, field in enumerate(coef_map):
            if field & 15 != k:
                continue
            power = table[(field >> 4) & 7]
            built_re = f32_add(built_re, f32_mul(np.float32(coefs[c].real), power))
            built_im = f32_add(built_im, f32_mul(np.float32(coefs[c].imag), power))
        live_i, live_q = live[k]
        new = []
        flags = []
        for built, part in ((built_re, live_i), (built_im, live_q)):
            current = (part / 16384.0).astype(np.float32)
            difference = f32_add(built, f32_mul(minus_one, current))
            value = f32_add(current, f32_mul(m, difference))
            entries, clamped = to_entry(value)
            new.append(entries)
            flags.append(clamped)
        saturated += int(np.sum(flags[0] | flags[1]))
        result.append((new[0], new[1]))
    return result, saturated


# scenario files


def entry_word(i, q):
    return ((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF)


def f32_bits(value):
    return int(np.float32(value).view(np.uint32))


class Case:
    def __init__(self, rng, num_lut, num_coef, coef_scale=0.3, power_bias=True):
        self.rng = rng
        self.num_lut = num_lut
        self.num_coef = num_coef
        self.mirror = rng.integers(0, 1 << 32, NUM_ANT * 2 * LUT_SLOTS * ENTRIES, dtype=np.uint64)
        fields = []
        for _ in range(num_coef):
            lut = int(rng.integers(0, num_lut + 2)) if rng.random() < 0.1 else int(rng.integers(0, num_lut))
            fields.append(lut | (int(rng.integers(0, 8)) << 4))
        self.coef_map = fields
        size = coef_scale / (1.0 + np.array([(f >> 4) & 7 for f in fields])) if power_bias else coef_scale
        self.coefs = (rng.standard_normal(num_coef) + 1j * rng.standard_normal(num_coef)) * size

    def index(self, ant, bank, lut, entry):
        return ((ant * 2 + bank) * LUT_SLOTS + lut) * ENTRIES + entry

    def live(self, ant, bank):
        tables = []
        for k in range(self.num_lut):
            words = [int(self.mirror[self.index(ant, bank, k, j)]) for j in range(ENTRIES)]
            i = np.array([((w & 0xFFFF) ^ 0x8000) - 0x8000 for w in words])
            q = np.array([(((w >> 16) & 0xFFFF) ^ 0x8000) - 0x8000 for w in words])
            tables.append((i, q))
        return tables

    def write(self, directory):
        directory.mkdir(parents=True, exist_ok=True)
        (directory / "mirror.hex").write_text("".join(f"{int(w):08x}\n" for w in self.mirror))
        (directory / "map.hex").write_text("".join(f"{f:02x}\n" for f in self.coef_map))
        words = []
        for c in range(COEF_WORDS):
            if c < self.num_coef:
                value = self.coefs[c]
                words.append((f32_bits(value.imag) << 32) | f32_bits(value.real))
            else:
                words.append(int(self.rng.integers(0, 1 << 63)))
        (directory / "coef.hex").write_text("".join(f"{w:016x}\n" for w in words))


def run(binary, case, name, seed=1, **args):
    directory = BUILD / name
    case.write(directory)
    plusargs = [f"+dir={directory}"] + [f"+{key}={value}" for key, value in args.items()]
    code, log = ub.run(binary, directory, plusargs, seed)
    ub.expect_pass(code, log, PASS_LINE, forbidden=("Assertion failed", "%Error"))
    status = {}
    for line in (directory / "status.txt").read_text().splitlines():
        key, value = line.split()
        status[key] = int(value)
    out = np.array([int(line, 16) for line in (directory / "out.hex").read_text().split()
                    if not line.startswith("//")], dtype=np.uint64)
    assert len(out) == len(case.mirror)
    return status, out


def common_checks(status):
    assert status["wrong_ant"] == 0, "request to another antenna's port"
    assert status["bad_reads"] == 0, "read outside the coefficients"
    assert status["claim_gaps"] == 0, "write without the claim"
    assert status["flip_mismatch"] == 0, "flip request with the wrong epoch or bank"
    assert status["busy"] == 0 and status["claim"] == 0


def written_bank(case, out, ant, bank):
    """Words of one antenna's bank, LUTs below NUM_LUT."""
    return [[int(out[case.index(ant, bank, k, j)]) for j in range(ENTRIES)] for k in range(case.num_lut)]


def check_untouched(case, out, keep):
    """Every mirror word outside the given (antenna, bank) pairs is unchanged."""
    for ant in range(NUM_ANT):
        for bank in range(2):
            if (ant, bank) in keep:
                continue
            first = case.index(ant, bank, 0, 0)
            last = first + LUT_SLOTS * ENTRIES
            assert np.array_equal(out[first:last], case.mirror[first:last]), f"antenna {ant} bank {bank} changed"


def check_tables(case, out, ant, bank, scale, mu):
    expected, saturated = expected_tables(case.coefs, case.coef_map, case.live(ant, bank), scale, mu, case.num_lut)
    got = written_bank(case, out, ant, 1 - bank)
    for k in range(case.num_lut):
        want = [entry_word(i, q) for i, q in zip(*expected[k])]
        mismatch = [j for j in range(ENTRIES) if got[k][j] != want[j]]
        assert not mismatch, (f"lut {k} entries {mismatch[:6]}: got {[hex(got[k][j]) for j in mismatch[:3]]}"
                              f" want {[hex(want[j]) for j in mismatch[:3]]}")
    return saturated


def check_error_distribution(case, out, ant, bank, scale, mu):
    """Error of the written entries against the float64 builder of the adaptation model."""
    import hdfe_model_adapt as adapt

    kept = [(c, f & 15, (f >> 4) & 7) for c, f in enumerate(case.coef_map) if f & 15 < case.num_lut]
    table = adapt.CoefTable([(4, 4)] * case.num_lut, [(lut, power) for _, lut, power in kept])
    built = adapt.build_luts(np.array([case.coefs[c] for c, _, _ in kept]), table, max(scale, 1))
    live = case.live(ant, bank)
    got = written_bank(case, out, ant, 1 - bank)
    errors = []
    for k in range(case.num_lut):
        current = (live[k][0] + 1j * live[k][1]) / 16384.0
        exact = (current + mu / 32768.0 * (built[k] - current)) * 16384.0
        for j in range(ENTRIES):
            word = got[k][j]
            entry = complex(((word & 0xFFFF) ^ 0x8000) - 0x8000, (((word >> 16) & 0xFFFF) ^ 0x8000) - 0x8000)
            for value, want in ((entry.real, exact[j].real), (entry.imag, exact[j].imag)):
                if -32768.5 < want < 32767.5:
                    errors.append(value - want)
    errors = np.array(errors)
    assert len(errors) > 0
    # rounding to nearest leaves at most half an LSB, plus the FP32 error of the evaluation
    assert np.max(np.abs(errors)) <= 0.51, f"largest error {np.max(np.abs(errors)):.4f} LSB"
    bound = 4 * 0.29 / np.sqrt(len(errors)) + 0.005
    assert abs(np.mean(errors)) < bound, f"mean error {np.mean(errors):.4f} LSB over {len(errors)} parts"
    return np.mean(errors), np.std(errors)


# The stand-in ports answer a read 2 cycles and a write 8 cycles after taking
# it, as the bus port does. A jitter of n spreads writes over 8 - n to 8 cycles
# and reads over 1 to 2.
RANDOM_CASES = [
    # seed, scale, mu, ready percentage, response jitter
    (1, 0x4000, 0x4000, 100, 0),
    (2, 0x4000, 0x8000, 60, 3),
    (3, 0x2A3B, 0x1234, 80, 1),
    (4, 0x0000, 0x7FFF, 50, 5),
    (5, 0xFFFF, 0x0000, 100, 2),
    (6, 0x1000, 0xFFFF, 70, 0),
    (7, 0x0001, 0x4000, 90, 4),
    (8, 0x5A5A, 0x2000, 100, 0),
]


@pytest.mark.parametrize("seed,scale,mu,ready,jitter", RANDOM_CASES)
def test_builder_random(simulator, seed, scale, mu, ready, jitter):
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(seed)
    case = Case(rng, num_lut, num_coef)
    ant = seed % NUM_ANT
    bank = (seed // 2) % 2
    status, out = run(binary, case, f"l{num_lut}_random{seed}", seed=seed, scale=scale, mu=mu,
                      ant=ant, bank=bank, ready_pct=ready, jitter=jitter, pass_delay=25 + seed)
    common_checks(status)
    saturated = check_tables(case, out, ant, bank, scale, mu)
    mean, spread = check_error_distribution(case, out, ant, bank, scale, mu)
    check_untouched(case, out, {(ant, 1 - bank)})
    assert status["built"] == 1 and status["stale"] == 0 and status["saturated"] == 0
    assert status["sat_count"] == saturated
    assert status["writes"] == num_lut * 16 and status["reads"] == num_lut * 16
    assert status["refused"] == 0
    assert status["flip"] == status["done"] and status["busy_at_flip"] == 0
    assert status["release"] == status["flip"] + 1
    assert status["land"] == status["flip"] + 3
    print(f"lut {num_lut} seed {seed}: build to flip request {status['flip']} cycles, "
          f"{saturated} saturated, error mean {mean:.4f} std {spread:.4f} LSB")
    if ready == 100 and jitter == 0 and num_lut == 12:
        assert status["flip"] <= CYCLE_BUDGET


def test_builder_identity(simulator):
    """One unit coefficient at power 0 on LUT 0 and mu = 1 give the identity set."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(20)
    case = Case(rng, num_lut, num_coef)
    case.coef_map = [0] + [num_lut] * (num_coef - 1)
    case.coefs = np.zeros(num_coef, dtype=complex)
    case.coefs[0] = 1.0
    status, out = run(binary, case, f"l{num_lut}_identity", mu=0x8000, scale=0x3000)
    common_checks(status)
    got = written_bank(case, out, 0, 1)
    assert all(w == 0x00004000 for w in got[0])
    assert all(w == 0 for k in range(1, num_lut) for w in got[k])
    assert status["sat_count"] == 0 and status["built"] == 1


def test_builder_saturation(simulator):
    """Large coefficients clamp; over the limit no flip is requested, at the limit one is."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(21)
    case = Case(rng, num_lut, num_coef, coef_scale=3.0, power_bias=False)
    status, out = run(binary, case, f"l{num_lut}_sat_low", mu=0x8000, scale=0x2000, limit=10)
    common_checks(status)
    saturated = check_tables(case, out, 0, 0, 0x2000, 0x8000)
    assert saturated > 10
    assert status["sat_count"] == saturated
    assert (status["saturated"], status["built"], status["stale"]) == (1, 0, 0)
    assert status["flip"] < 0 and status["done"] > 0
    assert status["release"] == status["done"] and status["busy_at_done"] == 0
    for limit in (saturated, 0):
        status, out = run(binary, case, f"l{num_lut}_sat_limit{limit}", mu=0x8000, scale=0x2000, limit=limit)
        common_checks(status)
        assert status["sat_count"] == saturated
        assert (status["saturated"], status["built"]) == (0, 1)
        assert status["flip"] == status["done"]


@pytest.mark.parametrize("kind,label", [(0, "epoch"), (1, "bank"), (2, "busy")])
@pytest.mark.parametrize("offset", [100, 900, 1500, 3000])
def test_builder_stale(simulator, kind, label, offset):
    """An epoch or bank change, or a refused write, drops the result and stops every request."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(30 + offset)
    case = Case(rng, num_lut, num_coef)
    # writes answered in 6 to 8 cycles, reads in 1 to 2
    status, out = run(binary, case, f"l{num_lut}_stale_{label}{offset}", seed=offset,
                      event_at=offset, event_kind=kind, ready_pct=70, jitter=2)
    common_checks(status)
    assert status["done"] >= 0
    assert (status["stale"], status["built"], status["saturated"]) == (1, 0, 0)
    assert status["flip"] < 0
    assert status["after_refuse"] == 0
    if kind == 2:
        assert status["refused"] == 1
        assert status["busy_at_done"] == 0
    else:
        assert status["refused"] == 0
        assert status["late_accepts"] == 0
    if status["first_write"] >= 0:
        assert status["release"] == status["done"]
    check_untouched(case, out, {(0, 1)})


def write_position(where, num_lut):
    return {"first": 1, "middle": num_lut * 8 + 5, "last": num_lut * 16}[where]


def check_written_prefix(case, out, count, scale, mu):
    """The first count words of the idle bank hold the new entries, the rest of it is unchanged."""
    expected, _ = expected_tables(case.coefs, case.coef_map, case.live(0, 0), scale, mu, case.num_lut)
    got = written_bank(case, out, 0, 1)
    for word in range(LUT_SLOTS * ENTRIES // 4):
        k, first = divmod(4 * word, ENTRIES)
        for j in range(first, first + 4):
            if word < count:
                want = entry_word(expected[k][0][j], expected[k][1][j])
            else:
                want = int(case.mirror[case.index(0, 1, k, j)])
            value = got[k][j] if k < case.num_lut else int(out[case.index(0, 1, k, j)])
            assert value == want, f"word {word} entry {j}: {value:08x}, want {want:08x}"
    check_untouched(case, out, {(0, 1)})


def check_release_at_bound(status, writes):
    assert status["done"] >= 0 and status["flip"] < 0
    assert (status["stale"], status["built"], status["saturated"]) == (1, 0, 0)
    assert status["writes"] == writes
    assert status["refused"] == 0 and status["late_accepts"] == 0 and status["after_refuse"] == 0
    assert status["release"] == status["done"]
    assert status["busy_at_done"] == 1
    assert status["free_wait"] == 7, "busy was meant to fall exactly at the bound"


@pytest.mark.parametrize("ready", [100, 60])
@pytest.mark.parametrize("where", ["first", "middle", "last"])
def test_builder_stale_release(simulator, where, ready):
    """An epoch change in the cycle after a write is taken ends the build while the write waits its
    8 cycles, so busy falls exactly 7 cycles after done and the write completes."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(100 + ready)
    case = Case(rng, num_lut, num_coef)
    count = write_position(where, num_lut)
    status, out = run(binary, case, f"l{num_lut}_stale_release_{where}{ready}", seed=ready,
                      event_write=count, event_kind=0, ready_pct=ready)
    common_checks(status)
    check_release_at_bound(status, count)
    check_written_prefix(case, out, count, 0x4000, 0x4000)


@pytest.mark.parametrize("kind,label", [(3, "abort"), (4, "reset")])
@pytest.mark.parametrize("offset", [5, 700, 1400, 2600])
def test_builder_abort(simulator, kind, label, offset):
    """Abort and engine reset mid-build: no done, no flip, no request after, claim dropped."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(40 + offset)
    case = Case(rng, num_lut, num_coef)
    # writes answered in 5 to 8 cycles, reads in 1 to 2
    status, out = run(binary, case, f"l{num_lut}_{label}{offset}", seed=offset,
                      event_at=offset, event_kind=kind, ready_pct=80, jitter=3)
    common_checks(status)
    assert status["done"] < 0 and status["flip"] < 0
    assert status["late_accepts"] == 0
    assert status["refused"] == 0
    check_untouched(case, out, {(0, 1)})
    if offset > 1400:
        assert status["first_write"] >= 0, "abort was meant to land mid-write"


@pytest.mark.parametrize("mode,label", [(0, "landed"), (1, "refused"), (2, "refused_at_once"), (3, "held")])
def test_builder_claim(simulator, mode, label):
    """The claim runs from the first write through the flip request cycle, whatever the flip does."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(50 + mode)
    case = Case(rng, num_lut, num_coef)
    status, out = run(binary, case, f"l{num_lut}_claim_{label}", flip_mode=mode, flip_delay=17,
                      pass_delay=90)
    common_checks(status)
    check_tables(case, out, 0, 0, 0x4000, 0x4000)
    assert status["built"] == 1 and status["flip"] == status["done"]
    assert 0 <= status["first_write"] < status["flip"]
    assert status["busy_at_flip"] == 0
    assert status["release"] == status["flip"] + 1
    if mode == 0:
        assert status["land"] == status["flip"] + 17
    else:
        assert status["land"] < 0


def test_builder_next_start(simulator):
    """Busy is low in the flip request cycle, and the next cycle starts the other antenna while the flip waits."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(55)
    case = Case(rng, num_lut, num_coef)
    status, out = run(binary, case, f"l{num_lut}_next_start", flip_mode=3, second=1)
    common_checks(status)
    assert status["busy_at_flip"] == 0 and status["release"] == status["flip"] + 1
    assert status["second_start"] == status["flip"] + 1
    assert status["land"] < 0, "the first flip was meant to stay pending"
    assert status["second_done"] > status["second_start"]
    assert status["second_flip"] == status["second_done"] and status["flips"] == 2
    assert status["built"] == 1 and status["stale"] == 0 and status["refused"] == 0
    assert status["writes"] == 2 * num_lut * 16 and status["reads"] == 2 * num_lut * 16
    second_bank = status["second_bank"]
    check_tables(case, out, 0, 0, 0x4000, 0x4000)
    check_tables(case, out, 1, second_bank, 0x4000, 0x4000)
    check_untouched(case, out, {(0, 1), (1, 1 - second_bank)})


@pytest.mark.parametrize("where", ["first", "last"])
def test_builder_budget(simulator, where):
    """Every coefficient on one LUT, with no overlap of evaluation and writing, stays in budget."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(60)
    case = Case(rng, num_lut, num_coef)
    lut = 0 if where == "first" else num_lut - 1
    case.coef_map = [lut | ((c % 8) << 4) for c in range(num_coef)]
    status, out = run(binary, case, f"l{num_lut}_budget_{where}", scale=0x3000, mu=0x6000)
    common_checks(status)
    check_tables(case, out, 0, 0, 0x3000, 0x6000)
    print(f"lut {num_lut} all coefficients on lut {lut}: flip request after {status['flip']} cycles")
    assert status["built"] == 1
    assert status["flip"] <= CYCLE_BUDGET


PORT_RTL = RTL + ["rtl/hdfe_ram_sp.v", "rtl/hdfe_dpd_lut_port.v"]


@pytest.fixture(scope="module", params=sorted(BUILDS), ids=sorted(BUILDS))
def port_simulator(request):
    """The same testbench with the real LUT ports and random bus traffic beside the builder."""
    num_lut, num_coef = BUILDS[request.param]
    options = ub.QUIET + [f"-DTB_NUM_LUT={num_lut}", f"-DTB_NUM_COEF={num_coef}", "-DTB_REAL_PORT"]
    return num_lut, num_coef, ub.build(BUILD / f"obj_{request.param}_port", "tb_builder", PORT_RTL, options)


def check_datapath(case, out, directory, ant, bank):
    """Datapath words of every written LUT hold each entry and its upper neighbour."""
    words = [int(line, 16) for line in (directory / "dp.hex").read_text().split()]
    for k in range(case.num_lut):
        entries = [int(out[case.index(ant, bank, k, j)]) for j in range(ENTRIES)]
        for j in range(ENTRIES):
            want = (entries[min(j + 1, ENTRIES - 1)] << 32) | entries[j]
            got = words[k * 128 + 64 * bank + j]
            assert got == want, f"lut {k} datapath word {j}: {got:016x}, mirror gives {want:016x}"


@pytest.mark.parametrize("seed,bus", [(71, 0), (72, 30), (73, 80)])
def test_builder_real_port(port_simulator, seed, bus):
    num_lut, num_coef, binary = port_simulator
    rng = np.random.default_rng(seed)
    case = Case(rng, num_lut, num_coef)
    ant = seed % NUM_ANT
    bank = (seed // 2) % 2
    scale = int(rng.integers(0x1000, 0x8000))
    mu = int(rng.integers(0, 0x10000))
    name = f"l{num_lut}_port{seed}"
    status, out = run(binary, case, name, seed=seed, scale=scale, mu=mu, ant=ant, bank=bank,
                      bus_pct=bus, pass_delay=30)
    common_checks(status)
    saturated = check_tables(case, out, ant, bank, scale, mu)
    check_untouched(case, out, {(ant, 1 - bank)})
    check_datapath(case, out, BUILD / name, ant, 1 - bank)
    assert status["built"] == 1 and status["sat_count"] == saturated
    assert status["refused"] == 0
    assert status["bus_writes_ok"] == 0, "a bus write reached a bank the engine owns"
    assert status["bus_answers"] == status["bus_sent"]
    if bus:
        assert status["bus_sent"] > 100
    if num_lut == 12:
        assert status["flip"] <= CYCLE_BUDGET + 2 * status["bus_answers"]


@pytest.mark.parametrize("kind,offset", [(2, 1200), (3, 2000), (4, 2500), (0, 3000)],
                         ids=["busy", "abort", "reset", "epoch"])
def test_builder_real_port_halt(port_simulator, kind, offset):
    """Refused write, abort, engine reset and epoch change with the real ports under bus traffic."""
    num_lut, num_coef, binary = port_simulator
    rng = np.random.default_rng(80 + kind)
    case = Case(rng, num_lut, num_coef)
    status, out = run(binary, case, f"l{num_lut}_port_halt{kind}", seed=kind + 1, event_at=offset,
                      event_kind=kind, bus_pct=40)
    common_checks(status)
    assert status["flip"] < 0
    assert status["after_refuse"] == 0
    assert status["bus_writes_ok"] == 0
    assert status["first_write"] >= 0
    if kind == 2:
        assert status["refused"] == 1 and status["stale"] == 1
    else:
        assert status["late_accepts"] == 0 and status["refused"] == 0
    if kind in (3, 4):
        assert status["done"] < 0
    check_untouched(case, out, {(0, 1)})


@pytest.mark.parametrize("bus", [0, 40])
@pytest.mark.parametrize("where", ["middle", "last"])
def test_builder_real_port_release(port_simulator, where, bus):
    """The stale end with a write waiting, on the real LUT ports, whose writes take the full 8 cycles."""
    num_lut, num_coef, binary = port_simulator
    rng = np.random.default_rng(110 + bus)
    case = Case(rng, num_lut, num_coef)
    count = write_position(where, num_lut)
    status, out = run(binary, case, f"l{num_lut}_port_release_{where}{bus}", seed=bus + 1,
                      event_write=count, event_kind=0, bus_pct=bus)
    common_checks(status)
    check_release_at_bound(status, count)
    assert status["bus_writes_ok"] == 0
    check_written_prefix(case, out, count, 0x4000, 0x4000)


@pytest.mark.parametrize("mu", [0x0000, 0x4000, 0x8000])
def test_builder_overflow(simulator, mu):
    """Infinite and NaN values clamp by sign, a NaN as positive, and count as saturated."""
    num_lut, num_coef, binary = simulator
    rng = np.random.default_rng(90)
    case = Case(rng, num_lut, num_coef)
    case.coefs[:3] = [1e12 + 1e11j, -1e12 - 1e11j, -3e12 + 1e12j]
    case.coef_map[:3] = [0x70, 0x70, 0x71]
    status, out = run(binary, case, f"l{num_lut}_overflow{mu}", scale=1, mu=mu)
    common_checks(status)
    saturated = check_tables(case, out, 0, 0, 1, mu)
    assert status["sat_count"] == saturated > 0
