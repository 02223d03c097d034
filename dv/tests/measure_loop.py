"""Closed adaptation loop on the RTL: ACLR per iteration, latency and solves against lstsq."""

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import hdfe_model as hm  # noqa: E402
import hdfe_model_accum as accum  # noqa: E402
import hdfe_model_adapt as adapt  # noqa: E402
import hdfe_model_align as align  # noqa: E402
import hdfe_model_loop as model_loop  # noqa: E402
import hdfe_model_regs as regs  # noqa: E402
import hdfe_sim  # noqa: E402
import ofdm  # noqa: E402
import pa_model  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
OUT_DIR = ROOT / "build" / "vloop"

CYCLE_LIMIT = 368_640
ACLR_TARGET = -45.0
ITERATIONS = 5

SETUP_CYCLES = 80_000
STEP_CYCLES = {"large": 400_000, "small": 280_000}
SYMBOL = 1024

# segment of DAC beats measured per LUT state, after the landing
SETTLE_BEATS = 2_000
SEGMENT_BEATS = 1 << 17

REG = {
    0x1C0: "ADAPT_STAT",
    0x1C4: "ADAPT_ITER",
    0x1C8: "ADAPT_ERR",
    0x1CC: "ADAPT_REFUSE",
    0x1D0: "ADAPT_ROLLBK",
    0x1D4: "ADAPT_LAT",
    0x1D8: "ADAPT_LAT_MAX",
    0x1DC: "ADAPT_SAT",
    0x1E0: "ADAPT_STALE",
    0x10C: "COMMIT_STATUS",
    0x110: "EPOCH",
    0x114: "ADAPT_CTRL",
}
GLOBAL_REG = {
    0x0840: "ENG_STATUS",
    0x0844: "ENG_MAT_CYC",
    0x0860: "ALIGN_ERR",
    0x086C: "ENG_ABORTS",
    0x040C: "CAP_TAG",
    0x041C: "CAP_DONE",
    0x0420: "CAP_DISCARDS",
    0x0020: "IRQ_STATUS",
    0x0028: "IRQ_PENDING",
    0x0800: "ENG_CTRL",
    0x0810: "ADAPT_MARGIN",
    0x0814: "ADAPT_CEIL",
    0x0818: "ADAPT_LIMITS",
}

ENG = {
    "ENG_CTRL": 0x0800,
    "ADAPT_MU": 0x0804,
    "ADAPT_DELTA": 0x0808,
    "ADAPT_PIVOT": 0x080C,
    "ADAPT_MARGIN": 0x0810,
    "ADAPT_CEIL": 0x0814,
    "ADAPT_LIMITS": 0x0818,
    "ADAPT_MIN_E": 0x081C,
    "ADAPT_MIN_N": 0x0820,
}
DEFAULTS = {
    "ADAPT_MU": 0x0000_4000,
    "ADAPT_DELTA": 0x3586_37BD,
    "ADAPT_PIVOT": 0x3649_539C,
    "ADAPT_MARGIN": 0x4080_0000,
    "ADAPT_CEIL": 0x3DCC_CCCD,
    "ADAPT_LIMITS": 0x0040_0043,
    "ADAPT_MIN_E": 0x3F80_0000,
    "ADAPT_MIN_N": 0x0000_2000,
}

IRQ_FLIP_REFUSED = 8
IRQ_HALT = 1 << 26
IRQ_MATRIX = 1 << 27
IRQ_REFUSED = 1 << 28
IRQ_ROLLBACK = 1 << 29

ST_SW_PENDING = 1
ST_SW_FLIGHT = 2
ST_ENG_PENDING = 4
ST_ENG_FLIGHT = 8
ST_BANK = 0x10
ST_OWNER = 0x20


def fp32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def fp32_value(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def stat_fields(value):
    return {
        "state": value & 7,
        "halted": (value >> 4) & 1,
        "reason": (value >> 8) & 0xF,
        "rollbacks": (value >> 16) & 0xF,
        "refusals": (value >> 20) & 0xF,
    }


# run description


@dataclass
class Step:
    """Options of one capture: register writes before it, PA swaps, a disturbance."""

    pre: dict = field(default_factory=dict)
    # register writes of the settings event, made while the capture is processed
    during: dict = field(default_factory=dict)
    pa: str = None
    pa_back: str = None
    pa_ant: int = None
    event: str = None
    phase: int = -1
    at: int = 0
    rearm: int = 0


@dataclass
class LoopRun:
    folder: Path
    build: str
    ants: list
    steps: list
    engine: dict = field(default_factory=dict)
    pa: dict = field(default_factory=dict)
    scale: int = adapt.INDEX_SCALE
    stimulus: str = "carrier"
    seed: int = 3
    dump: bool = True
    tables_b: bool = False
    dac_files: bool = False
    retry: int = 2
    tables: bool = False

    def __post_init__(self):
        self.folder = Path(self.folder).resolve()
        self.folder.mkdir(parents=True, exist_ok=True)
        self.table = adapt.TABLES[self.build]
        self.loop = pa_model.default_loop(7, seed=1)

    def pa_of(self, ant):
        return model_loop.pa_set(self.pa.get(ant, "default"))

    def cycles(self):
        """Stimulus and watchdog length, with room for two captures taken again."""
        return SETUP_CYCLES + STEP_CYCLES[self.build] * (len(self.steps) + min(self.retry, 1) * 2)

    def setup_lines(self):
        """Register writes before adaptation starts: the engine settings a run changes from reset.

        The coefficient tables and delays reset to the documented default set,
        which is the model's, so they are written only when tables is set.
        """
        lines = []
        words = self.table.map_words()
        delays = self.table.delay_words()
        for ant in self.ants if self.tables else []:
            for word in range(-(-self.table.num_coef // 4)):
                lines.append((regs.ant_reg(ant, 0x180 + 4 * word), words[word]))
            for index, word in enumerate(delays[:2 if self.build == "small" else 3]):
                lines.append((regs.shadow_reg(ant, regs.DPD_DELAY0 + index), word))
        for name, value in self.engine.items():
            lines.append((ENG[name], value))
        return lines

    def stim_words(self, count):
        if self.stimulus == "tone":
            return model_loop.tone(count)
        return model_loop.carrier(count, seed=ofdm.DEFAULT_SEED + self.seed)

    def write_files(self):
        folder = self.folder
        self.loop.write(folder / "rfloop.txt")
        count = self.cycles()
        words = self.stim_words(count)
        tuser = (np.arange(count) % SYMBOL) == 0
        stim = {}
        for ant in self.ants:
            stim[ant] = folder / f"stim{ant}.txt"
            ofdm.write_stim(stim[ant], words, tuser)
        (folder / "setup.txt").write_text("".join(f"{a:04x} {v:08x}\n" for a, v in self.setup_lines()))
        identity = np.zeros(hm.LUT_ENTRIES, np.int64)
        identity[:] = adapt.LUT_ONE
        write_lut(folder / "luta.txt", hm.join_words(identity, np.zeros(hm.LUT_ENTRIES, np.int64)))
        if self.tables_b:
            write_lut(folder / "lutb.txt", tables_b_words())
        for name in model_loop.PA_NAMES:
            model_loop.write_pa(folder / f"pa_{name}.txt", model_loop.pa_set(name), self.loop.seed)
        return stim

    def plusargs(self):
        folder = self.folder
        args = [
            f"+RFLOOP={folder / 'rfloop.txt'}",
            f"+ANT={self.ants[-1]}",
            f"+ANTS={sum(1 << ant for ant in self.ants)}",
            f"+STEPS={len(self.steps)}",
            f"+SETUP={folder / 'setup.txt'}",
            f"+LUTA={folder / 'luta.txt'}",
            f"+DPDCTRL={regs.dpd_ctrl(False, self.scale)}",
            f"+DUMP={int(self.dump)}",
            f"+RETRY={self.retry}",
            "+SYMLEN=1024",
        ]
        if self.tables_b:
            args.append(f"+LUTB={folder / 'lutb.txt'}")
        for ant, name in self.pa.items():
            args.append(f"+RFLOOP_PA{ant}={folder / f'pa_{name}.txt'}")
        for index, step in enumerate(self.steps):
            if step.pre:
                path = folder / f"pre{index}.txt"
                path.write_text("".join(f"{ENG.get(k, k):04x} {v:08x}\n" for k, v in step.pre.items()))
                args.append(f"+PRE{index}={path}")
            if step.pa:
                args.append(f"+PA{index}={folder / f'pa_{step.pa}.txt'}")
            if step.pa_back:
                args.append(f"+PAB{index}={folder / f'pa_{step.pa_back}.txt'}")
            if step.pa_ant is not None:
                args.append(f"+PA_ANT{index}={step.pa_ant}")
            if step.event:
                args += [f"+EV{index}={step.event}", f"+EV_PHASE{index}={step.phase}", f"+EV_AT{index}={step.at}"]
            if step.during:
                path = folder / f"during{index}.txt"
                path.write_text("".join(f"{ENG.get(k, k):04x} {v:08x}\n" for k, v in step.during.items()))
                args.append(f"+EV_SET{index}={path}")
            if step.rearm:
                args.append(f"+REARM{index}={int(step.rearm)}")
        return args

    def run(self, runner=None, timeout=3600):
        stim = self.write_files()
        args = self.plusargs()
        watchdog = self.cycles() + 200_000
        dac = list(self.ants) if self.dac_files else False
        kwargs = dict(test="loop_run", stim=stim, dac=dac, plusargs=args, watchdog=watchdog,
                      timeout=timeout)
        if runner is None:
            result = hdfe_sim.run(self.folder / "run", build=self.build, **kwargs)
        else:
            result = runner.run(**kwargs)
        return LoopResult(self, result)


def write_lut(path, words):
    with open(path, "w") as out:
        for first in range(0, len(words), 4):
            beat = 0
            for index, word in enumerate(words[first:first + 4]):
                beat |= (int(word) & 0xFFFFFFFF) << (32 * index)
            out.write(f"{beat:032x}\n")
    return path


def tables_b_words():
    """Software's own LUT 0 for a carrier change: a gentle gain curve."""
    entries = np.arange(hm.LUT_ENTRIES) / (hm.LUT_ENTRIES - 1)
    gain_i = np.round(adapt.LUT_ONE * (1.0 + 0.21 * entries**2)).astype(np.int64)
    gain_q = np.round(adapt.LUT_ONE * 0.03 * entries).astype(np.int64)
    return hm.join_words(gain_i, gain_q)


# results


def read_beats(path):
    return [int(line, 16) for line in Path(path).read_text().split()]


def beat_words(beats):
    return np.asarray([(beat >> (32 * index)) & 0xFFFFFFFF for beat in beats for index in range(4)], np.int64)


class LoopResult:
    def __init__(self, run, sim_result):
        self.run = run
        self.sim = sim_result
        self.outdir = sim_result.outdir
        self.num_lut = hdfe_sim.BUILDS[run.build]["NUM_LUT"]
        self.num_coef = hdfe_sim.BUILDS[run.build]["NUM_COEF"]

    @property
    def passed(self):
        return self.sim.passed

    def summary(self):
        return self.sim.summary()

    def regs(self, label):
        """Registers logged under label, by name (per-antenna offsets and global addresses)."""
        found = {}
        for event in self.sim.events("eng_reg"):
            # the last line of a stopped run can be cut short
            if len(event.fields) < 4 or event.fields[0] != label:
                continue
            address = int(event.fields[1], 16)
            value = int(event.fields[2], 16)
            if address >= 0x1000:
                name = REG.get((address - 0x1000) % 0x400, f"0x{address:04x}")
            else:
                name = GLOBAL_REG.get(address, f"0x{address:04x}")
            found[name] = value
            found[name + ".err"] = int(event.fields[3])
        return found

    def events(self, kind):
        return self.sim.events(kind)

    def irq_pin(self, label):
        found = [event.fields[1] for event in self.sim.events("loop_irq") if event.fields[0] == label]
        return int(found[0]) if found else None

    def step_events(self, kind):
        return {int(event.fields[0]): event for event in self.sim.events(kind)}

    def probes(self, label):
        return {int(event.fields[1]): int(event.fields[2]) for event in self.sim.events("loop_probe")
                if event.fields[0] == label}

    def captured_ant(self, step):
        event = self.step_events("loop_cap").get(step)
        return None if event is None else int(event.fields[1])

    def steps_done(self):
        return sorted(self.step_events("loop_done"))

    def luts(self, label):
        """{bank: [(I, Q) per LUT]} from a LUT dump."""
        path = self.outdir / f"lut_{label}.txt"
        words = beat_words(read_beats(path))
        per_lut = hm.LUT_ENTRIES
        banks = {}
        for bank in range(2):
            tables = []
            for table in range(self.num_lut):
                first = (bank * self.num_lut + table) * per_lut
                tables.append(hm.split_words(words[first:first + per_lut]))
            banks[bank] = tables
        return banks

    def coefs(self, label):
        path = self.outdir / f"coef_{label}.txt"
        entries = accum.unpack_matrix(read_beats(path))
        return model_loop.entries_complex(entries[:self.num_coef]), entries

    def matrix(self, label):
        return accum.unpack_matrix(read_beats(self.outdir / f"mat_{label}.txt"))

    def capture(self, label):
        return [beat_words(read_beats(self.outdir / f"cap_{label}_{name}.txt")) for name in ("x", "u", "y")]

    def dac(self, ant):
        return np.asarray(self.sim.dac_beats(ant), dtype=np.uint64)


# analysis


def landings(result, ant):
    """(step, DAC beat count, kind) of every bank change of the antenna: an update or a rollback."""
    found = []
    before = result.regs(f"start_a{ant}")
    for step in result.steps_done():
        if result.captured_ant(step) != ant:
            continue
        after = result.regs(f"flip{step}")
        if after.get("COMMIT_STATUS", 0) & ST_BANK != before.get("COMMIT_STATUS", 0) & ST_BANK:
            kind = "update" if after.get("ADAPT_ITER", 0) > before.get("ADAPT_ITER", 0) else "rollback"
            landed = result.step_events("loop_landed").get(step)
            if landed is None:
                break
            found.append((step, landed.dac[ant], kind))
        before = after
    return found


def aclr_per_state(result, ant):
    """(step, kind, ACLR) of the PA output for the starting tables and after each bank change."""
    beats = result.dac(ant)
    start = [event for event in result.events("loop_start")][0].dac[ant]
    points = [(None, start, "start")] + landings(result, ant)
    values = []
    for index, (step, first, kind) in enumerate(points):
        first += SETTLE_BEATS
        stop = first + SEGMENT_BEATS
        if index + 1 < len(points):
            stop = min(stop, points[index + 1][1])
        stop = min(stop, len(beats))
        if stop - first < SEGMENT_BEATS // 4:
            values.append((step, kind, None))
            continue
        values.append((step, kind, model_loop.aclr_of_beats(beats[first:stop], result.run.pa_of(ant),
                                                           result.run.loop.seed, ant)))
    return values


def aclr_after_updates(values, count):
    """ACLR of the state made live by the count-th update, or None."""
    updates = [value for _, kind, value in values if kind == "update"]
    return updates[count - 1] if len(updates) >= count else None


@dataclass
class SolveCheck:
    step: int
    kappa: float
    error: float
    bound: float
    delta: int

    @property
    def ok(self):
        return self.error < self.bound


def check_solve(result, step, delta_bits):
    """Coefficients of a step against lstsq of the basis from the bit-exact alignment of its capture."""
    label = f"{step}"
    x_words, u_words, y_words = result.capture(label)
    found = align.align(x_words, u_words, y_words)
    if found.fail:
        return None
    z = (found.z[0] + 1j * found.z[1]) / 32768.0
    u = (found.u[0] + 1j * found.u[1]) / 32768.0
    table = result.run.table
    phi = adapt.basis(z, table)
    goal = adapt.target(u)
    entries = model_loop.matrix_complex(result.matrix(label), table.num_coef)
    gram, _ = adapt.matrix_system(entries, table.num_coef)
    mu = model_loop.load_of(gram, delta_bits)
    reference = model_loop.reference_solve(phi, goal, mu)
    coefs, _ = result.coefs(label)
    error = float(np.linalg.norm(coefs - reference) / np.linalg.norm(reference))
    kappa = model_loop.kappa(gram, mu)
    return SolveCheck(step, kappa, error, model_loop.SOLVE_ERROR_PER_KAPPA * kappa, delta_bits)


def solved_steps(result):
    """Steps after which the coefficient region changed."""
    steps = []
    previous = (result.outdir / f"coef_start_a{result.run.ants[0]}.txt").read_text()
    for step in result.steps_done():
        path = result.outdir / f"coef_{step}.txt"
        if not path.exists():
            continue
        text = path.read_text()
        if text != previous:
            steps.append(step)
        previous = text
    return steps


def residual_rise(result, step, delta_bits):
    """dB by which the RTL coefficients miss the least-squares residual of the reference."""
    x_words, u_words, y_words = result.capture(f"{step}")
    found = align.align(x_words, u_words, y_words)
    z = (found.z[0] + 1j * found.z[1]) / 32768.0
    u = (found.u[0] + 1j * found.u[1]) / 32768.0
    phi = adapt.basis(z, result.run.table)
    goal = adapt.target(u)
    entries = model_loop.matrix_complex(result.matrix(f"{step}"), result.run.table.num_coef)
    gram, _ = adapt.matrix_system(entries, result.run.table.num_coef)
    reference = model_loop.reference_solve(phi, goal, model_loop.load_of(gram, delta_bits))
    coefs, _ = result.coefs(f"{step}")
    return 10 * np.log10(np.sum(np.abs(phi @ coefs - goal) ** 2) / np.sum(np.abs(phi @ reference - goal) ** 2))


def check_build(result, step):
    """The bank built in step against the bit-exact builder model; returns (problems, saturated count)."""
    label = f"{step}"
    capture_bank = (result.regs(f"done{step}")["CAP_TAG"] >> 4) & 1
    banks = result.luts(label)
    _, pairs = result.coefs(label)
    mu_raw = result.run.engine.get("ADAPT_MU", DEFAULTS["ADAPT_MU"]) & 0xFFFF
    tables, saturated = model_loop.build_exact(pairs[:result.num_coef], result.run.table.map_words(),
                                               banks[capture_bank], result.run.scale, mu_raw, result.num_lut)
    problems = []
    for index, (wanted, seen) in enumerate(zip(tables, banks[1 - capture_bank])):
        wrong = np.nonzero((wanted[0] != seen[0]) | (wanted[1] != seen[1]))[0]
        if len(wrong):
            entry = wrong[0]
            problems.append(f"step {step}: LUT {index} of bank {1 - capture_bank} differs in {len(wrong)} entries, "
                            f"first {entry}: ({seen[0][entry]}, {seen[1][entry]}), model "
                            f"({wanted[0][entry]}, {wanted[1][entry]})")
    return problems, saturated


def built_steps(result):
    """Steps whose run requested a flip, by ADAPT_ITER."""
    steps = []
    last = {ant: result.regs(f"start_a{ant}") for ant in result.run.ants}
    for step in result.steps_done():
        ant = result.captured_ant(step)
        after = result.regs(f"flip{step}")
        if after.get("ADAPT_ITER", 0) > last[ant].get("ADAPT_ITER", 0):
            steps.append(step)
        last[ant] = after
    return steps


# five-iteration target


# antennas of the target test in make test, one a build to keep the CI time, with the second PA model
# and an antenna other than 0 in the small build; make aclr-loop adapts every antenna
CI_ANTS = {"large": [0], "small": [1]}


def build_ants(build):
    return list(range(hdfe_sim.BUILDS[build]["NUM_ANT"]))


def target_loop(build, folder=None, iterations=ITERATIONS, ants=None, engine=None, tables=False):
    """Five adaptation iterations per antenna, every antenna with its own PA, all of them by default."""
    ants = build_ants(build) if ants is None else list(ants)
    pa = {ant: model_loop.ANTENNA_PA[ant] for ant in ants if ant}
    # every capture after a landing evaluates it and updates again, so iterations captures per antenna
    # make the updates, and one more step evaluates the first antenna's last update and gives the DAC
    # beats after the other antennas' last landings; a refused capture is taken again but goes to the
    # next antenna of the round robin, so a run with a refusal leaves some antenna short of its updates
    steps = [Step() for _ in range(iterations * len(ants) + 1)]
    name = f"target_{build}" + ("" if ants == build_ants(build) else "_" + "".join(map(str, ants)))
    folder = folder or OUT_DIR / name
    return LoopRun(folder, build, ants, steps, pa=pa, dac_files=True, engine=dict(engine or {}), tables=tables)


def target_run(build, folder=None, iterations=ITERATIONS, runner=None, ants=None, engine=None, tables=False):
    run = target_loop(build, folder, iterations, ants, engine, tables)
    # about two minutes of simulation a step
    return run.run(runner, timeout=max(3600, 300 * len(run.steps)))


def target_result(build, folder, saved, iterations=ITERATIONS, ants=None):
    """The result of a target run already made in folder, from its saved simulator status."""
    run = target_loop(build, folder, iterations, ants)
    outdir = run.folder / "run"
    files = {f"dac{ant}": outdir / f"dac{ant}.txt" for ant in run.ants}
    files["events"] = outdir / "events.txt"
    sim = hdfe_sim.SimResult(saved["passed"], saved["errors"], saved["returncode"], saved["log"],
                             outdir, files)
    return LoopResult(run, sim)


def report(result):
    """Figures of a target run: ACLR per LUT state, latencies and solves."""
    lines = []
    figures = {"aclr": {}, "lat": {}, "lat_max": {}, "solves": [], "problems": []}
    for ant in result.run.ants:
        values = aclr_per_state(result, ant)
        figures["aclr"][ant] = values
        text = ", ".join(f"{kind} " + ("n/a" if value is None else f"{value:.2f}") for _, kind, value in values)
        lines.append(f"antenna {ant} ({result.run.pa.get(ant, 'default')} PA): ACLR per iteration {text} dBc")
        lats = [result.regs(f"flip{step}").get("ADAPT_LAT") for step in result.steps_done()
                if result.captured_ant(step) == ant]
        end = result.regs(f"end_a{ant}")
        figures["lat"][ant] = lats
        figures["lat_max"][ant] = end.get("ADAPT_LAT_MAX")
        lines.append(f"antenna {ant}: ADAPT_LAT {lats}, ADAPT_LAT_MAX {end.get('ADAPT_LAT_MAX')}, "
                     f"ADAPT_ITER {end.get('ADAPT_ITER')}, ADAPT_ROLLBK {end.get('ADAPT_ROLLBK')}, "
                     f"ADAPT_REFUSE {end.get('ADAPT_REFUSE')}, ADAPT_STAT 0x{end.get('ADAPT_STAT', 0):08x}")
    for ant in result.run.ants:
        errors = [fp32_value(result.regs(f"done{step}")["ALIGN_ERR"]) for step in result.steps_done()
                  if result.captured_ant(step) == ant and "ALIGN_ERR" in result.regs(f"done{step}")]
        rises = [after / before for before, after in zip(errors, errors[1:]) if before > 0]
        figures.setdefault("rise", {})[ant] = max(rises, default=None)
        lines.append(f"antenna {ant}: ALIGN_ERR per capture "
                     f"{', '.join(f'{10 * np.log10(value):.2f}' for value in errors if value > 0)} dB, largest rise "
                     f"{'n/a' if not rises else f'{max(rises):.3f}'} (ADAPT_MARGIN compares it)")
    for step in built_steps(result):
        problems, _ = check_build(result, step)
        figures["problems"] += problems
        lines.append(f"step {step} (antenna {result.captured_ant(step)}): built tables "
                     f"{'differ from the model' if problems else 'equal the model'}")
    delta = result.run.engine.get("ADAPT_DELTA", DEFAULTS["ADAPT_DELTA"])
    for step in solved_steps(result):
        check = check_solve(result, step, delta)
        if check is None:
            figures["problems"].append(f"step {step}: the model cannot align the capture")
            continue
        figures["solves"].append(check)
        rise = residual_rise(result, step, delta)
        lines.append(f"step {step} (antenna {result.captured_ant(step)}): solve error {check.error:.2e}, "
                     f"kappa {check.kappa:.3g}, bound {check.bound:.2e}{'' if check.ok else '  FAIL'}, "
                     f"residual {rise:+.4f} dB against lstsq")
    return lines, figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=["large", "small", "both"], default="both")
    parser.add_argument("--iterations", type=int, default=ITERATIONS)
    parser.add_argument("--ants", help="antennas to adapt, for example 0 or 01; every antenna of the build by default")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="write an engine register before adaptation starts, for example ADAPT_MARGIN=0x40800000")
    parser.add_argument("--tables", action="store_true",
                        help="write the model's coefficient tables and delays instead of relying on their reset values")
    parser.add_argument("--unfinished", action="store_true",
                        help="report on the files of a run that was stopped, without running the simulation")
    args = parser.parse_args()
    engine = {name: int(value, 0) for name, value in (item.split("=") for item in args.set)}
    builds = ["large", "small"] if args.build == "both" else [args.build]
    failed = False
    table = []
    for build in builds:
        ants = None if args.ants is None else [int(ant) for ant in args.ants if int(ant) in build_ants(build)]
        if args.unfinished:
            folder = target_loop(build, None, args.iterations, ants, engine, args.tables).folder
            stopped = {"passed": False, "errors": -1, "returncode": None, "log": "stopped before its end"}
            result = target_result(build, folder, stopped, args.iterations, ants)
        else:
            result = target_run(build, iterations=args.iterations, ants=ants, engine=engine, tables=args.tables)
        print(f"{build} build: {result.summary().splitlines()[0]}")
        lines, figures = report(result)
        print("\n".join(lines))
        for ant, values in figures["aclr"].items():
            final = aclr_after_updates(values, args.iterations)
            updates = [value for _, kind, value in values if kind == "update"]
            table.append((build, ant, result.run.pa.get(ant, "default"), values[0][2], final,
                          figures["lat_max"].get(ant), len(updates), updates[-1] if updates else None))
            if final is None or final > ACLR_TARGET:
                print(f"antenna {ant}: ACLR target of {ACLR_TARGET} dBc after {args.iterations} iterations missed")
                failed = True
        for ant, value in figures["lat_max"].items():
            if value is None or value >= CYCLE_LIMIT:
                print(f"antenna {ant}: ADAPT_LAT_MAX {value} is not under {CYCLE_LIMIT}")
                failed = True
        if not result.passed or any(not check.ok for check in figures["solves"]) or figures["problems"]:
            failed = True
    print(f"build  antenna  PA      uncorrected dBc  after {args.iterations} updates dBc  ADAPT_LAT_MAX  "
          "updates  after the last dBc")

    def text(value):
        return "n/a" if value is None else f"{value:.2f}"

    for build, ant, pa, start, final, lat_max, count, last in table:
        print(f"{build:5s}  {ant:7d}  {pa:6s}  {text(start):>15s}  {text(final):>20s}  {str(lat_max):>13s}  "
              f"{count:7d}  {text(last):>18s}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
