"""Script builder and model bookkeeping for the directed transmit-path tests."""

import numpy as np

import cfr_pulse
import hdfe_model as hm
import hdfe_model_regs as regs
import hdfe_model_run as mrun
import ofdm

# stage latencies in samples: two CFR stages, halfband, polar clip,
# predistorter basis and actuator, trim and ramp
STAGE_LATENCIES = (192, 192, 13, 11, 28, 7)

SOFT_RESET = 0x0008
STATUS_FLIGHT = 1 << 1
STATUS_BANK = 1 << 4
STATUS_BUSY = 0x3
PULSE_BEATS = 64
LUT_BEATS = 16


def path_latency():
    stated = mrun.spec_latency()
    return stated if stated is not None else sum(STAGE_LATENCIES)


def lut_set(num_lut, seed, strength):
    """Word lists per LUT of a predistorter set, distinct per seed."""
    return hm.predistorter_words(num_lut, seed=seed, strength=strength)


def identity_set(num_lut):
    unity = [0x0000_4000] * hm.LUT_ENTRIES
    return [unity] + [[0] * hm.LUT_ENTRIES for _ in range(num_lut - 1)]


def scaled_pulse(words, gain):
    i_part, q_part = hm.split_words(words)
    i_part = np.clip(np.round(i_part * gain), -32768, 32767).astype(np.int64)
    q_part = np.clip(np.round(q_part * gain), -32768, 32767).astype(np.int64)
    return [int(word) for word in hm.join_words(i_part, q_part)]


def beat_words(beats):
    words = []
    for beat in beats:
        for index in range(4):
            words.append((beat >> (32 * index)) & 0xFFFFFFFF)
    return words


class Segment:
    """Samples of one antenna between two path resets."""

    def __init__(self, start, group, bank):
        self.start = start
        self.stop = None
        self.group = list(group)
        self.bank = bank
        self.luts = None
        self.pulses = None


class Antenna:
    def __init__(self, number, words, tuser, build):
        self.number = number
        self.words = np.asarray(words, dtype=np.int64)
        self.tuser = np.asarray(tuser, dtype=bool)
        self.count = 0
        self.shadow = regs.default_group(build)
        self.active = regs.default_group(build)
        self.bank = 0
        self.epoch = 0
        self.segments = [Segment(0, self.active, 0)]
        self.requests = []
        self.pending = None
        self.held = False
        self.luts = [[None] * 12, [None] * 12]
        self.pulses = [[None, None], [None, None]]


class Bench:
    """One script run: stimulus files, script lines and the model view.

    Every source starts paused (+RUN=0) and moves only by step, so the
    script knows the accepted count of each antenna at every line and
    the landing sample of a sample-mode request.
    """

    def __init__(self, sim, name, num_samples=20000, rms=0.2, seed=1, gap=20, backpressure=20):
        self.sim = sim
        self.build = sim.build
        self.num_ant = sim.params["NUM_ANT"]
        self.num_lut = sim.params["NUM_LUT"]
        self.folder = sim.folder / name
        self.folder.mkdir(parents=True, exist_ok=True)
        self.latency = path_latency()
        self.seed = seed
        self.lines = []
        self.files = 0
        self.gap = gap
        self.backpressure = backpressure
        self.ants = []
        for number in range(self.num_ant):
            words = ofdm.random_words(num_samples, seed=seed * 10 + number, rms=rms)
            tuser = (np.arange(num_samples) % 64) == 0
            self.ants.append(Antenna(number, words, tuser, self.build))
        for number in range(self.num_ant):
            self.line(f"gap {number} {gap}")
            self.line(f"bp {number} {backpressure}")

    # stimulus

    def set_samples(self, number, words, tuser=None):
        ant = self.ants[number]
        words = np.asarray(words, dtype=np.int64) & 0xFFFFFFFF
        ant.words = words
        ant.tuser = np.zeros(len(words), dtype=bool) if tuser is None else np.asarray(tuser, dtype=bool)

    def line(self, text):
        self.lines.append(text)

    def mark(self, text):
        self.line(f"mark {text}")

    # source control

    def step(self, number, count, wait=True):
        ant = self.ants[number]
        ant.count += count
        if ant.count > len(ant.words):
            raise ValueError(f"antenna {number} needs more than {len(ant.words)} samples")
        self.line(f"step {number} {count}")
        if wait:
            self.wait(number)
        self._landed(ant)

    def wait(self, number, count=None):
        self.line(f"wait_acc {number} {self.ants[number].count if count is None else count}")

    def drain(self, number):
        """Waits until every accepted sample has left as a DAC beat."""
        self.line(f"wait_acc {number} {self.ants[number].count}")
        self.line(f"wait_dac {number} {self.ants[number].count}")

    def _landed(self, ant):
        # a pending sample-mode request lands on the first sample after it
        if ant.pending is not None and ant.count > ant.pending["armed_at"]:
            self._land(ant, ant.pending)

    def _land(self, ant, request):
        ant.active = list(request["group"])
        if request["flip"]:
            ant.bank ^= 1
        ant.epoch += 1
        ant.pending = None

    # registers

    def apb_w(self, address, value, err=False):
        self.line(f"apb_w 0x{address:04x} 0x{value & 0xFFFFFFFF:08x} {int(err)}")

    def apb_r(self, address, expected, mask=0xFFFFFFFF):
        self.line(f"apb_r 0x{address:04x} 0x{expected & 0xFFFFFFFF:08x} 0x{mask:08x}")

    def shadow(self, number, **fields):
        ant = self.ants[number]
        for name, value in fields.items():
            word = regs.FIELD_WORDS[name]
            self.apb_w(regs.shadow_reg(number, word), value)
            ant.shadow[word] = regs.stored(self.build, word, value)

    def request(self, number, mode=regs.MODE_SAMPLE, flip=False, tag=None):
        """Commit request; mode 2 lands on the next accepted sample."""
        ant = self.ants[number]
        if tag is not None:
            self.apb_w(regs.ant_reg(number, regs.ANT_TAG_LO), tag & 0xFFFFFFFF)
            self.apb_w(regs.ant_reg(number, regs.ANT_TAG_HI), tag >> 32)
        self.apb_w(regs.ant_reg(number, regs.ANT_COMMIT_CTRL), regs.commit_word(mode, flip))
        request = {"mode": mode, "flip": flip, "tag": tag, "group": list(ant.shadow),
                   "armed_at": ant.count, "segment": len(ant.segments) - 1 + int(ant.held)}
        ant.requests.append(request)
        if mode == regs.MODE_SAMPLE:
            ant.pending = request
        return request

    def commit(self, number, flip=False, settle=True, **fields):
        """Shadow writes and a sample-mode commit, run until its token has left."""
        self.shadow(number, **fields)
        self.request(number, flip=flip)
        if settle:
            self.step(number, self.latency + 8)
            self.wait_idle(number)

    def wait_idle(self, number, cycles=20000):
        self.line(f"apb_poll 0x{regs.ant_reg(number, regs.ANT_COMMIT_STATUS):04x} 0 0x{STATUS_BUSY:x} {cycles}")

    def check_status(self, number, expected, mask):
        self.apb_r(regs.ant_reg(number, regs.ANT_COMMIT_STATUS), expected, mask)

    def check_epoch(self, number):
        self.apb_r(regs.ant_reg(number, regs.ANT_EPOCH), self.ants[number].epoch)

    def check_bank(self, number):
        bank = self.ants[number].bank
        self.check_status(number, bank << 4, STATUS_BANK)

    def check_active(self, number, word, expected=None):
        ant = self.ants[number]
        value = ant.active[word] if expected is None else expected
        self.apb_r(regs.active_reg(number, word), value)

    def soft_reset(self, number, cycles=8):
        """Path reset of one antenna; the caller drains the path first."""
        ant = self.ants[number]
        ant.pending = None
        ant.epoch += 1
        ant.held = True
        self.apb_w(SOFT_RESET, 1 << number)
        self.line(f"wait {cycles}")

    def release(self, number):
        ant = self.ants[number]
        ant.segments[-1].stop = ant.count
        ant.segments[-1].luts = [list(bank) for bank in ant.luts]
        ant.segments[-1].pulses = [list(stage) for stage in ant.pulses]
        ant.segments.append(Segment(ant.count, ant.active, ant.bank))
        ant.held = False
        self.apb_w(SOFT_RESET, 0)

    # memories

    def data_file(self, beats):
        self.files += 1
        path = self.folder / f"beats{self.files}.txt"
        path.write_text("\n".join(f"{beat:032x}" for beat in beats) + "\n")
        return path

    def axi_write(self, address, beats, resp="OKAY"):
        self.line(f"axi_w 0x{address:06x} {len(beats)} {self.data_file(beats)} {resp}")

    def axi_read(self, address, count, name, resp="OKAY"):
        path = self.folder / f"{name}.txt"
        self.line(f"axi_r 0x{address:06x} {count} {path} {resp}")
        return path

    def load_lut_bank(self, number, bank, tables, resp="OKAY"):
        words = []
        for table in range(self.num_lut):
            words += list(tables[table])
        beats = [int(line, 16) for line in cfr_pulse.beats(words)]
        self.axi_write(regs.lut_addr(number, bank, 0), beats, resp)
        if resp == "OKAY":
            for table in range(self.num_lut):
                self.ants[number].luts[bank][table] = list(tables[table])

    def load_pulse(self, number, stage, bank, words, resp="OKAY"):
        words = list(words) + [0] * (hm.PULSE_TAPS - len(words))
        beats = [int(line, 16) for line in cfr_pulse.beats(words)]
        self.axi_write(regs.pulse_addr(number, stage, bank), beats, resp)
        if resp == "OKAY":
            self.ants[number].pulses[stage][bank] = words

    def lut_beats(self, number, bank):
        words = []
        for table in range(self.num_lut):
            words += self.ants[number].luts[bank][table]
        return [int(line, 16) for line in cfr_pulse.beats(words)]

    def pulse_beats(self, number, stage, bank):
        return [int(line, 16) for line in cfr_pulse.beats(self.ants[number].pulses[stage][bank])]

    # standard preparation

    def prepare(self, number, lut_a, lut_b, pulse_a, pulse_b):
        """Bank 0 holds set a and pulse a, bank 1 set b and pulse b.

        Bank 0 of the LUTs and pulses is in use after the hardware reset, so
        bank 1 is loaded first, a flip commit moves both onto bank 1, and
        bank 0 is loaded after its token has left. The path stays muted.
        """
        self.load_lut_bank(number, 1, lut_b)
        for stage in range(2):
            self.load_pulse(number, stage, 1, pulse_b[stage])
        self.commit(number, flip=True, cfr1_ctrl=regs.cfr_ctrl(0, 1), cfr2_ctrl=regs.cfr_ctrl(0, 1))
        self.load_lut_bank(number, 0, lut_a)
        for stage in range(2):
            self.load_pulse(number, stage, 0, pulse_a[stage])

    # run and model

    def run(self, plusargs=()):
        for ant in self.ants:
            ofdm.write_stim(self.folder / f"stim{ant.number}.txt", ant.words[:max(ant.count, 1)], ant.tuser[:max(ant.count, 1)])
        script = self.folder / "script.txt"
        script.write_text("\n".join(self.lines + ["end"]) + "\n")
        stim = {ant.number: self.folder / f"stim{ant.number}.txt" for ant in self.ants}
        args = ["+RUN=0", "+AXIGAP=0", "+AXIBP=0", *plusargs]
        watchdog = 400 * sum(ant.count for ant in self.ants) + 2_000_000
        self.result = self.sim.run(script=script, stim=stim, acc=True, plusargs=args, seed=self.seed,
                                   watchdog=watchdog, outdir=self.folder / "run")
        return self.result

    def model_luts(self, number, state=None):
        state = self.ants[number].luts if state is None else state
        luts = hm.identity_luts(self.num_lut, banks=())
        for bank in range(2):
            for table in range(self.num_lut):
                words = state[bank][table]
                if words is None:
                    continue
                i_part, q_part = hm.lut_from_words(words)
                luts[table][0][bank, :] = i_part
                luts[table][1][bank, :] = q_part
        return luts

    def model_pulses(self, number, state=None):
        state = self.ants[number].pulses if state is None else state
        pulses = hm.zero_pulses()
        for stage in range(2):
            for bank in range(2):
                words = state[stage][bank]
                if words is not None:
                    pulses[stage][bank] = hm.pulse_from_words(words)
        return pulses

    def commits_of(self, number):
        """Landed commits per segment, from the request writes in the event log."""
        ant = self.ants[number]
        events = mrun.commit_writes(self.result, number)
        if len(events) != len(ant.requests):
            raise AssertionError(f"antenna {number}: {len(events)} request writes logged, {len(ant.requests)} scripted")
        accepted = self.result.accepted(number)
        found = [[] for _ in ant.segments]
        for request, event in zip(ant.requests, events):
            if int(event.fields[3]) != 0:
                continue
            index = mrun.landing_index(request, event, number, ant.tuser, accepted)
            if index is None:
                continue
            segment = self._segment_at(ant, index)
            if segment != request["segment"]:
                continue
            first = ant.segments[segment].start
            found[segment].append(hm.Commit(index - first, request["group"], request["flip"]))
        return found

    def planned_commits(self, number):
        """Landed sample-mode commits per segment, as the script places them."""
        ant = self.ants[number]
        found = [[] for _ in ant.segments]
        for request in ant.requests:
            if request["mode"] != regs.MODE_SAMPLE:
                raise ValueError("only sample-mode landings are known before the run")
            index = request["armed_at"]
            segment = self._segment_at(ant, index)
            if segment != request["segment"]:
                continue
            found[segment].append(hm.Commit(index - ant.segments[segment].start, request["group"], request["flip"]))
        return found

    def _segment_at(self, ant, index):
        for position, segment in enumerate(ant.segments):
            stop = ant.count if segment.stop is None else segment.stop
            if segment.start <= index < stop:
                return position
        return None

    def model(self, number, commits=None, luts=None, pulses=None):
        """Expected DAC beats of every segment, joined, and the path results."""
        ant = self.ants[number]
        commits = self.commits_of(number) if commits is None else commits
        beats = []
        results = []
        for position, segment in enumerate(ant.segments):
            stop = ant.count if segment.stop is None else segment.stop
            words = ant.words[segment.start:stop]
            tuser = ant.tuser[segment.start:stop]
            path = hm.TxPath(self.num_lut,
                             pulses=self.model_pulses(number, segment.pulses) if pulses is None else pulses,
                             luts=self.model_luts(number, segment.luts) if luts is None else luts)
            result = path.run(words, tuser, commits[position], group=segment.group, bank=segment.bank)
            results.append((result, path))
            beats += [int(beat) for beat in result.dac_beats(self.latency, len(words))]
        return beats, results

    def compare(self, number, expected=None):
        """Empty string when the DAC output of the antenna equals the model."""
        if expected is None:
            expected, _ = self.model(number)
        return mrun.compare_beats(self.result.dac_beats(number), expected, f"antenna {number} DAC")

    def read_beats(self, path):
        return [int(line, 16) for line in path.read_text().split()]


# shared settings of the directed tests

def standard_memories(num_lut):
    pulse = cfr_pulse.pulse_words()
    other = scaled_pulse(cfr_pulse.pulse_words(beta=3.0), 0.7)
    return {
        "lut_a": lut_set(num_lut, 3, 0.20),
        "lut_b": lut_set(num_lut, 4, -0.15),
        "pulse_a": [pulse, other],
        "pulse_b": [other, pulse],
    }


def running_fields(bank=0):
    fields = cfr_pulse.tuned_fields(rms=0.2, bank=bank)
    fields.update(out_ctrl=0, dpd_ctrl=regs.dpd_ctrl(0), out_ramp=32)
    return fields


def start(bench, ant, memories):
    bench.prepare(ant, memories["lut_a"], memories["lut_b"], memories["pulse_a"], memories["pulse_b"])
    bench.commit(ant, **running_fields())
    bench.step(ant, 300)


def random_beats(rng, count):
    return [int.from_bytes(rng.bytes(16), "little") for _ in range(count)]
