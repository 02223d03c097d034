import pathlib
import re

import numpy as np

import cfr_pulse
import hdfe_model as hm
import hdfe_model_regs as regs
import ofdm

ROOT = pathlib.Path(__file__).resolve().parents[2]
INTERFACE = ROOT / "doc" / "interface.rst"


def spec_latency():
    """Path latency L in input samples, as stated in the Transmit path section."""
    text = INTERFACE.read_text()
    start = text.find("Transmit path\n-------------")
    stop = text.find("\nRegisters\n---------", start)
    section = " ".join(text[start:stop].split())
    for pattern in (
        r"\bL\b\s*(?:=|is|equals)\s*(\d+)",
        r"latency L[^.]*?\bis\s+(\d+)",
        r"\bL\s*\(?(?:=|is)\s*(\d+)",
    ):
        found = re.search(pattern, section)
        if found:
            return int(found.group(1))
    return None


class Scenario:
    """Script lines and the settings they load, with the shadow tracked per antenna."""

    def __init__(self, build, folder):
        self.build = build
        self.num_ant = regs.BUILDS[build]["NUM_ANT"]
        self.num_lut = regs.BUILDS[build]["NUM_LUT"]
        self.folder = pathlib.Path(folder)
        self.folder.mkdir(parents=True, exist_ok=True)
        self.lines = []
        self.shadow = [regs.default_group(build) for _ in range(self.num_ant)]
        self.requests = [[] for _ in range(self.num_ant)]
        self.resets = [[] for _ in range(self.num_ant)]
        self.files = 0

    def line(self, text):
        self.lines.append(text)

    def data_file(self, beats):
        self.files += 1
        path = self.folder / f"beats{self.files}.txt"
        path.write_text("\n".join(beats) + "\n")
        return path

    # memories

    def load_pulse(self, antenna, stage, bank, words, resp="OKAY"):
        beats = cfr_pulse.beats(list(words) + [0] * (hm.PULSE_TAPS - len(words)))
        path = self.data_file(beats)
        self.line(f"axi_w 0x{regs.pulse_addr(antenna, stage, bank):06x} {len(beats)} {path} {resp}")

    def load_lut(self, antenna, bank, table, words, resp="OKAY"):
        beats = cfr_pulse.beats(list(words))
        path = self.data_file(beats)
        self.line(f"axi_w 0x{regs.lut_addr(antenna, bank, table):06x} {len(beats)} {path} {resp}")

    # registers

    def shadow_write(self, antenna, **fields):
        for name, value in fields.items():
            word = regs.FIELD_WORDS[name]
            value &= 0xFFFFFFFF
            self.line(f"apb_w 0x{regs.shadow_reg(antenna, word):04x} 0x{value:08x}")
            self.shadow[antenna][word] = regs.stored(self.build, word, value)

    def request(self, antenna, mode, flip=False, tag=None):
        if tag is not None:
            self.line(f"apb_w 0x{regs.ant_reg(antenna, regs.ANT_TAG_LO):04x} 0x{tag & 0xFFFFFFFF:08x}")
            self.line(f"apb_w 0x{regs.ant_reg(antenna, regs.ANT_TAG_HI):04x} 0x{(tag >> 32) & 0xFFFFFFFF:08x}")
        word = regs.commit_word(mode, flip)
        self.requests[antenna].append({"mode": mode, "flip": flip, "tag": tag, "group": list(self.shadow[antenna])})
        self.line(f"apb_w 0x{regs.ant_reg(antenna, regs.ANT_COMMIT_CTRL):04x} 0x{word:08x}")

    def wait_idle(self, antenna, cycles=200000):
        mask = (1 << regs.STATUS_PENDING_BIT) | (1 << regs.STATUS_FLIGHT_BIT)
        self.line(f"apb_poll 0x{regs.ant_reg(antenna, regs.ANT_COMMIT_STATUS):04x} 0 0x{mask:x} {cycles}")

    def soft_reset(self, mask):
        self.line(f"apb_w 0x{regs.REG_SOFT_RESET:04x} 0x{mask:08x}")

    def check_reg(self, address, expected, mask=0xFFFFFFFF):
        self.line(f"apb_r 0x{address:04x} 0x{expected & 0xFFFFFFFF:08x} 0x{mask:08x}")

    def write_script(self):
        path = self.folder / "path_script.txt"
        path.write_text("\n".join(self.lines + ["end"]) + "\n")
        return path


def commit_writes(result, antenna):
    """APB write events to COMMIT_CTRL of one antenna that carry a request."""
    address = regs.ant_reg(antenna, regs.ANT_COMMIT_CTRL)
    found = []
    for event in result.events("apb_w"):
        if int(event.fields[0], 16) == address and int(event.fields[1], 16) & (1 << regs.COMMIT_REQUEST_BIT):
            found.append(event)
    return found


def soft_reset_writes(result):
    return [event for event in result.events("apb_w") if int(event.fields[0], 16) == regs.REG_SOFT_RESET]


def landing_index(request, event, antenna, tuser, accepted, start=0, latency=None):
    """Input sample on which a request lands, from the accepted-sample log.

    The request is armed in the cycle after its write takes effect, so the
    first candidate is the next sample the event's accepted count has not
    yet included. With the latency given, nothing lands while the forced
    token of the segment starting at `start` is in flight. That window
    closes in the cycle the forced sample leaves the path, when sample
    start + L + 1 or + 2 is accepted, so a landing that falls there cannot
    be placed from the logs and is refused as a test error.
    """
    first = event.accepted[antenna]
    if request["mode"] == regs.MODE_TAG:
        if request["tag"] < event.time + regs.TAG_LEAD:
            return None
        index = next((item for item, time in accepted[first:] if time >= request["tag"]), None)
    elif request["mode"] == regs.MODE_SYMBOL:
        later = np.nonzero(np.asarray(tuser[first:]))[0]
        index = first + int(later[0]) if len(later) else None
    else:
        index = first
    if latency is None or index is None or not start < index <= start + latency + 3:
        return index

    if request["mode"] == regs.MODE_TAG:
        return None
    if index > start + latency or request["mode"] == regs.MODE_SAMPLE:
        raise ValueError(f"a commit due on sample {index} meets the end of the forced-token window")
    open_from = start + latency + 1
    if np.any(tuser[open_from:open_from + 3]):
        raise ValueError("a start of symbol at the end of the forced-token window")
    later = np.nonzero(np.asarray(tuser[open_from + 3:]))[0]
    return open_from + 3 + int(later[0]) if len(later) else None


def landings(scenario, result, antenna, tuser, latency=None):
    """Commits of one antenna as the model wants them."""
    events = commit_writes(result, antenna)
    if len(events) != len(scenario.requests[antenna]):
        raise AssertionError(
            f"antenna {antenna}: {len(events)} request writes logged, {len(scenario.requests[antenna])} scripted"
        )
    accepted = result.accepted(antenna)
    commits = []
    for request, event in zip(scenario.requests[antenna], events):
        if int(event.fields[3]) != 0:
            continue
        index = landing_index(request, event, antenna, tuser, accepted, latency=latency)
        if index is None:
            continue
        commits.append(hm.Commit(index, request["group"], request["flip"]))
    return commits


def unpack_beats(beats):
    beats = np.asarray([int(beat) for beat in beats], dtype=np.uint64)
    low = (beats & np.uint64(0xFFFFFFFF)).astype(np.int64)
    high = (beats >> np.uint64(32)).astype(np.int64)
    return low, high


def beat_samples(beats):
    low, high = unpack_beats(beats)
    samples = np.empty(2 * len(low), dtype=np.int64)
    samples[0::2] = low
    samples[1::2] = high
    return hm.split_words(samples)


def compare_beats(seen, expected, label, limit=8):
    """Empty string when equal, else a short report of the first differences."""
    seen = [int(beat) for beat in seen]
    expected = [int(beat) for beat in expected]
    problems = []
    if len(seen) != len(expected):
        problems.append(f"{label}: {len(seen)} beats seen, {len(expected)} expected")

    # Extra beats at the front are reported once and skipped, so that the
    # rest of the stream is still compared sample for sample.
    extra = len(seen) - len(expected)
    if 0 < extra <= 4 and seen[extra:extra + 64] == expected[:64]:
        problems.append(f"{label}: {extra} extra beats before the first expected one: "
                        + " ".join(f"{beat:016x}" for beat in seen[:extra]))
        seen = seen[extra:]
    count = min(len(seen), len(expected))
    wrong = [index for index in range(count) if seen[index] != expected[index]]
    if wrong:
        problems.append(f"{label}: {len(wrong)} of {count} beats differ, first at beat {wrong[0]}")
        for index in wrong[:limit]:
            problems.append(f"  beat {index}: seen {seen[index]:016x} expected {expected[index]:016x}")
    return "\n".join(problems)


class PathRun:
    """A top-level run of several antennas and the model of each."""

    def __init__(self, sim, name, antennas=None):
        self.sim = sim
        self.build = sim.build
        self.folder = pathlib.Path(sim.folder) / name
        self.scenario = Scenario(self.build, self.folder)
        self.num_lut = self.scenario.num_lut
        count = self.scenario.num_ant
        self.antennas = list(range(count)) if antennas is None else list(antennas)
        self.paths = {antenna: hm.TxPath(self.num_lut) for antenna in self.antennas}
        self.stims = {}
        self.predicted = {antenna: [] for antenna in self.antennas}

    def stimulus(self, antenna, words, tuser):
        self.stims[antenna] = (np.asarray(words, dtype=np.int64), np.asarray(tuser, dtype=np.int64))

    def pulse(self, antenna, stage, bank, words):
        self.scenario.load_pulse(antenna, stage, bank, words)
        self.paths[antenna].set_pulse(stage, bank, words)

    def lut(self, antenna, bank, table, words):
        self.scenario.load_lut(antenna, bank, table, words)
        self.paths[antenna].set_lut(bank, table, words)

    def luts(self, antenna, bank, tables):
        for table, words in enumerate(tables[:self.num_lut]):
            self.lut(antenna, bank, table, words)

    def symbol_commit(self, antenna, after, flip=False, **fields):
        """Commit in mode 1 requested once `after` samples are in, landing on the next marked sample."""
        self.scenario.line(f"wait_acc {antenna} {after}")
        self.scenario.shadow_write(antenna, **fields)
        self.scenario.request(antenna, regs.MODE_SYMBOL, flip=flip)
        tuser = self.stims[antenna][1]
        margin = after + 8 * len(fields) + 32 if after else 0
        if tuser[after:margin].any():
            raise ValueError(f"a start of symbol between samples {after} and {margin} makes the landing uncertain")
        landing = margin + int(np.nonzero(tuser[margin:])[0][0])
        self.predicted[antenna].append(landing)
        return landing

    def sample_commit(self, antenna, after, flip=False, **fields):
        self.scenario.line(f"wait_acc {antenna} {after}")
        self.scenario.shadow_write(antenna, **fields)
        self.scenario.request(antenna, regs.MODE_SAMPLE, flip=flip)
        self.predicted[antenna].append(None)

    def tag_commit(self, antenna, tag, flip=False, **fields):
        self.scenario.shadow_write(antenna, **fields)
        self.scenario.request(antenna, regs.MODE_TAG, flip=flip, tag=tag)
        self.predicted[antenna].append(None)

    def wait_idle(self):
        for antenna in self.stims:
            self.scenario.wait_idle(antenna)

    def model(self, antenna, commits):
        words, tuser = self.stims[antenna]
        return self.paths[antenna].run(words, tuser, commits)

    def predicted_commits(self, antenna):
        commits = []
        for request, landing in zip(self.scenario.requests[antenna], self.predicted[antenna]):
            commits.append(hm.Commit(landing, request["group"], request["flip"]))
        return commits

    def check_counters(self, antenna):
        """Counter reads against the model, for runs whose landings are all predicted."""
        result = self.model(antenna, self.predicted_commits(antenna))
        names = (
            (regs.ANT_CFR1_MISS, "cfr1_miss"),
            (regs.ANT_CFR2_MISS, "cfr2_miss"),
            (regs.ANT_CLIP_COUNT, "clip"),
            (regs.ANT_DPD_SAT, "dpd_sat"),
        )
        for offset, name in names:
            self.scenario.check_reg(regs.ant_reg(antenna, offset), result.counts[name])
        return result.counts

    def finish(self):
        for antenna, (words, _) in self.stims.items():
            self.scenario.line(f"wait_acc {antenna} {len(words)}")
        for antenna, (words, _) in self.stims.items():
            self.scenario.line(f"wait_dac {antenna} {len(words)}")

    def start(self):
        for antenna in self.stims:
            self.scenario.line(f"stream {antenna} 1")

    def execute(self, plusargs=(), watchdog=2000000):
        stim_files = {}
        for antenna, (words, tuser) in self.stims.items():
            path = self.folder / f"stim{antenna}.txt"
            with open(path, "w") as handle:
                for word, flag in zip(words, tuser):
                    handle.write(f"{int(flag)} {int(word) & 0xFFFFFFFF:08x}\n")
            stim_files[antenna] = path
        script = self.scenario.write_script()

        # the runner lives with the tests, so the model imports it only for a run
        import hdfe_sim

        self.result = hdfe_sim.run(
            self.folder / "run",
            build=self.build,
            script=script,
            stim=stim_files,
            dac=list(self.stims),
            acc=list(self.stims),
            plusargs=["+RUN=0", *plusargs],
            watchdog=watchdog,
        )
        return self.result

    def problems(self, latency):
        found = [] if self.result.passed else [self.result.summary()]
        found += [self.compare(antenna, latency) for antenna in self.stims]
        return "\n".join(item for item in found if item)

    def compare(self, antenna, latency):
        """Problems found on one antenna's DAC stream, empty when it matches."""
        words, tuser = self.stims[antenna]
        commits = landings(self.scenario, self.result, antenna, tuser, latency)
        problems = []
        for commit, landing in zip(commits, self.predicted[antenna]):
            if landing is not None and commit.index != landing:
                problems.append(f"antenna {antenna}: commit landed on sample {commit.index}, planned {landing}")
        self.model_result = self.model(antenna, commits)
        expected = self.model_result.dac_beats(latency, len(words))
        seen = self.result.dac_beats(antenna)
        report = compare_beats(seen, expected, f"antenna {antenna}")
        if report:
            problems.append(report)
        return "\n".join(problems)


def path_stimulus(count, seed, rms=0.2, peak_rate=0.002, symbol=250, tail=700):
    """Random samples with isolated peaks, a start of symbol every `symbol` samples, zeros at the end."""
    words = ofdm.random_words(count, seed, rms=rms, peak_rate=peak_rate)
    words[count - tail:] = 0
    tuser = np.zeros(count, dtype=np.int64)
    tuser[symbol::symbol] = 1
    return words, tuser


def level(value):
    return int(round(value * 32768))


def predistorter_fields(num_lut, scale=0x7000):
    delays = regs.dpd_delays(hm.predistorter_delays(num_lut))
    return {
        "dpd_ctrl": regs.dpd_ctrl(0, scale),
        "dpd_delay0": delays[0],
        "dpd_delay1": delays[1],
        "dpd_delay2": delays[2],
    }
