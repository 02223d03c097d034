import math
import random
from pathlib import Path

import pytest

import unit_bench as ub

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "cfr"

RTL = [
    "rtl/hdfe_cfr_stage.v",
    "rtl/hdfe_cfr_detect.v",
    "rtl/hdfe_cfr_rsqrt.v",
    "rtl/hdfe_cfr_newton.v",
    "rtl/hdfe_cfr_excess.v",
    "rtl/hdfe_cfr_gen.v",
    "rtl/hdfe_cfr_pulse_mem.v",
    "rtl/hdfe_cfr_delay.v",
    "rtl/hdfe_tx_ingress.v",
    "rtl/hdfe_ram_sp.v",
    "rtl/hdfe_ram_1r1w.v",
    "rtl/check/hdfe_cfr_check.sv",
    "rtl/check/hdfe_ingress_check.sv",
    "dv/unit/cfr/tb_cfr_stage.sv",
]

LATENCY = 192
GENS = 8
TAPS = 256
SB_SOS, SB_TOK, SB_FLIP, SB_FORCE = 1, 4, 8, 16
PASS_LINE = "TB PASS"
DEFAULT_SETTINGS = (0x7FFF, 0, 0, 0)


# reference arithmetic of the stage

def sat16(value):
    return max(-32768, min(32767, value))


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def seed(index):
    return math.floor(16384 * math.sqrt(64 / (index + 0.5)) + 0.5)


def newton(u, y):
    a1 = u * y
    b = (a1 >> 15) + ((a1 >> 14) & 1)
    a2 = b * y
    c = (a2 >> 14) + ((a2 >> 13) & 1)
    h = (98304 - c + 1) >> 1
    a3 = y * h
    return (a3 >> 15) + ((a3 >> 14) & 1)


def excess(i, q, power, thresh):
    zeros = 32 - power.bit_length()
    shift = zeros - (zeros % 2)
    normalized = power << shift
    u = min((normalized >> 16) + ((normalized >> 15) & 1), 65535)
    y = newton(u, newton(u, seed(u >> 10)))
    product = thresh * y
    e = 15 - shift // 2
    k = (product + ((1 << e) >> 1)) >> e
    g = min(max(32768 - k, 0), 32767)
    return (i * g + 16384) >> 15, (q * g + 16384) >> 15


def settings_of(thresh_word, ctrl_word):
    return (thresh_word & 0xFFFF, ctrl_word & 1, (ctrl_word >> 1) & 1, (ctrl_word >> 8) & 0xFF)


class Peak:
    def __init__(self, index, excess_value, bank, half):
        self.index = index
        self.excess = excess_value
        self.bank = bank
        self.first = max(128 - half, 0)
        self.last = min(128 + half, 255)
        self.taps = None

    def reads(self, count):
        return self.index + 26 <= count <= self.index + 58 + self.last


class Reference:
    """bit-exact stage output, allocation and bus answers for one run"""

    def __init__(self, events):
        self.events = events
        self.images = [[None] * TAPS, [None] * TAPS]
        self.misses = 0
        self.epochs = []
        self.split()

    def split(self):
        act = (0x7FFF, 0)
        working = DEFAULT_SETTINGS
        epoch = {"samples": [], "settings": [], "start": working}
        for event in self.events:
            if event[0] == "C":
                act = (event[1], event[2])
            elif event[0] == "X":
                sb, data = event[1], event[2]
                if sb & SB_TOK or not epoch["samples"]:
                    working = settings_of(*act)
                epoch["samples"].append((sb, data))
                epoch["settings"].append(working)
            elif event[0] == "Z":
                if event[2]:
                    # taken in the first cycle of the reset, so neither processed nor loaded
                    epoch["samples"].pop()
                    epoch["settings"].pop()
                    working = epoch["settings"][-1] if epoch["settings"] else epoch["start"]
                self.epochs.append(epoch)
                epoch = {"samples": [], "settings": [], "start": working}
        self.epochs.append(epoch)

    def peaks(self, epoch):
        samples = epoch["samples"]
        power = [signed16(d) ** 2 + signed16(d >> 16) ** 2 for _, d in samples]
        found = []
        # a peak is allocated on the advance that takes sample p + 25
        for n in range(len(samples) - 25):
            thresh, enable, bank, half = epoch["settings"][n]
            earlier = power[n - 1] if n > 0 else 0
            if (enable and power[n] > thresh * thresh and power[n] > earlier
                    and power[n] >= power[n + 1]):
                d = samples[n][1]
                value = excess(signed16(d), signed16(d >> 16), power[n], thresh)
                found.append(Peak(n, value, bank, half))
        return found

    def refusals(self, epoch, bank, count, tok, act_bank, rst):
        busy = any(p.bank == bank and p.reads(count) for p in self.allocated[epoch])
        work = self.working_bank(self.epochs[epoch], count)
        reasons = []
        if not rst:
            reasons.append("reset")
        if tok:
            reasons.append("token")
        if act_bank == bank:
            reasons.append("active")
        if work == bank:
            reasons.append("working")
        if busy:
            reasons.append("generator")
        return reasons

    def working_bank(self, epoch, count):
        if count == 0:
            return epoch["start"][2]
        return epoch["settings"][count - 1][2]

    def run(self, accepts, responses, data):
        """accepts: epoch, count, write, addr, wen, tok, act_bank and rst when taken,
        then count, tok, act_bank and rst in the next cycle"""
        self.allocated = [[] for _ in self.epochs]
        self.answers = []
        self.refusal_reasons = []
        pending = list(zip(accepts, responses, data))
        position = 0
        for number, epoch in enumerate(self.epochs):
            free_from = [0] * GENS
            for peak in self.peaks(epoch):
                while position < len(pending) and pending[position][0][0] <= number and (
                        pending[position][0][0] < number or pending[position][0][1] <= peak.index + 25):
                    self.bus(*pending[position])
                    position += 1
                gen = next((g for g in range(GENS) if free_from[g] <= peak.index), None)
                if gen is None:
                    self.misses += 1
                    continue
                free_from[gen] = peak.index + 34 + peak.last
                peak.taps = list(self.images[peak.bank])
                self.allocated[number].append(peak)
            while position < len(pending) and pending[position][0][0] <= number:
                self.bus(*pending[position])
                position += 1
        while position < len(pending):
            self.bus(*pending[position])
            position += 1

    def bus(self, accept, response, taps):
        epoch, count, write, addr, wen, tok, act_bank, rst = accept[:8]
        err, rdata = response
        bank = addr >> 6
        reasons = self.refusals(epoch, bank, count, tok, act_bank, rst)
        if write:
            later = self.refusals(epoch, bank, *accept[8:])
            reasons += [f"{r} when written" for r in later if r not in reasons]
        self.refusal_reasons.append(reasons)
        expected_err = 1 if reasons else 0
        assert err == expected_err, (
            f"bus {'write' if write else 'read'} of word {addr:#x} at epoch {epoch} count {count}: "
            f"err {err}, expected {expected_err} ({reasons})")
        base = 4 * (addr & 63)
        image = self.images[bank]
        if err:
            assert rdata == 0
        elif write:
            for j in range(4):
                if wen >> j & 1:
                    image[base + j] = taps[j]
            assert rdata == 0
        else:
            taps = image[base:base + 4]
            if None not in taps:
                expected = sum(t << (32 * j) for j, t in enumerate(taps))
                assert rdata == expected, f"read of word {addr:#x}: {rdata:#x}, expected {expected:#x}"

    def output(self, number):
        epoch = self.epochs[number]
        samples = epoch["samples"]
        count = len(samples)
        sum_i = [0] * count
        sum_q = [0] * count
        for peak in self.allocated[number]:
            e_i, e_q = peak.excess
            for k in range(peak.first, peak.last + 1):
                m = peak.index + k - 128
                if not 0 <= m < count:
                    continue
                tap = peak.taps[k]
                assert tap is not None, f"peak {peak.index} plays tap {k} that was never written"
                t_i, t_q = signed16(tap), signed16(tap >> 16)
                sum_i[m] += (e_i * t_i - e_q * t_q + 16384) >> 15
                sum_q[m] += (e_i * t_q + e_q * t_i + 16384) >> 15
        result = []
        for m, (_, d) in enumerate(samples):
            y_i = sat16(signed16(d) - sum_i[m]) & 0xFFFF
            y_q = sat16(signed16(d >> 16) - sum_q[m]) & 0xFFFF
            result.append((y_q << 16) | y_i)
        return result


# stimulus

def word_of(taps, addr):
    base = 4 * (addr & 63)
    return sum((taps[base + j] & 0xFFFFFFFF) << (32 * j) for j in range(4))


def pack(i, q):
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def pulse_real(width):
    taps = []
    for k in range(TAPS):
        t = (k - 128) / width
        sinc = 1.0 if t == 0 else math.sin(math.pi * t) / (math.pi * t)
        window = 0.5 + 0.5 * math.cos(math.pi * (k - 128) / 129)
        taps.append(pack(round(32767 * sinc * window), 0))
    return taps


def pulse_complex(width, turn):
    taps = []
    for k in range(TAPS):
        envelope = 0.95 * math.exp(-((k - 128) / width) ** 2)
        taps.append(pack(round(32767 * envelope * math.cos(turn * (k - 128))),
                         round(32767 * envelope * math.sin(turn * (k - 128)))))
    return taps


class Stimulus:
    def __init__(self, seed_value):
        self.rng = random.Random(seed_value)
        self.events = []

    def sample(self, sb, i, q):
        self.events.append(("X", sb, pack(sat16(i), sat16(q))))

    def noise(self, count, rms):
        for _ in range(count):
            sb = self.rng.choice([0, 0, 0, SB_SOS])
            self.sample(sb, round(self.rng.gauss(0, rms)), round(self.rng.gauss(0, rms)))

    def commit(self, thresh, enable, bank, half):
        self.events.append(("C", thresh, (half << 8) | (bank << 1) | enable))

    def token_sample(self, rms):
        sb = self.rng.choice([0, SB_SOS, SB_FLIP]) | SB_TOK
        self.sample(sb, round(self.rng.gauss(0, rms)), round(self.rng.gauss(0, rms)))

    def write_bank(self, bank, taps, wen=0xF):
        for word in range(64):
            self.bus(1, (bank << 6) | word, wen, word_of(taps, word))

    def bus(self, write, addr, wen=0xF, data=0):
        self.events.append(("B", write, addr, wen, data))

    def quiet(self):
        self.events.append(("Q",))

    def reset(self, cycles, on_take=False):
        self.events.append(("Z", cycles, int(on_take)))

    def write(self, path):
        with open(path, "w") as out:
            for event in self.events:
                fields = {
                    "X": lambda e: (1, e[1], e[2], 0, 0),
                    "C": lambda e: (2, e[1], e[2], 0, 0),
                    "B": lambda e: (3, e[1], e[2], e[3], e[4]),
                    "Q": lambda e: (4, 0, 0, 0, 0),
                    "Z": lambda e: (5, e[1], e[2], 0, 0),
                }[event[0]](event)
                out.write("%d %x %x %x %x\n" % fields)


def scenario_delay(seed_value):
    stim = Stimulus(seed_value)
    rms = 9000
    stim.commit(0x2000, 0, 1, 64)
    stim.noise(700, rms)
    stim.commit(0x1000, 0, 0, 128)
    stim.token_sample(rms)
    stim.noise(500, rms)
    stim.reset(6)
    stim.noise(900, rms)
    return stim


def scenario_swap(seed_value):
    stim = Stimulus(seed_value)
    rng = stim.rng
    rms = 7000
    pulse_a = pulse_real(5.0)
    pulse_b = pulse_complex(18.0, 0.2)
    pulse_c = pulse_complex(9.0, -0.35)

    # bank 1 before any commit, with a partial overwrite and readback
    stim.write_bank(1, pulse_a)
    stim.bus(1, (1 << 6) | 32, 0x5, word_of(pulse_a, 32))
    stim.bus(0, (1 << 6) | 32)
    stim.bus(0, (1 << 6) | 5)
    stim.quiet()

    stim.commit(0x4E00, 1, 1, 100)
    stim.bus(1, 0, 0xF, 0x1234)
    stim.noise(260, rms)

    # bank 0 once the forced token has left
    stim.write_bank(0, pulse_b)
    stim.noise(400, rms)
    stim.bus(0, 7)
    stim.quiet()

    # swap to bank 0 with a lone pulse of bank 1 in flight
    stim.noise(320, 1500)
    stim.sample(0, 26000, -15000)
    stim.noise(2, 1500)
    stim.commit(0x4C00, 1, 0, 128)
    stim.token_sample(rms)
    for n in range(600):
        if n % 9 == 4:
            stim.bus(1, (1 << 6) | rng.randrange(64), 0xF, word_of(pulse_c, rng.randrange(64)))
        if n % 23 == 0:
            stim.bus(rng.randrange(2), rng.randrange(128), rng.randrange(16),
                     rng.getrandbits(128))
        stim.noise(1, rms)
    stim.quiet()
    stim.write_bank(1, pulse_c)
    stim.quiet()

    # disable, then enable on bank 1 with a short pulse
    stim.commit(0x4C00, 0, 0, 128)
    stim.token_sample(rms)
    stim.noise(300, rms)
    stim.commit(0x4800, 1, 1, 20)
    stim.token_sample(rms)
    stim.noise(500, rms)

    # path reset with pulses in flight, then a swap back to bank 0
    stim.reset(5)
    stim.noise(400, rms)
    stim.commit(0x4A00, 1, 0, 60)
    stim.token_sample(rms)
    stim.noise(700, rms)
    return stim


def scenario_cluster(seed_value):
    stim = Stimulus(seed_value)
    stim.write_bank(1, pulse_real(4.0))
    stim.quiet()
    stim.commit(0x4000, 1, 1, 128)
    stim.sample(0, 0, 0)
    for n in range(1, 1200):
        if 300 <= n < 360 and n % 5 == 0:
            stim.sample(0, 29000 - 40 * (n - 300), 1000)
        else:
            stim.sample(0, 0, 0)
    return stim


def scenario_flow(seed_value):
    stim = Stimulus(seed_value)
    stim.commit(0x3000, 0, 0, 128)
    stim.noise(1500, 9000)
    return stim


SCENARIOS = {
    "delay": (scenario_delay, {"STALL": 50, "GAP": 30, "STROBE": 40, "CHECK_DELAY": 1}),
    "flow": (scenario_flow, {"STROBE": 25, "CHECK_DELAY": 1, "NO_BUBBLE": 1}),
    "swap": (scenario_swap, {"STALL": 30, "GAP": 20, "STROBE": 100}),
    "swap_full_rate": (scenario_swap, {"STROBE": 100}),
    "cluster": (scenario_cluster, {}),
    "cluster_stalled": (scenario_cluster, {"STALL": 40, "GAP": 20}),
}


# build and run

def build(stage):
    options = ["-Wno-fatal", f"-GSTAGE={stage}", "--timescale", "1ns/1ps"] + ub.FAST
    return ub.build(BUILD / f"obj_stage{stage}", "tb_cfr_stage", RTL, options, what="the unit test")


@pytest.fixture(scope="module")
def binaries():
    return {}


def parse_log(path):
    inputs = {}
    outputs = {}
    accepts = []
    rechecks = []
    responses = []
    dropped = []
    misses = None
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] in "IO":
            entry = (int(fields[3], 16), int(fields[4], 16))
            (inputs if fields[0] == "I" else outputs)[(int(fields[1]), int(fields[2]))] = entry
        elif fields[0] == "A":
            accepts.append((int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4], 16),
                            int(fields[5], 16), int(fields[6]), int(fields[7]), int(fields[8])))
        elif fields[0] == "P":
            rechecks.append(tuple(int(f) for f in fields[1:5]))
        elif fields[0] == "R":
            responses.append((int(fields[1]), int(fields[2], 16)))
        elif fields[0] == "D":
            dropped.append((int(fields[1]), int(fields[2])))
        elif fields[0] == "M":
            misses = int(fields[1])
    accepts = [a + r for a, r in zip(accepts, rechecks)]
    return inputs, outputs, accepts, responses, dropped, misses


def run_case(binaries, stage, name, seed_value):
    if stage not in binaries:
        binaries[stage] = build(stage)
    make, plusargs = SCENARIOS[name]
    stim = make(seed_value)
    run = BUILD / f"run_stage{stage}_{name}_{seed_value}"
    run.mkdir(parents=True, exist_ok=True)
    stim.write(run / "stim.txt")
    arguments = [f"+STIM={run / 'stim.txt'}", f"+OUT={run / 'log.txt'}", f"+SEED={seed_value}"]
    arguments += [f"+{key}={value}" for key, value in plusargs.items()]
    code, log = ub.run(binaries[stage], run, arguments, seed_value, log="sim.txt")
    ub.expect_pass(code, log, PASS_LINE)

    inputs, outputs, accepts, responses, dropped, misses = parse_log(run / "log.txt")
    assert len(accepts) == len(responses)
    bus_events = [e for e in stim.events if e[0] == "B"]
    assert len(accepts) == len(bus_events)

    reference = Reference(stim.events)
    resets = [e for e in stim.events if e[0] == "Z"]
    assert dropped == [(number, len(reference.epochs[number]["samples"]))
                       for number, event in enumerate(resets) if event[2]], "reset not placed on its advance"
    data = []
    for accept, event in zip(accepts, bus_events):
        assert accept[2] == event[1] and accept[3] == event[2] and accept[4] == event[3]
        data.append([(event[4] >> (32 * j)) & 0xFFFFFFFF for j in range(4)])
    reference.run(accepts, responses, data)

    checked = 0
    for number, epoch in enumerate(reference.epochs):
        expected = reference.output(number)
        samples = epoch["samples"]
        for k, (file_sb, file_data) in enumerate(samples):
            sb, data = inputs[(number, k)]
            forced = SB_TOK | SB_FLIP | SB_FORCE if k == 0 else 0
            assert data == file_data and sb & ~2 == file_sb | forced, (
                f"epoch {number} sample {k} entered as {sb:02x} {data:08x}")
        for k in range(len(samples)):
            sb, data = outputs[(number, k)]
            m = k + 1 - LATENCY
            want = (inputs[(number, m)][0], expected[m]) if m >= 0 else (0, 0)
            assert (sb, data) == want, (
                f"epoch {number} output after sample {k}: {sb:02x} {data:08x}, "
                f"expected {want[0]:02x} {want[1]:08x}")
            checked += 1
    assert misses == reference.misses, f"miss count {misses}, expected {reference.misses}"
    return reference, checked


@pytest.mark.parametrize("seed_value", [1, 7])
def test_delay_when_disabled(binaries, seed_value):
    reference, checked = run_case(binaries, 0, "delay", seed_value)
    assert checked > 2000
    assert reference.misses == 0
    assert not any(reference.allocated)


@pytest.mark.parametrize("seed_value", [2])
def test_full_rate_flow(binaries, seed_value):
    reference, checked = run_case(binaries, 0, "flow", seed_value)
    assert checked == 1500


@pytest.mark.parametrize("seed_value", [3, 11, 29])
def test_bank_swap_and_bus(binaries, seed_value):
    reference, checked = run_case(binaries, 0, "swap", seed_value)
    assert checked > 3000
    reasons = reference.refusal_reasons
    assert any(r == ["generator"] for r in reasons), "no access refused by a generator alone"
    assert any(r == [] for r in reasons)
    assert any("token" in r for r in reasons)
    assert any("active" in r for r in reasons)

    # a pulse of bank 1 still playing after the swap token to bank 0
    epoch = reference.epochs[0]
    swap = next(n for n in range(1, len(epoch["settings"]))
                if epoch["settings"][n][2] == 0 and epoch["settings"][n - 1][2] == 1)
    assert any(p.bank == 1 and p.index < swap <= p.index + p.last - 128
               for p in reference.allocated[0])
    assert any(p.bank == 0 and p.index >= swap for p in reference.allocated[0])


@pytest.mark.parametrize("seed_value", [17])
def test_bank_swap_full_rate(binaries, seed_value):
    reference, checked = run_case(binaries, 0, "swap_full_rate", seed_value)
    assert checked > 3000
    assert any(r == ["generator"] for r in reference.refusal_reasons)


@pytest.mark.parametrize("name", ["cluster", "cluster_stalled"])
def test_cluster_misses(binaries, name):
    reference, _ = run_case(binaries, 0, name, 5)
    assert reference.misses == 4
    assert len(reference.allocated[0]) == GENS


@pytest.mark.parametrize("seed_value", [13])
def test_second_stage_words(binaries, seed_value):
    reference, checked = run_case(binaries, 1, "swap", seed_value)
    assert checked > 3000
    assert reference.allocated[0]


# excess at the ends of its range: a zero threshold gives T / |x| = 0, so G clamps at 32767, and a peak
# just above its threshold gives T / |x| above one after rounding, so G clamps at 0
ZERO_THRESHOLD_PEAKS = [(1, 0), (1, -1), (-1, 1), (32767, 255), (-32768, -32768), (12000, -5000), (-3, 2)]
EDGE_THRESHOLD = 248
EDGE_PEAKS = [(248, 1), (-248, 1), (1, -248)]


def scenario_excess(seed_value):
    stim = Stimulus(seed_value)
    stim.write_bank(1, pulse_complex(6.0, 0.3))
    stim.quiet()
    stim.commit(0, 1, 1, 16)
    stim.sample(0, 0, 0)
    for i, q in ZERO_THRESHOLD_PEAKS:
        for _ in range(40):
            stim.sample(0, 0, 0)
        stim.sample(0, i, q)
    for _ in range(200):
        stim.sample(0, 0, 0)
    stim.commit(EDGE_THRESHOLD, 1, 1, 16)
    stim.sample(SB_TOK, 0, 0)
    for i, q in EDGE_PEAKS:
        for _ in range(40):
            stim.sample(0, 0, 0)
        stim.sample(0, i, q)
    for _ in range(300):
        stim.sample(0, 0, 0)
    return stim


SCENARIOS["excess"] = (scenario_excess, {"STROBE": 50})
SCENARIOS["excess_stalled"] = (scenario_excess, {"STALL": 85, "GAP": 5})


@pytest.mark.parametrize("name", ["excess", "excess_stalled"])
def test_excess_limits(binaries, name):
    """G = 1 - T / |x| clamped to 32767 for a zero threshold and to 0 just above a threshold, bit for bit."""
    reference, checked = run_case(binaries, 0, name, 19)
    assert checked == len(reference.epochs[0]["samples"])
    peaks = {(signed16(reference.epochs[0]["samples"][p.index][1]),
              signed16(reference.epochs[0]["samples"][p.index][1] >> 16)): p for p in reference.allocated[0]}
    assert reference.misses == 0
    assert sorted(peaks) == sorted(ZERO_THRESHOLD_PEAKS + EDGE_PEAKS)
    for i, q in ZERO_THRESHOLD_PEAKS:
        assert peaks[(i, q)].excess == ((i * 32767 + 16384) >> 15, (q * 32767 + 16384) >> 15)
    for i, q in EDGE_PEAKS:
        assert peaks[(i, q)].excess == (0, 0)


# path reset with its first cycle on an advance, which drops the sample it takes
RESET_PEAK = 201
RESET_TOKEN = 299
OFFSETS = [-1, 0, 1]


def scenario_reset_peak(seed_value, last):
    """Peaks of 30000 on every n with n mod 6 = 3 keep all eight generators busy."""
    stim = Stimulus(seed_value)
    stim.write_bank(1, pulse_real(4.0))
    stim.quiet()
    stim.commit(0x1000, 1, 1, 128)
    for n in range(last + 1):
        stim.sample(0, 30000 if n % 6 == 3 else 100, 0)
    stim.reset(4, on_take=True)
    for _ in range(400):
        stim.sample(0, 100, 0)
    return stim


def scenario_reset_token(seed_value, last):
    """Pulses of bank 1, then a token that moves the stage to bank 0."""
    stim = Stimulus(seed_value)
    rms = 7000
    stim.write_bank(1, pulse_real(5.0))
    stim.quiet()
    stim.commit(0x4000, 1, 1, 40)
    stim.noise(250, rms)
    stim.write_bank(0, pulse_complex(9.0, 0.3))
    stim.quiet()
    stim.noise(RESET_TOKEN - 250, rms)
    stim.commit(0x4000, 1, 0, 40)
    if last >= RESET_TOKEN:
        stim.token_sample(rms)
    stim.noise(last - RESET_TOKEN, rms)
    stim.reset(4, on_take=True)
    stim.bus(0, 64 + 5)
    stim.bus(0, 5)
    stim.quiet()
    stim.noise(500, rms)
    return stim


for offset in OFFSETS:
    SCENARIOS[f"reset_peak{offset}"] = (
        lambda seed_value, last=RESET_PEAK + 25 + offset: scenario_reset_peak(seed_value, last), {})
    SCENARIOS[f"reset_token{offset}"] = (
        lambda seed_value, last=RESET_TOKEN + offset: scenario_reset_token(seed_value, last), {})


@pytest.mark.parametrize("stage", [0, 1])
@pytest.mark.parametrize("offset", OFFSETS)
def test_reset_on_allocation(binaries, stage, offset):
    """Missed peak p with the first reset cycle on the advance of sample p + 24, p + 25 or p + 26."""
    reference, _ = run_case(binaries, stage, f"reset_peak{offset}", 23)
    peaks = [p.index for p in reference.peaks(reference.epochs[0])]
    assert (RESET_PEAK in peaks) == (offset > 0)
    assert len(reference.allocated[0]) == GENS
    assert RESET_PEAK not in [p.index for p in reference.allocated[0]]
    assert reference.misses == len(peaks) - GENS


@pytest.mark.parametrize("stage", [0, 1])
@pytest.mark.parametrize("offset", OFFSETS)
def test_reset_on_token(binaries, stage, offset):
    """Token that moves the stage to bank 0, with the first reset cycle on its advance or one either side."""
    reference, _ = run_case(binaries, stage, f"reset_token{offset}", 31)
    old_bank = {-1: ["active", "working"], 0: ["working"], 1: []}
    new_bank = {-1: [], 0: ["active"], 1: ["active", "working"]}
    assert reference.refusal_reasons[-2:] == [old_bank[offset], new_bank[offset]]
