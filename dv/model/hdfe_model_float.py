import numpy as np

import hdfe_model as hm
import hdfe_model_regs as regs

FULL = 32768.0


def to_float(i_part, q_part, frac_bits=15):
    return (np.asarray(i_part, dtype=float) + 1j * np.asarray(q_part, dtype=float)) / (1 << frac_bits)


class CfrStageFloat:
    def __init__(self, stage):
        self.stage = stage
        self.thresh_word = regs.CFR1_THRESH if stage == 0 else regs.CFR2_THRESH
        self.ctrl_word = regs.CFR1_CTRL if stage == 0 else regs.CFR2_CTRL
        self.misses = 0

    def run(self, samples, schedule, pulses):
        count = len(samples)
        power = np.abs(samples) ** 2
        thresh = (schedule.word(self.thresh_word) & 0xFFFF) / FULL
        ctrl = schedule.word(self.ctrl_word)
        enable = (ctrl & 1).astype(bool)

        previous = np.concatenate([[0.0], power[:-1]])
        following = np.concatenate([power[1:], [np.inf]])
        candidates = np.nonzero(enable & (power > thresh**2) & (power > previous) & (power >= following))[0]

        free_from = [0] * hm.CFR_GENERATORS
        self.misses = 0
        correction = np.zeros(count, dtype=complex)
        for index in candidates:
            index = int(index)
            generator = next((number for number in range(hm.CFR_GENERATORS) if free_from[number] <= index), None)
            half = (int(ctrl[index]) >> 8) & 0xFF
            first = max(hm.PULSE_CENTRE - half, 0)
            last = min(hm.PULSE_CENTRE + half, hm.PULSE_TAPS - 1)
            if generator is None:
                self.misses += 1
                continue
            free_from[generator] = index + hm.GENERATOR_HOLD + last

            excess = samples[index] * (1.0 - thresh[index] / abs(samples[index]))
            taps_i, taps_q = pulses[self.stage][(int(ctrl[index]) >> 1) & 1]
            taps = np.arange(first, last + 1)
            where = index + taps - hm.PULSE_CENTRE
            keep = (where >= 0) & (where < count)
            pulse = (taps_i[taps] + 1j * taps_q[taps]) / FULL
            correction[where[keep]] += excess * pulse[keep]
        return samples - correction


class HalfbandFloat:
    def __init__(self, coefs=None):
        self.coefs = np.array(hm.read_hb_coefs() if coefs is None else coefs, dtype=float) / FULL

    def run(self, samples):
        count = len(samples)
        taps = len(self.coefs)
        padded = np.concatenate([np.zeros(taps, complex), samples, np.zeros(taps + 1, complex)])
        odd = np.zeros(count, dtype=complex)
        for offset, coef in enumerate(self.coefs):
            odd += coef * (padded[taps - offset:taps - offset + count] + padded[taps + 1 + offset:taps + 1 + offset + count])
        out = np.empty(2 * count, dtype=complex)
        out[0::2] = samples
        out[1::2] = odd
        return out


class PolarClipFloat:
    def run(self, samples, schedule):
        ceiling = np.repeat(schedule.word(regs.CLIP_CEIL) & 0xFFFF, 2)[:len(samples)] / FULL
        size = np.abs(samples)
        over = size > ceiling
        out = samples.copy()
        out[over] = samples[over] * ceiling[over] / size[over]
        return out


class DpdActuatorFloat:
    def __init__(self, num_lut):
        self.num_lut = num_lut

    def run(self, samples, schedule, luts):
        count = len(samples)
        pairs = count // 2
        pair_of = np.arange(count) // 2
        dpd_ctrl = schedule.word(regs.DPD_CTRL)[:pairs]
        scale = (((dpd_ctrl >> 16) & 0xFFFF) / 16384.0)[pair_of]
        bypass = (dpd_ctrl & 1).astype(bool)[pair_of]
        pad = hm.DPD_CENTRE
        padded = np.concatenate([np.zeros(pad, complex), samples, np.zeros(pad, complex)])
        padded_size = np.abs(padded)
        position = np.arange(count) + pad
        signal, envelope = hm.delay_pairs(schedule, self.num_lut)
        bank = schedule.bank[:pairs][pair_of]

        total = np.zeros(count, dtype=complex)
        for table in range(self.num_lut):
            tap = padded[position + hm.DPD_CENTRE - signal[table][pair_of]]
            size = padded_size[position + hm.DPD_CENTRE - envelope[table][pair_of]]
            where = np.minimum(size * scale * 64.0, 63.0 + 1023.0 / 1024.0)
            entry = np.floor(where).astype(np.int64)
            fraction = where - entry
            nxt = np.minimum(entry + 1, hm.LUT_ENTRIES - 1)
            entries = (luts[table][0] + 1j * luts[table][1]) / 16384.0
            low = entries[bank, entry]
            high = entries[bank, nxt]
            total += tap * (low + fraction * (high - low))
        return np.where(bypass, samples, total)


class TxOutputFloat:
    def run(self, samples, schedule, gains):
        pairs = len(samples) // 2
        pair_of = np.arange(len(samples)) // 2
        trim = schedule.word(regs.TRIM)[:pairs]
        w_i = (((trim & 0xFFFF) ^ 0x8000) - 0x8000)[pair_of]
        w_q = ((((trim >> 16) & 0xFFFF) ^ 0x8000) - 0x8000)[pair_of]
        weight = (w_i + 1j * w_q) / 16384.0
        return samples * weight * (gains / float(hm.UNITY_GAIN))


class TxPathFloat:
    """Floating-point twin of TxPath, stage for stage."""

    def __init__(self, path):
        self.path = path
        self.cfr = [CfrStageFloat(0), CfrStageFloat(1)]
        self.halfband = HalfbandFloat(path.halfband.coefs)
        self.clip = PolarClipFloat()
        self.actuator = DpdActuatorFloat(path.num_lut)
        self.output = TxOutputFloat()

    def run(self, words, schedule, gains):
        i_part, q_part = hm.split_words(words)
        samples = to_float(i_part, q_part)
        stages = {"in": samples}
        for number, stage in enumerate(self.cfr):
            samples = stage.run(samples, schedule, self.path.pulses)
            stages[f"cfr{number + 1}"] = samples
        samples = self.halfband.run(samples)
        stages["hb"] = samples
        samples = self.clip.run(samples, schedule)
        stages["clip"] = samples
        samples = self.actuator.run(samples, schedule, self.path.luts)
        stages["dpd"] = samples
        samples = self.output.run(samples, schedule, gains)
        stages["out"] = samples
        return stages
