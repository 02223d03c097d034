import math
import pathlib
import re
from dataclasses import dataclass, field

import numpy as np

import hdfe_model_regs as regs

ROOT = pathlib.Path(__file__).resolve().parents[2]
HB_INCLUDE = ROOT / "rtl" / "include" / "hdfe_hb_coefs.vh"

CFR_GENERATORS = 8
PULSE_TAPS = 256
PULSE_CENTRE = 128
GENERATOR_HOLD = 34
LUT_ENTRIES = 64
DPD_CENTRE = 4
UNITY_GAIN = 1 << 32
MAX_U32 = (1 << 32) - 1


def sat16(values):
    return np.clip(values, -32768, 32767)


def bit_length(values):
    powers = np.left_shift(np.int64(1), np.arange(34, dtype=np.int64))
    return np.searchsorted(powers, np.asarray(values, dtype=np.int64), side="right")


def isqrt(values):
    values = np.asarray(values, dtype=np.int64)
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    root -= (root * root > values).astype(np.int64)
    root += ((root + 1) * (root + 1) <= values).astype(np.int64)
    return root


def split_words(words):
    words = np.asarray(words, dtype=np.int64) & MAX_U32
    i_part = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    q_part = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return i_part, q_part


def join_words(i_part, q_part):
    return ((np.asarray(q_part, dtype=np.int64) & 0xFFFF) << 16) | (np.asarray(i_part, dtype=np.int64) & 0xFFFF)


def read_hb_coefs(path=HB_INCLUDE):
    text = pathlib.Path(path).read_text()
    coefs = {}
    for match in re.finditer(r"HDFE_HB_COEF_(\d+)\s+\((-?)16'sd(\d+)\)", text):
        value = int(match.group(3))
        coefs[int(match.group(1))] = -value if match.group(2) else value
    return [coefs[index] for index in sorted(coefs)]


@dataclass
class Commit:
    index: int
    group: list
    flip: bool = False


class Schedule:
    """Settings in force per input sample, from the commits of one segment."""

    def __init__(self, count, group, bank, commits):
        self.count = count
        self.groups = [list(group)]
        self.tok = np.zeros(count, dtype=bool)
        self.flip = np.zeros(count, dtype=bool)
        self.force = np.zeros(count, dtype=bool)
        self.index = np.zeros(count, dtype=np.int64)
        self.bank = np.zeros(count, dtype=np.int64)
        if count:
            self.tok[0] = self.flip[0] = self.force[0] = True

        current = bank
        self.bank[:] = bank
        for commit in sorted(commits, key=lambda item: item.index):
            if commit.index >= count:
                continue
            self.groups.append(list(commit.group))
            self.index[commit.index:] = len(self.groups) - 1
            self.tok[commit.index] = True
            if commit.flip:
                current ^= 1
                self.flip[commit.index] = True
                self.bank[commit.index:] = current
        self.table = np.array(self.groups, dtype=np.int64)

    def word(self, word):
        return self.table[self.index, word]


# ingress marking

SB_SOS = 0
SB_SOT = 1
SB_TOK = 2
SB_FLIP = 3
SB_FORCE = 4


class Ingress:
    def run(self, tuser, schedule, strobes=()):
        """Sideband bits per sample.

        strobes lists input indices n where a slot strobe arrived no later
        than the cycle in which sample n was accepted.
        """
        count = len(tuser)
        pending = np.zeros(count, dtype=bool)
        for index in strobes:
            if 0 <= index < count:
                pending[index] = True
        sot = np.zeros(count, dtype=bool)
        waiting = False
        for index in range(count):
            waiting = waiting or bool(pending[index])
            if tuser[index] and waiting:
                sot[index] = True
                waiting = False

        sideband = np.asarray(tuser, dtype=np.int64) & 1
        sideband |= sot.astype(np.int64) << SB_SOT
        sideband |= schedule.tok.astype(np.int64) << SB_TOK
        sideband |= schedule.flip.astype(np.int64) << SB_FLIP
        sideband |= schedule.force.astype(np.int64) << SB_FORCE
        return sideband


# cfr stage

def cfr_seed(index):
    return math.floor(16384 * math.sqrt(64 / (index + 0.5)) + 0.5)


CFR_SEEDS = [cfr_seed(index) if index >= 16 else 0 for index in range(64)]


def cfr_newton(u_value, y_value):
    a1 = u_value * y_value
    b_value = (a1 >> 15) + ((a1 >> 14) & 1)
    a2 = b_value * y_value
    c_value = (a2 >> 14) + ((a2 >> 13) & 1)
    h_value = (98304 - c_value + 1) >> 1
    a3 = y_value * h_value
    return (a3 >> 15) + ((a3 >> 14) & 1)


def cfr_gain(power, threshold):
    """G = 1 - T/|x| with 15 fraction bits, from P and T."""
    zeros = 32 - power.bit_length()
    shift = zeros - (zeros % 2)
    normal = power << shift
    u_value = min((normal >> 16) + ((normal >> 15) & 1), 65535)
    y_value = CFR_SEEDS[u_value >> 10]
    y_value = cfr_newton(u_value, y_value)
    y_value = cfr_newton(u_value, y_value)
    product = threshold * y_value
    exponent = 15 - shift // 2
    ratio = (product + ((1 << exponent) >> 1)) >> exponent
    return min(max(32768 - ratio, 0), 32767)


@dataclass
class Peak:
    index: int
    excess_i: int
    excess_q: int
    bank: int
    first: int
    last: int
    generator: int


class CfrStage:
    def __init__(self, stage):
        self.stage = stage
        self.thresh_word = regs.CFR1_THRESH if stage == 0 else regs.CFR2_THRESH
        self.ctrl_word = regs.CFR1_CTRL if stage == 0 else regs.CFR2_CTRL
        self.peaks = []
        self.misses = 0

    def detect(self, i_part, q_part, schedule):
        power = i_part * i_part + q_part * q_part
        thresh = schedule.word(self.thresh_word) & 0xFFFF
        ctrl = schedule.word(self.ctrl_word)
        enable = (ctrl & 1).astype(bool)

        previous = np.concatenate([[0], power[:-1]])
        following = np.concatenate([power[1:], [np.iinfo(np.int64).max]])
        found = enable & (power > thresh * thresh) & (power > previous) & (power >= following)
        return np.nonzero(found)[0], power, thresh, ctrl

    def run(self, i_part, q_part, schedule, pulses):
        count = len(i_part)
        candidates, power, thresh, ctrl = self.detect(i_part, q_part, schedule)

        free_from = [0] * CFR_GENERATORS
        self.peaks = []
        self.misses = 0
        correction_i = np.zeros(count, dtype=np.int64)
        correction_q = np.zeros(count, dtype=np.int64)
        for index in candidates:
            index = int(index)
            generator = next((number for number in range(CFR_GENERATORS) if free_from[number] <= index), None)
            half = (int(ctrl[index]) >> 8) & 0xFF
            first = max(PULSE_CENTRE - half, 0)
            last = min(PULSE_CENTRE + half, PULSE_TAPS - 1)
            if generator is None:
                self.misses += 1
                continue
            free_from[generator] = index + GENERATOR_HOLD + last

            gain = cfr_gain(int(power[index]), int(thresh[index]))
            excess_i = (int(i_part[index]) * gain + 16384) >> 15
            excess_q = (int(q_part[index]) * gain + 16384) >> 15
            bank = (int(ctrl[index]) >> 1) & 1
            self.peaks.append(Peak(index, excess_i, excess_q, bank, first, last, generator))

            taps_i, taps_q = pulses[self.stage][bank]
            taps = np.arange(first, last + 1)
            real = excess_i * taps_i[taps] - excess_q * taps_q[taps]
            imag = excess_i * taps_q[taps] + excess_q * taps_i[taps]
            where = index + taps - PULSE_CENTRE
            keep = (where >= 0) & (where < count)
            correction_i[where[keep]] += (real[keep] + 16384) >> 15
            correction_q[where[keep]] += (imag[keep] + 16384) >> 15

        self.correction = (correction_i, correction_q)
        return sat16(i_part - correction_i), sat16(q_part - correction_q)


# interpolator

class HalfbandInterp:
    def __init__(self, coefs=None):
        self.coefs = read_hb_coefs() if coefs is None else list(coefs)

    def run_part(self, values):
        count = len(values)
        taps = len(self.coefs)
        padded = np.concatenate([np.zeros(taps, dtype=np.int64), values, np.zeros(taps + 1, dtype=np.int64)])
        acc = np.full(count, 16384, dtype=np.int64)
        for offset, coef in enumerate(self.coefs):
            earlier = padded[taps - offset:taps - offset + count]
            later = padded[taps + 1 + offset:taps + 1 + offset + count]
            acc += coef * (earlier + later)
        odd = sat16(acc >> 15)
        out = np.empty(2 * count, dtype=np.int64)
        out[0::2] = values
        out[1::2] = odd
        return out

    def run(self, i_part, q_part):
        return self.run_part(i_part), self.run_part(q_part)


# polar clip

def clip_tables():
    table_a = np.zeros(257, dtype=np.int64)
    table_b = np.zeros(257, dtype=np.int64)
    for segment in range(64, 257):
        centre = (256 * segment + 128) / 65536
        table_a[segment] = math.floor(32768 * (centre ** -0.5 + centre ** -1.5 / 1024))
        table_b[segment] = math.ceil(1024 * centre ** -1.5)
    return table_a, table_b


CLIP_A, CLIP_B = clip_tables()


def clip_scale(power, ceiling):
    ceiling_less = np.maximum(ceiling, 1) - 1
    exponent = (32 - bit_length(power)) >> 1
    normal = power << (2 * exponent)
    top = (normal >> 16) + ((normal & 0xFFFF) != 0).astype(np.int64)
    segment = top >> 8
    fraction = top & 255
    recip = CLIP_A[segment] - ((CLIP_B[segment] * fraction + 4095) >> 12)
    return (ceiling_less * recip) >> (15 - exponent)


class PolarClip:
    def __init__(self):
        self.count = 0

    def run(self, i_part, q_part, schedule):
        ceiling = np.repeat(schedule.word(regs.CLIP_CEIL) & 0xFFFF, 2)[:len(i_part)]
        power = i_part * i_part + q_part * q_part
        clipped = power > ceiling * ceiling
        self.count = int(clipped.sum())
        self.clipped = clipped

        out_i = i_part.copy()
        out_q = q_part.copy()
        if clipped.any():
            scale = clip_scale(power[clipped], ceiling[clipped])
            out_i[clipped] = (scale * i_part[clipped] + 32768) >> 16
            out_q[clipped] = (scale * q_part[clipped] + 32768) >> 16
        return out_i, out_q


# predistortion basis and actuator

def magnitude(i_part, q_part):
    power = i_part * i_part + q_part * q_part
    root = isqrt(power)
    return root + (power - root * root > root).astype(np.int64)


def delay_pairs(schedule, num_lut):
    words = [schedule.word(regs.DPD_DELAY0), schedule.word(regs.DPD_DELAY1), schedule.word(regs.DPD_DELAY2)]
    signal = []
    envelope = []
    for table in range(num_lut):
        byte = (words[table // 4] >> (8 * (table % 4))) & 0xFF
        signal.append(byte & 7)
        envelope.append((byte >> 4) & 7)
    return signal, envelope


class DpdActuator:
    def __init__(self, num_lut):
        self.num_lut = num_lut
        self.saturated = 0

    def run(self, i_part, q_part, schedule, luts):
        count = len(i_part)
        pairs = count // 2
        pair_of = np.arange(count) // 2
        dpd_ctrl = schedule.word(regs.DPD_CTRL)[:pairs]
        scale = ((dpd_ctrl >> 16) & 0xFFFF)[pair_of]
        bypass = (dpd_ctrl & 1).astype(bool)[pair_of]

        # every envelope sample of the window is indexed with the scale of the output sample
        pad = DPD_CENTRE
        x_i = np.concatenate([np.zeros(pad, np.int64), i_part, np.zeros(pad, np.int64)])
        x_q = np.concatenate([np.zeros(pad, np.int64), q_part, np.zeros(pad, np.int64)])
        x_mag = magnitude(x_i, x_q)
        position = np.arange(count) + pad
        index = np.zeros(count, dtype=np.int64)

        signal, envelope = delay_pairs(schedule, self.num_lut)
        bank = schedule.bank[:pairs][pair_of]
        sum_i = np.zeros(count, dtype=np.int64)
        sum_q = np.zeros(count, dtype=np.int64)
        for table in range(self.num_lut):
            signal_tap = position + DPD_CENTRE - signal[table][pair_of]
            envelope_tap = position + DPD_CENTRE - envelope[table][pair_of]
            s_i = x_i[signal_tap]
            s_q = x_q[signal_tap]
            entry_index = np.minimum((x_mag[envelope_tap] * scale + 4096) >> 13, 65535)
            index = np.maximum(index, entry_index)
            entry = entry_index >> 10
            fraction = entry_index & 1023
            nxt = np.minimum(entry + 1, LUT_ENTRIES - 1)

            entries_i, entries_q = luts[table]
            a_i = entries_i[bank, entry]
            b_i = entries_i[bank, nxt]
            a_q = entries_q[bank, entry]
            b_q = entries_q[bank, nxt]
            gain_i = a_i + ((fraction * (b_i - a_i) + 512) >> 10)
            gain_q = a_q + ((fraction * (b_q - a_q) + 512) >> 10)

            sum_i += s_i * gain_i - s_q * gain_q
            sum_q += s_i * gain_q + s_q * gain_i

        self.sum = (sum_i, sum_q)
        self.index = index
        raw_i = (sum_i + 8192) >> 14
        raw_q = (sum_q + 8192) >> 14
        out_i = sat16(raw_i)
        out_q = sat16(raw_q)
        saturated = ((out_i != raw_i) | (out_q != raw_q)) & ~bypass
        self.saturated = int(saturated.sum())

        out_i = np.where(bypass, i_part, out_i)
        out_q = np.where(bypass, q_part, out_q)
        return out_i, out_q


# output stage

def ramp_step(length):
    return MAX_U32 // max(int(length), 1) + 1


@dataclass
class Protection:
    """Overpower fault of one antenna across a segment between path resets.

    fault is the fault at the start of the segment, which a path reset
    keeps. clears lists the pairs, counted like the input samples of the
    segment, from which a software clear of the fault is in effect. Pairs
    from stop on never reach the output, because the segment ends first.
    """

    fault: bool = False
    clears: list = field(default_factory=list)
    stop: int = None


def quantized_gain(gains):
    return (gains >> 17) + ((gains >> 16) & 1)


class TxOutput:
    def __init__(self):
        self.fires = []
        self.fault = False

    def run(self, i_part, q_part, schedule, protection=None):
        count = len(i_part)
        pairs = count // 2
        pair_of = np.arange(count) // 2
        trim = schedule.word(regs.TRIM)[:pairs]
        w_i = (((trim & 0xFFFF) ^ 0x8000) - 0x8000)[pair_of]
        w_q = ((((trim >> 16) & 0xFFFF) ^ 0x8000) - 0x8000)[pair_of]
        t_i = sat16((i_part * w_i - q_part * w_q + 8192) >> 14)
        t_q = sat16((i_part * w_q + q_part * w_i + 8192) >> 14)

        protection = Protection() if protection is None else protection
        self.fires = []
        self.fault = protection.fault
        armed = np.any(schedule.word(regs.OVP_THRESH)[:pairs] != 0)
        if not armed and not protection.fault:
            gains = self.gains(schedule, pairs)
            q_gain = quantized_gain(gains)
            self.gain = gains
            return (t_i * q_gain + 16384) >> 15, (t_q * q_gain + 16384) >> 15
        return self.protected(t_i, t_q, schedule, pairs, protection)

    def protected(self, t_i, t_q, schedule, pairs, protection):
        """Ramp, overpower detector and shutdown pair by pair, as the output sees them."""
        mute_word = (schedule.word(regs.OUT_CTRL)[:pairs] & 1).tolist()
        ramp_word = (schedule.word(regs.OUT_RAMP)[:pairs] & 0xFFFF).tolist()
        thresh_word = (schedule.word(regs.OVP_THRESH)[:pairs] & MAX_U32).tolist()
        ctrl_word = (schedule.word(regs.OVP_CTRL)[:pairs] & 7).tolist()
        tok = schedule.tok[:pairs].tolist()
        force = schedule.force[:pairs].tolist()
        t_i = t_i.tolist()
        t_q = t_q.tolist()
        clears = sorted(protection.clears)

        out_i = [0] * (2 * pairs)
        out_q = [0] * (2 * pairs)
        gains = [0] * (2 * pairs)
        prefix = [0]
        fault = protection.fault
        shut = fault
        shut_from = None
        mute = 1
        gain = 0
        step = ramp_step(64)
        thresh = 0
        exponent = 0
        cleared = 0
        for pair in range(pairs):
            while cleared < len(clears) and clears[cleared] <= pair:
                fault = False
                cleared += 1
            if shut and not fault and gain == 0:
                shut = False
            if tok[pair]:
                step = ramp_step(ramp_word[pair])
                if shut:
                    mute = 1
                elif force[pair]:
                    mute = mute | mute_word[pair]
                else:
                    mute = mute_word[pair]
                thresh = thresh_word[pair]
                exponent = min(ctrl_word[pair], regs.OVP_AVG_MAX)
            if shut_from == pair:
                shut = True
                mute = 1
                shut_from = None

            fired = None
            for lane in range(2):
                sample = 2 * pair + lane
                if shut:
                    gain = max(gain - regs.OVP_SHUT_STEP, 0)
                elif mute:
                    gain = max(gain - step, 0)
                else:
                    gain = min(gain + step, UNITY_GAIN)
                scale = (gain >> 17) + ((gain >> 16) & 1)
                value_i = (t_i[sample] * scale + 16384) >> 15
                value_q = (t_q[sample] * scale + 16384) >> 15
                out_i[sample] = value_i
                out_q[sample] = value_q
                gains[sample] = gain
                prefix.append(prefix[-1] + value_i * value_i + value_q * value_q)
                window = prefix[-1] - prefix[max(sample + 1 - (1 << exponent), 0)]
                if fired is None and thresh and window >= thresh << exponent:
                    fired = sample
            if protection.stop is not None and pair >= protection.stop:
                fired = None
            if fired is not None and not fault:
                fault = True
                self.fires.append(fired)
                shut_from = pair + regs.OVP_SHUT_DELAY

        self.fault = fault
        self.gain = np.asarray(gains, dtype=np.int64)
        return np.asarray(out_i, dtype=np.int64), np.asarray(out_q, dtype=np.int64)

    def gains(self, schedule, pairs):
        mute_word = schedule.word(regs.OUT_CTRL)[:pairs] & 1
        ramp_word = schedule.word(regs.OUT_RAMP)[:pairs] & 0xFFFF
        loads = np.nonzero(schedule.tok[:pairs])[0].tolist()

        gains = np.zeros(2 * pairs, dtype=np.int64)
        mute = 1
        gain = 0
        step = ramp_step(64)
        bounds = loads + [pairs]
        if not loads or loads[0] != 0:
            bounds = [0] + bounds
        for start, stop in zip(bounds[:-1], bounds[1:]):
            if start < pairs and schedule.tok[start]:
                if schedule.force[start]:
                    mute = mute | int(mute_word[start])
                else:
                    mute = int(mute_word[start])
                step = ramp_step(ramp_word[start])
            sequence = np.arange(1, 2 * (stop - start) + 1, dtype=np.int64)
            if mute:
                values = np.maximum(gain - sequence * step, 0)
            else:
                values = np.minimum(gain + sequence * step, UNITY_GAIN)
            gains[2 * start:2 * stop] = values
            if len(values):
                gain = int(values[-1])
        return gains


# whole path

@dataclass
class PathResult:
    dac_i: np.ndarray
    dac_q: np.ndarray
    cap_x: tuple
    cap_u: tuple
    counts: dict = field(default_factory=dict)
    stages: dict = field(default_factory=dict)
    sideband: np.ndarray = None

    def dac_beats(self, latency, count=None):
        """DAC beats after each accepted sample, zeros before the latency."""
        pairs = len(self.dac_i) // 2
        count = pairs if count is None else count
        words = join_words(self.dac_i, self.dac_q).astype(np.uint64)
        paired = (words[1::2] << np.uint64(32)) | words[0::2]
        beats = np.zeros(count, dtype=np.uint64)
        stop = min(count, latency + pairs)
        if stop > latency:
            beats[latency:stop] = paired[:stop - latency]
        return beats


def identity_luts(num_lut, banks=(0, 1)):
    luts = []
    for _ in range(num_lut):
        entries_i = np.zeros((2, LUT_ENTRIES), dtype=np.int64)
        entries_q = np.zeros((2, LUT_ENTRIES), dtype=np.int64)
        luts.append([entries_i, entries_q])
    for bank in banks:
        luts[0][0][bank, :] = 1 << 14
    return luts


def zero_pulses():
    zero = np.zeros(PULSE_TAPS, dtype=np.int64)
    return [[(zero, zero), (zero, zero)], [(zero, zero), (zero, zero)]]


def pulse_from_words(words):
    i_part, q_part = split_words(np.asarray(list(words) + [0] * (PULSE_TAPS - len(words)), dtype=np.int64))
    return i_part, q_part


def lut_from_words(words):
    i_part, q_part = split_words(np.asarray(words, dtype=np.int64))
    return i_part, q_part


class TxPath:
    """One antenna from a path reset on, all stages in sample order."""

    def __init__(self, num_lut, pulses=None, luts=None, hb_coefs=None):
        self.num_lut = num_lut
        self.ingress = Ingress()
        self.pulses = zero_pulses() if pulses is None else pulses
        self.luts = identity_luts(num_lut) if luts is None else luts
        self.cfr = [CfrStage(0), CfrStage(1)]
        self.halfband = HalfbandInterp(hb_coefs)
        self.clip = PolarClip()
        self.actuator = DpdActuator(num_lut)
        self.output = TxOutput()

    def set_pulse(self, stage, bank, words):
        self.pulses[stage][bank] = pulse_from_words(words)

    def set_lut(self, bank, table, words):
        i_part, q_part = lut_from_words(words)
        self.luts[table][0][bank, :] = i_part
        self.luts[table][1][bank, :] = q_part

    def run(self, words, tuser=None, commits=(), group=None, bank=0, strobes=(), protection=None):
        count = len(words)
        group = regs.DEFAULT_GROUP if group is None else group
        tuser = np.zeros(count, dtype=np.int64) if tuser is None else tuser
        schedule = Schedule(count, group, bank, commits)
        self.schedule = schedule
        sideband = self.ingress.run(tuser, schedule, strobes)

        i_part, q_part = split_words(words)
        stages = {"in": (i_part, q_part)}
        for number, stage in enumerate(self.cfr):
            i_part, q_part = stage.run(i_part, q_part, schedule, self.pulses)
            stages[f"cfr{number + 1}"] = (i_part, q_part)

        i_part, q_part = self.halfband.run(i_part, q_part)
        stages["hb"] = (i_part, q_part)
        i_part, q_part = self.clip.run(i_part, q_part, schedule)
        stages["clip"] = (i_part, q_part)
        x_part = (i_part, q_part)
        i_part, q_part = self.actuator.run(i_part, q_part, schedule, self.luts)
        stages["dpd"] = (i_part, q_part)
        u_part = (i_part, q_part)
        i_part, q_part = self.output.run(i_part, q_part, schedule, protection)
        stages["out"] = (i_part, q_part)

        counts = {
            "cfr1_miss": self.cfr[0].misses,
            "cfr2_miss": self.cfr[1].misses,
            "clip": self.clip.count,
            "dpd_sat": self.actuator.saturated,
            "ovp_fires": len(self.output.fires),
        }
        return PathResult(i_part, q_part, x_part, u_part, counts, stages, sideband)


# power meter

def sample_power(i_part, q_part):
    i_part = np.asarray(i_part, dtype=np.int64)
    q_part = np.asarray(q_part, dtype=np.int64)
    return i_part * i_part + q_part * q_part


def beat_parts(beats):
    """I and Q of every DAC sample of a list of 64-bit beats, earlier sample first."""
    beats = np.asarray([int(beat) for beat in beats], dtype=np.uint64)
    words = np.empty(2 * len(beats), dtype=np.int64)
    words[0::2] = (beats & np.uint64(MAX_U32)).astype(np.int64)
    words[1::2] = (beats >> np.uint64(32)).astype(np.int64)
    return split_words(words)


@dataclass
class MeterWindow:
    start: int
    length: int
    power_sum: int
    peak: int
    counts: list


def window_length(value):
    value = int(value) & MAX_U32
    return max(value, 2)


def meter_windows(power, lengths, thresholds):
    """Every complete meter window of a stream of sample powers from a path reset.

    lengths lists (first sample, METER_LEN) in order: a window takes the
    length in force at its first sample. thresholds lists (first sample,
    eight CCDF_THRESH values) in order, each value in force for the
    samples from its first sample on.
    """
    power = np.asarray(power, dtype=np.int64)
    count = len(power)
    limits = np.zeros((count, regs.CCDF_BINS), dtype=np.int64)
    for first, values in thresholds:
        limits[max(first, 0):, :] = np.asarray(values, dtype=np.int64) & MAX_U32
    above = power[:, None] >= limits

    windows = []
    start = 0
    while True:
        length = window_length([value for first, value in lengths if first <= start][-1])
        if start + length > count:
            return windows
        span = slice(start, start + length)
        counts = [min(int(value), MAX_U32) for value in above[span].sum(axis=0)]
        windows.append(MeterWindow(start, length, int(power[span].sum()), int(power[span].max()), counts))
        start += length


def snapshot_words(window):
    """The register values of a snapshot, in the order of regs.snapshot_regs."""
    return [window.length & MAX_U32, window.power_sum & MAX_U32, window.power_sum >> 32, window.peak] + list(
        window.counts)


def predistorter_words(num_lut, seed=1, strength=0.15):
    """LUT contents of a mild memory predistorter, words per LUT."""
    rng = np.random.default_rng(seed)
    radius = np.arange(LUT_ENTRIES) / LUT_ENTRIES
    tables = []
    for table in range(num_lut):
        if table == 0:
            gain = 1.0 + strength * radius**2 + 0.5j * strength * radius**2
        else:
            scale = strength / (2 + table)
            coef = scale * (rng.standard_normal(2) @ [1, 1j])
            gain = coef * radius ** (1 + table % 3)
        i_part = np.clip(np.round(gain.real * 16384), -32768, 32767).astype(np.int64)
        q_part = np.clip(np.round(gain.imag * 16384), -32768, 32767).astype(np.int64)
        tables.append([int(word) for word in join_words(i_part, q_part)])
    return tables


def predistorter_delays(num_lut):
    """(m, e) per LUT: the centre LUT, then lagging and leading cross terms."""
    pairs = [(4, 4)]
    choices = [(3, 3), (5, 5), (4, 2), (4, 6), (2, 4), (6, 4), (1, 3), (7, 5), (0, 4), (4, 7), (3, 0)]
    return pairs + choices[:num_lut - 1]


LABEL_QUEUE = 4


def label_queue(pushes, pops):
    """Slot labels lost in one antenna's queue.

    pushes holds the cycle in which each start of slot enters the queue
    (acceptance plus two), pops the cycle in which the same start of slot
    reaches the tap, in the same order. Returns a flag per start of slot,
    set when its label is lost, and the (first, last) cycles in which the
    antenna's label_lost output is high.
    """
    lost = [False] * len(pushes)
    intervals = []
    events = sorted([(cycle, 1, index) for index, cycle in enumerate(pops)]
                    + [(cycle, 0, index) for index, cycle in enumerate(pushes)])
    queued = 0
    losing = None
    for cycle, kind, index in events:
        if kind == 0:
            popped = any(c == cycle and k == 1 and not lost[i] for c, k, i in events)
            if losing is not None or queued - popped >= LABEL_QUEUE:
                lost[index] = True
                if losing is None:
                    losing = [cycle + 1, None]
                losing[1] = index
            else:
                queued += 1
        else:
            if not lost[index]:
                queued -= 1
            if losing is not None and losing[1] == index:
                intervals.append((losing[0], cycle))
                losing = None
    return lost, intervals
