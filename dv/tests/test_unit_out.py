import importlib.util
import math
import subprocess
from pathlib import Path

import numpy as np
import pytest

import unit_bench as ub

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "prot" / "out"

BENCHES = {
    "tb_hb_interp": ["rtl/hdfe_hb_interp.v", "dv/unit/out/tb_hb_interp.sv"],
    "tb_polar_clip": [
        "rtl/hdfe_polar_clip.v",
        "rtl/hdfe_clip_rsqrt.v",
        "rtl/check/hdfe_clip_check.sv",
        "dv/unit/out/tb_polar_clip.sv",
    ],
    "tb_tx_output": [
        "rtl/hdfe_tx_output.v",
        "rtl/hdfe_out_trim.v",
        "rtl/hdfe_out_step.v",
        "rtl/hdfe_out_ramp.v",
        "rtl/hdfe_out_egress.v",
        "rtl/hdfe_out_power.v",
        "rtl/hdfe_out_ovp.v",
        "rtl/hdfe_out_meter.v",
        "rtl/check/hdfe_out_check.sv",
        "dv/unit/out/tb_tx_output.sv",
    ],
}

SB_TOK, SB_FLIP, SB_FORCE = 4, 8, 16
HB_LATENCY = 13
CLIP_LATENCY = 11
OUT_LATENCY = 7
SEEDS = [(1, 0), (2, 30), (3, 60)]


def load_design():
    spec = importlib.util.spec_from_file_location(
        "hdfe_hb_design", ROOT / "rtl" / "gen" / "hdfe_hb_design.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def clamp16(value):
    return max(-32768, min(32767, value))


def to_signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def pack(i, q):
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def unpack(word):
    return to_signed16(word), to_signed16(word >> 16)


# interpolator, written from the datapath document

def interp_model(x, coefs, p):
    """pass-through and halfway sample of pair p for one component"""
    def at(n):
        return x[n] if 0 <= n < len(x) else 0

    acc = 16384 + sum(c * (at(p - i) + at(p + 1 + i)) for i, c in enumerate(coefs))
    return at(p), clamp16(acc >> 15)


# polar clip, written from the datapath document

def rsqrt_tables():
    base, slope = {}, {}
    for k in range(64, 257):
        u = (256 * k + 128) / 65536.0
        base[k] = math.floor(32768 * (u ** -0.5 + u ** -1.5 / 1024))
        slope[k] = math.ceil(1024 * u ** -1.5)
    return base, slope


def clip_model(i, q, ceil, tables):
    base, slope = tables
    m = i * i + q * q
    if m <= ceil * ceil:
        return i, q, 0
    cm = max(ceil, 1) - 1
    e = (32 - m.bit_length()) >> 1
    mn = m << (2 * e)
    h = (mn >> 16) + (1 if mn & 0xFFFF else 0)
    k, f = h >> 8, h & 255
    r = base[k] - ((slope[k] * f + 4095) >> 12)
    s = (cm * r) >> (15 - e)
    return (s * i + 32768) >> 16, (s * q + 32768) >> 16, 1


# output stage, written from the datapath document

UNITY = 1 << 32


def ramp_step(length):
    return (2 ** 32 - 1) // max(length, 1) + 1


def trim_model(i, q, trim):
    wr, wi = to_signed16(trim), to_signed16(trim >> 16)
    re = i * wr - q * wi
    im = i * wi + q * wr
    return clamp16((re + 8192) >> 14), clamp16((im + 8192) >> 14)


def ramp_apply(value, gain):
    level = (gain >> 17) + ((gain >> 16) & 1)
    return (value * level + 16384) >> 15


class OutModel:
    def __init__(self):
        self.trim = 0x4000
        self.mute = 1
        self.step = ramp_step(64)
        self.gain = 0

    def pair(self, data, sb, trim, ctrl, length):
        if sb & SB_TOK:
            self.trim = trim
            self.step = ramp_step(length)
            mute = ctrl & 1
            self.mute = (mute | self.mute) if sb & SB_FORCE else mute
        gains = []
        for _ in range(2):
            if self.mute:
                self.gain = max(self.gain - self.step, 0)
            else:
                self.gain = min(self.gain + self.step, UNITY)
            gains.append(self.gain)
        out = 0
        for lane in range(2):
            i, q = unpack(data >> (32 * lane))
            ti, tq = trim_model(i, q, self.trim)
            yi, yq = ramp_apply(ti, gains[lane]), ramp_apply(tq, gains[lane])
            out |= pack(yi, yq) << (32 * lane)
        return out


# builds and runs

@pytest.fixture(scope="module")
def binaries():
    options = ub.QUIET + ub.FAST
    return {name: ub.build(BUILD / f"obj_{name}", name, BENCHES[name], options, what="the unit benches")
            for name in BENCHES}


def run(binary, directory, args, seed, pass_line):
    code, log = ub.run(binary, directory, [f"+dir={directory}", f"+seed={seed}"] + args, seed)
    ub.expect_pass(code, log, pass_line, forbidden=("%Error", "Assertion failed"))
    return [line.split() for line in (directory / "out.hex").read_text().split("\n") if line]


def case_dir(name):
    directory = BUILD / name
    directory.mkdir(parents=True, exist_ok=True)
    return directory


# interpolator

def test_hb_include_is_current():
    result = subprocess.run(
        ["python3", str(ROOT / "rtl" / "gen" / "hdfe_hb_design.py"), "--check"],
        capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr


def test_hb_coefficients():
    coefs = load_design().design()
    assert len(coefs) == 6
    assert 2 * sum(coefs) == 32768
    assert all(abs(c) < 32768 for c in coefs)


def hb_run(binaries, name, xi, xq, sbs, seed, stall):
    directory = case_dir(f"hb_{name}_seed{seed}")
    count = len(xi)
    lines = [f"{sbs[n]:02x}{pack(xi[n], xq[n]):08x}" for n in range(count)]
    (directory / "in.hex").write_text("\n".join(lines) + "\n")
    rows = run(binaries["tb_hb_interp"], directory, [f"+samples={count}", f"+stall={stall}"],
               seed, "TB_HB_INTERP PASS")
    assert len(rows) == count
    return rows


def hb_check(rows, xi, xq, sbs, coefs):
    for k, (sb, data) in enumerate(rows):
        p = k - HB_LATENCY
        word = int(data, 16)
        got = unpack(word) + unpack(word >> 32)
        pass_i, mid_i = interp_model(xi, coefs, p)
        pass_q, mid_q = interp_model(xq, coefs, p)
        expect = (pass_i, pass_q, mid_i, mid_q)
        expect_sb = sbs[p] if p >= 0 else 0
        assert got == expect, f"pair {p}: {got} != {expect}"
        assert int(sb, 16) == expect_sb, f"pair {p}: sideband"


@pytest.mark.parametrize("seed,stall", SEEDS)
def test_hb_impulse(binaries, seed, stall):
    """impulse response against the coefficients the design script computes"""
    coefs = load_design().design()
    count = 80
    xi = [0] * count
    xq = [0] * count
    xi[10] = 32767
    xq[40] = -32768
    sbs = [0] * count
    sbs[10] = SB_TOK
    rows = hb_run(binaries, "impulse", xi, xq, sbs, seed, stall)

    # the response itself, read straight off the log
    response_i = []
    for k in range(10 + HB_LATENCY - 6, 10 + HB_LATENCY + 6):
        word = int(rows[k][1], 16)
        response_i += [to_signed16(word), to_signed16(word >> 32)]
    expect = [0] * 24
    design = load_design()
    taps = design.impulse_response(coefs)
    centre = 2 * len(coefs) - 1
    for t, h in enumerate(taps):
        index = t - centre + 12
        if 0 <= index < 24:
            expect[index] = (int(round(h * 2 ** 15)) * 32767 + 16384) >> 15
    assert response_i == expect

    hb_check(rows, xi, xq, sbs, coefs)


@pytest.mark.parametrize("seed,stall", SEEDS)
def test_hb_random(binaries, seed, stall):
    """random and full-scale samples, so the rounding and saturation are both hit"""
    coefs = load_design().design()
    rng = np.random.default_rng(seed)
    count = 4000
    xi = [int(v) for v in rng.integers(-32768, 32768, count)]
    xq = [int(v) for v in rng.integers(-2000, 2000, count)]
    for n in range(0, count, 50):
        for j in range(6):
            if n + j < count:
                sign = 1 if j % 2 == 0 else -1
                xi[n + j] = 32767 if sign > 0 else -32768
    sbs = [int(v) for v in rng.integers(0, 32, count)]
    rows = hb_run(binaries, "random", xi, xq, sbs, seed, stall)
    hb_check(rows, xi, xq, sbs, coefs)


# polar clip

@pytest.mark.parametrize("seed,stall", SEEDS)
def test_clip_random(binaries, seed, stall):
    """random samples under random ceilings, each committed with a token"""
    tables = rsqrt_tables()
    rng = np.random.default_rng(100 + seed)
    pairs = 20000
    directory = case_dir(f"clip_seed{seed}")
    ceil = 0x7FFF
    lines, ceils, sbs, data = [], [], [], []
    for n in range(pairs):
        sb = int(rng.integers(0, 4))
        if n % 97 == 0:
            sb |= SB_TOK
            choice = rng.integers(0, 4)
            if choice == 0:
                ceil = int(rng.integers(0, 64))
            elif choice == 1:
                ceil = int(rng.integers(0, 65536))
            else:
                ceil = int(rng.integers(4096, 32768))
        word = 0
        for lane in range(2):
            shift = int(rng.integers(0, 12))
            i = int(rng.integers(-32768, 32768)) >> shift
            q = int(rng.integers(-32768, 32768)) >> shift
            if rng.integers(0, 50) == 0:
                i, q = -32768, -32768
            word |= pack(i, q) << (32 * lane)
        lines.append(f"{ceil:04x}{sb:02x}{word:016x}")
        ceils.append(ceil)
        sbs.append(sb)
        data.append(word)
    (directory / "in.hex").write_text("\n".join(lines) + "\n")
    rows = run(binaries["tb_polar_clip"], directory, [f"+pairs={pairs}", f"+stall={stall}"],
               seed, "TB_POLAR_CLIP PASS")
    assert len(rows) == pairs

    count = 0
    clipped_any = 0
    for k, (sb, word, clip_count) in enumerate(rows):
        p = k - CLIP_LATENCY
        got = int(word, 16)
        if p < 0:
            assert got == 0 and int(sb, 16) == 0
            assert int(clip_count, 16) == 0
            continue
        expect = 0
        for lane in range(2):
            i, q = unpack(data[p] >> (32 * lane))
            oi, oq, clipped = clip_model(i, q, ceils[p], tables)
            assert oi * oi + oq * oq <= ceils[p] ** 2 or not clipped
            count += clipped
            clipped_any += clipped
            expect |= pack(oi, oq) << (32 * lane)
        assert got == expect, f"pair {p}: {got:016x} != {expect:016x}"
        assert int(sb, 16) == sbs[p]
        assert int(clip_count, 16) == count, f"pair {p}: clip count"
    assert clipped_any > 1000


def test_clip_table_bound():
    """every h from 2^14 to 2^16 gives r^2 h <= 2^46"""
    base, slope = rsqrt_tables()
    for h in range(16384, 65537):
        k, f = h >> 8, h & 255
        r = base[k] - ((slope[k] * f + 4095) >> 12)
        assert r * r * h <= 2 ** 46, h
        assert 0 < r < 65536


# output stage

def out_case(rng, pairs):
    """settings change 40 pairs ahead of the token that loads them"""
    trim, ctrl, length = 0x4000, 1, 64
    pending = None
    rows = []
    events = {}
    # the first pair is forced, as after a path reset, but late enough for
    # the step divider, which has the whole path ahead of it in the block
    position = 40
    events[position] = ("force", None)
    position += 60
    while position < pairs - 100:
        kind = rng.integers(0, 3)
        if kind == 0:
            setting = (0x4000, 0, int(rng.integers(0, 300)))
        elif kind == 1:
            setting = (int(rng.integers(0, 1 << 32)), int(rng.integers(0, 2)),
                       int(rng.integers(0, 300)))
        else:
            setting = (int(rng.integers(0, 1 << 32)), 1, int(rng.integers(0, 3)))
        events[position] = ("change", setting)
        events[position + 40] = ("token", None)
        if rng.integers(0, 6) == 0:
            events[position + 41] = ("force", None)
        position += 40 + int(rng.integers(10, 400))
    for n in range(pairs):
        sb = int(rng.integers(0, 4))
        event = events.get(n)
        if event and event[0] == "change":
            pending = event[1]
            trim, ctrl, length = pending
        elif event and event[0] == "token":
            sb |= SB_TOK | (SB_FLIP if rng.integers(0, 2) else 0)
        elif event and event[0] == "force":
            sb |= SB_TOK | SB_FLIP | SB_FORCE
        word = 0
        for lane in range(2):
            i = int(rng.integers(-32768, 32768))
            q = int(rng.integers(-32768, 32768))
            word |= pack(i, q) << (32 * lane)
        rows.append((trim, ctrl, length, sb, word))
    return rows


@pytest.mark.parametrize("seed,stall", SEEDS)
def test_output_stage(binaries, seed, stall):
    rng = np.random.default_rng(200 + seed)
    pairs = 8000
    case = out_case(rng, pairs)
    directory = case_dir(f"out_seed{seed}")
    lines = [f"{0:08x}{0:08x}{t:08x}{c:08x}{length:08x}{sb:02x}{w:016x}"
             for t, c, length, sb, w in case]
    (directory / "in.hex").write_text("\n".join(lines) + "\n")
    rows = run(binaries["tb_tx_output"], directory,
               [f"+pairs={pairs}", f"+stall={stall}", f"+ready={stall}"],
               seed, "TB_TX_OUTPUT PASS")

    model = OutModel()
    expect = [0] * OUT_LATENCY
    exits = [(0, 0)] * OUT_LATENCY
    for trim, ctrl, length, sb, word in case:
        expect.append(model.pair(word, sb, trim, ctrl, length))
        exits.append((1 if sb & SB_TOK else 0, 1 if sb & SB_FLIP else 0))
    beats = [row for row in rows if row[0] == "beat"]
    pushes = [row for row in rows if row[0] == "push"]
    assert len(pushes) == pairs
    assert len(beats) >= pairs - 8
    for k, row in enumerate(pushes):
        assert (int(row[1]), int(row[2])) == exits[k], f"push {k}: exit pulses"
    for k, row in enumerate(beats):
        assert int(row[1], 16) == expect[k], f"beat {k}: {row[1]} != {expect[k]:016x}"
    nonzero = sum(1 for value in expect if value)
    assert nonzero > pairs // 4



# overpower shutdown and power meter, written from the datapath and
# interface documents

SHUT_DELAY = 10
SHUT_STEP = 1 << 27
FIRE_STAGE = 5
METER_STAGE = 3
BINS = 8


def pair_powers(word):
    powers = []
    for lane in range(2):
        i, q = unpack(word >> (32 * lane))
        powers.append(i * i + q * q)
    return powers


def prot_model(rows, clear_at):
    """Output pairs by push index m, with the shutdown.

    Input pair i is pushed as pair i + OUT_LATENCY. The bench clears the
    fault in the cycle of push clear_at, while the ramp takes pair
    clear_at + 4, so pairs from clear_at + 5 on see the fault clear.
    """
    count = len(rows) + OUT_LATENCY
    out = [0] * count
    power = np.zeros(2 * count, dtype=np.int64)
    fire = [False] * count
    fault_seen = [False] * count
    settings = [(0, 0)] * count
    thresh, exponent = 0, 0
    for m in range(OUT_LATENCY, count):
        ovp_ctrl, ovp_thresh, _, _, _, sb, _ = rows[m - OUT_LATENCY]
        if sb & SB_TOK:
            thresh, exponent = ovp_thresh, min(ovp_ctrl & 7, 6)
        settings[m] = (thresh, exponent)

    trim, mute, step, gain = 0x4000, 1, ramp_step(64), 0
    shut, fault = False, False
    for r in range(OUT_LATENCY, count):
        # the fault register in the cycle the ramp takes pair r
        if r - SHUT_DELAY >= 0 and fire[r - SHUT_DELAY]:
            fault = True
        elif clear_at is not None and r == clear_at + 5:
            fault = False
        fault_seen[r] = fault
        if fault:
            shut = True

        _, _, t, c, length, sb, word = rows[r - OUT_LATENCY]
        if sb & SB_TOK:
            trim = t
            step = ramp_step(length)
            loaded = c & 1
            mute = (loaded | mute) if sb & SB_FORCE else loaded
        if shut:
            mute = 1
        use = SHUT_STEP if shut else step
        before = gain
        gains = []
        for _ in range(2):
            gain = max(gain - use, 0) if mute else min(gain + use, UNITY)
            gains.append(gain)
        value = 0
        for lane in range(2):
            i, q = unpack(word >> (32 * lane))
            ti, tq = trim_model(i, q, trim)
            value |= pack(ramp_apply(ti, gains[lane]), ramp_apply(tq, gains[lane])) << (32 * lane)
        out[r] = value
        power[2 * r:2 * r + 2] = pair_powers(value)

        thresh_r, exponent_r = settings[r]
        if thresh_r:
            width = 1 << exponent_r
            for n in (2 * r, 2 * r + 1):
                if int(power[max(0, n - width + 1):n + 1].sum()) >= thresh_r * width:
                    fire[r] = True

        # shut state for pair r + 1
        fire_now = r - 9 >= 0 and fire[r - 9]
        shut = fire_now or fault or (shut and before != 0)
    return out, fire, fault_seen, power


def meter_windows(power, length, pushes):
    """Every window the meter closes before the bench stops advancing."""
    windows = []
    start = 0
    total = 2 * pushes
    while start + length <= total:
        last = start + length - 1
        pair = last // 2
        if pair + METER_STAGE < pushes:
            windows.append((pair, start, last))
        start += length
    return windows


def ovp_rows(rng, pairs):
    """Moderate noise with full-scale bursts, 6 pairs of sideband noise."""
    rows = []
    for n in range(pairs):
        word = 0
        burst = (n % 1500) in range(1200, 1200 + int(rng.integers(2, 30)))
        scale = 32767 if burst else 6000
        for lane in range(2):
            i = int(rng.integers(-scale, scale + 1))
            q = int(rng.integers(-scale, scale + 1))
            word |= pack(i, q) << (32 * lane)
        rows.append([0, 0, 0x4000, 1, 64, int(rng.integers(0, 4)), word])
    return rows


def place_tokens(rows, tokens):
    """Give every token its settings in the rows the bench shows as the active group.

    The bench's active group follows the waiting input pair, so a token at
    input pair i needs its settings from about 34 pairs ahead (the step
    divider) to i + 7 (the egress). tokens maps a pair to (settings, forced).
    """
    order = sorted(tokens)
    previous = None
    for index, pair in enumerate(order):
        settings, forced = tokens[pair]
        low = pair - 40 if previous is None else max(previous + 8, pair - 40)
        later = order[index + 1] if index + 1 < len(order) else len(rows)
        for n in range(low, later):
            if n < len(rows):
                rows[n][:5] = list(settings)
        rows[pair][5] |= SB_TOK | (SB_FLIP | SB_FORCE if forced else 0)
        if previous is not None:
            assert pair - previous >= 8
            if pair - previous < 48:
                assert tokens[previous][0][4] == settings[4], "close tokens need one ramp length"
        previous = pair
    return rows


def base_tokens(exponent, thresh):
    return {40: ((0, 0, 0x4000, 0, 64), True), 100: ((exponent, thresh, 0x4000, 0, 64), False)}


def run_ovp_case(binaries, name, rows, clear_at, meter_len, thresholds, seed, stall, ack, reset_at=None):
    directory = case_dir(name)
    lines = [f"{oc:08x}{ot:08x}{t:08x}{c:08x}{length:08x}{sb:02x}{w:016x}"
             for oc, ot, t, c, length, sb, w in rows]
    (directory / "in.hex").write_text("\n".join(lines) + "\n")
    args = [f"+pairs={len(rows)}", f"+stall={stall}", f"+ready={stall}",
            f"+meterlen={meter_len}", f"+ack={ack}"]
    args += [f"+ccdf{bin}={value}" for bin, value in enumerate(thresholds)]
    if clear_at is not None:
        args.append(f"+clear={clear_at}")
    if reset_at is not None:
        args.append(f"+reset={reset_at}")
    return run(binaries["tb_tx_output"], directory, args, seed, "TB_TX_OUTPUT PASS")


def check_ovp(rows, log, clear_at):
    out, fire, fault_seen, power = prot_model(rows, clear_at)
    pushes = [row for row in log if row[0] == "push"]
    beats = [int(row[1], 16) for row in log if row[0] == "beat"]
    assert len(pushes) == len(rows)
    for k, value in enumerate(beats):
        assert value == out[k], f"beat {k}: {value:016x} != {out[k]:016x}"

    # one event per fire that finds the fault clear
    expect_events = [m + FIRE_STAGE for m in range(len(fire) - 9)
                     if fire[m] and not fault_seen[m + 9] and m + FIRE_STAGE < len(rows)]
    events = [int(row[1]) for row in log if row[0] == "fire"]
    assert events == expect_events

    # every fire zeroes the output from 64 samples on until the next unmute
    for m in [e - FIRE_STAGE for e in events]:
        for k in range(m + 32, min(m + 40, len(beats))):
            assert beats[k] == 0, f"pair {k} after the fire at pair {m}"
    return out, fire, power, events


def check_meter(log, power, meter_len, thresholds, pushes):
    length = max(meter_len, 2)
    windows = {pair: (start, last) for pair, start, last in meter_windows(power, length, pushes)}
    snaps = [int(row[1]) for row in log if row[0] == "snap"]
    contents = [[int(v) for v in row[1:]] for row in log if row[0] == "window"]
    assert len(snaps) == len(contents)
    assert snaps, "no snapshot taken"
    for at, got in zip(snaps, contents):
        pair = at - METER_STAGE
        assert pair in windows, f"snapshot at push {at} closes no window"
        start, last = windows[pair]
        part = power[start:last + 1]
        expect = [length, int(part.sum()), int(part.max())]
        expect += [min(int((part >= value).sum()), 2 ** 32 - 1) for value in thresholds]
        assert got == expect, f"window {start} to {last}: {got} != {expect}"
    status = [row for row in log if row[0] == "status"][-1]
    dropped = len(windows) - len(snaps)
    assert dropped >= 0
    assert int(status[2]) == (1 if dropped else 0)


def ccdf_levels(rng):
    levels = [0, 1 << 31, (1 << 31) + 1, int(rng.integers(1, 1 << 20))]
    levels += [int(v) for v in rng.integers(1 << 24, 1 << 31, BINS - len(levels))]
    return levels


OVP_CASES = [(1, 0, 0), (2, 30, 2), (3, 60, 5), (4, 20, 6)]


@pytest.mark.parametrize("seed,stall,exponent", OVP_CASES)
def test_overpower_shutdown(binaries, seed, stall, exponent):
    """fires on bursts, ramps to zero, holds through commits until cleared and unmuted"""
    rng = np.random.default_rng(300 + seed)
    pairs = 5000
    thresh = int(rng.integers(300_000_000, 600_000_000)) >> (exponent // 3)
    tokens = base_tokens(exponent, thresh)
    data = ovp_rows(rng, pairs)
    rows = place_tokens([list(row) for row in data], tokens)
    _, fire, _, _ = prot_model(rows, None)
    first = next(m for m in range(len(fire)) if fire[m])

    # a commit lands on the firing pair and unmutes with a long ramp, another
    # lands during the shutdown ramp, a third before the clear
    on_fire = first - OUT_LATENCY
    tokens[on_fire] = ((exponent, thresh, 0x4000, 0, 5000), False)
    tokens[on_fire + 12] = ((exponent, thresh, 0x3800, 0, 5000), False)
    clear_at = first + 300
    tokens[clear_at - OUT_LATENCY - 60] = ((exponent, thresh, 0x4000, 0, 200), False)
    unmute = clear_at - OUT_LATENCY + 100
    tokens[unmute] = ((exponent, thresh, 0x4000, 0, 64), False)
    rows = place_tokens([list(row) for row in data], tokens)
    _, fire, _, _ = prot_model(rows, None)
    assert next(m for m in range(len(fire)) if fire[m]) == first

    log = run_ovp_case(binaries, f"ovp_seed{seed}", rows, clear_at, 4096, [0] * BINS,
                       seed, stall, 2)
    out, fire, power, events = check_ovp(rows, log, clear_at)
    assert len(events) >= 2
    assert events[0] == first + FIRE_STAGE

    # zero from the fire until the commit after the clear reaches the ramp
    ramp_pair = unmute + OUT_LATENCY
    assert all(out[k] == 0 for k in range(first + 26, ramp_pair))
    assert any(out[k] != 0 for k in range(ramp_pair, ramp_pair + 100))
    status = [row for row in log if row[0] == "status"][-1]
    assert int(status[1]) == 1


@pytest.mark.parametrize("seed,stall,exponent", OVP_CASES[:2])
def test_overpower_fault_cleared_early(binaries, seed, stall, exponent):
    """a fault cleared right after the fire still ramps the output to zero"""
    rng = np.random.default_rng(400 + seed)
    pairs = 3000
    tokens = base_tokens(exponent, int(rng.integers(300_000_000, 600_000_000)))
    rows = place_tokens(ovp_rows(rng, pairs), tokens)
    _, fire, _, _ = prot_model(rows, None)
    first = next(m for m in range(len(fire)) if fire[m])
    clear_at = first + FIRE_STAGE + 1
    log = run_ovp_case(binaries, f"ovp_early_seed{seed}", rows, clear_at, 4096, [0] * BINS,
                       seed, stall, 2)
    out, _, _, events = check_ovp(rows, log, clear_at)
    assert events[0] == first + FIRE_STAGE
    assert all(out[k] == 0 for k in range(first + 26, first + 1000))


METER_CASES = [(1, 0, 2, 0), (2, 25, 3, 1), (3, 50, 1001, 5), (4, 10, 4096, 40), (5, 0, 0, 0)]


@pytest.mark.parametrize("seed,stall,length,ack", METER_CASES)
def test_power_meter(binaries, seed, stall, length, ack):
    """sums, peaks and CCDF counts of every snapshot, odd and short windows included"""
    rng = np.random.default_rng(500 + seed)
    pairs = 6000
    rows = place_tokens(ovp_rows(rng, pairs), base_tokens(0, 0))
    for n in range(0, pairs, 700):
        rows[n][6] = pack(-32768, -32768) | (pack(-32768, -32768) << 32)
    thresholds = ccdf_levels(rng)
    log = run_ovp_case(binaries, f"meter_seed{seed}", rows, None, length, thresholds,
                       seed, stall, ack)
    _, _, _, power = prot_model(rows, None)
    pushes = len(rows)
    check_meter(log, power, length, thresholds, pushes)


@pytest.mark.parametrize("length", [64, 61])
@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_meter_reset_on_window_end(binaries, length, offset):
    """A path reset whose first cycle is the cycle of a window end, or one either side, with the path at full rate.

    The window ends on the third advance after its last pair, and the reset
    abandons a window that has not ended before it, so only the reset one
    cycle later lets the snapshot through.
    """
    rng = np.random.default_rng(600 + length)
    pairs = 800
    rows = place_tokens(ovp_rows(rng, pairs), base_tokens(0, 0))
    thresholds = ccdf_levels(rng)
    _, _, _, power = prot_model(rows, None)
    last_pair = next(pair for pair, _, _ in meter_windows(power, length, pairs) if pair >= 600)
    reset_at = last_pair + METER_STAGE + offset
    log = run_ovp_case(binaries, f"meter_reset_{length}_{offset + 1}", rows, None, length, thresholds,
                       11, 0, 0, reset_at=reset_at)
    assert [row for row in log if row[0] == "reset"][0][1:] == [str(reset_at), "1"]
    check_meter(log, power, length, thresholds, reset_at)
    snaps = [int(row[1]) for row in log if row[0] == "snap"]
    assert (snaps[-1] == last_pair + METER_STAGE) == (offset > 0)


def test_overpower_window_sums():
    """the running-sum form the detector uses equals the direct window sum"""
    rng = np.random.default_rng(7)
    power = rng.integers(0, (1 << 31) + 1, 4000, dtype=np.int64)
    power[:10] = 1 << 31
    modulus = 1 << 38
    running = np.concatenate(([0], np.cumsum(power))) % modulus
    for exponent in range(7):
        width = 1 << exponent
        for n in range(len(power)):
            direct = int(power[max(0, n - width + 1):n + 1].sum())
            back = running[n + 1 - width] if n + 1 - width >= 0 else 0
            assert (int(running[n + 1]) - int(back)) % modulus == direct
