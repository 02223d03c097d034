"""Verilator build and run of the top-level testbench."""

import fcntl
import hashlib
import os
import re
import resource
import shutil
import subprocess
import uuid
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SIM_DIR = ROOT / "build" / "sim"
TB_DIR = ROOT / "dv" / "tb"
COVERAGE_DIR = ROOT / "build" / "coverage"
COVERAGE_CONFIG = ROOT / "dv" / "coverage" / "coverage.vlt"

BUILDS = {
    "large": {"NUM_ANT": 4, "NUM_LUT": 12, "NUM_COEF": 40, "NUM_LANES": 64, "AXI_ID_W": 4},
    "small": {"NUM_ANT": 2, "NUM_LUT": 8, "NUM_COEF": 24, "NUM_LANES": 32, "AXI_ID_W": 4},
}


def tb_files():
    """Testbench sources: the package first, the top module last."""
    models = sorted(p for p in TB_DIR.glob("hdfe_tb_*.sv") if p.name != "hdfe_tb_pkg.sv")
    return [TB_DIR / "hdfe_tb_pkg.sv", *models, TB_DIR / "hdfe_tb.sv"]


def tb_cpp_files():
    return sorted(TB_DIR.glob("hdfe_tb_*.cpp"))


# The same model as --binary, compiled by make below. Verilator's gate
# optimization is off, because it took 359 of the 425 s of Verilator on the
# small instrumented build, and the model without it simulates as fast.
VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "-fno-gate",
    "-Wno-fatal",
    "--x-initial",
    "unique",
    "--x-assign",
    "unique",
    "-j",
    str(len(os.sched_getaffinity(0))),
    "--top-module",
    "hdfe_tb",
]

# Model code is compiled at -O1 and run-once code (constructors, settling) at
# -O0. The testbench's initial blocks become one coroutine of several MB, which
# gcc takes many minutes to optimize on one core while the others idle, so a
# file holding only initial blocks is compiled at -O0 with the -O0 precompiled
# header. The rules are private, so the headers keep their own flags.
# Verilator concatenates the smaller files into vm_classes groups, and a rule
# for a file inside a group has no effect, so in practice only the coroutine's
# file is compiled at -O0. -O2 is not used, because the small build took 767
# CPU seconds to compile instead of 179 and a closed-loop run of it was slower.
OPT_RULES = """\
OPT_FAST = -O1
OPT_SLOW = -O0
OPT_GLOBAL = -O1
"""
INITIAL_ONLY = """\
{obj}: private OPT_FAST = -O0
{obj}: private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
{obj}: $(VK_PCH_H).slow.gch
"""
# Timed initial blocks (the bus and PA models) run for the whole simulation,
# so their files stay at -O1 unless they are as large as the test coroutine's.
SLOW_TIMED_BYTES = 4_000_000
# the wrappers of DPI imports land in the file of the initial blocks that call them
INITIAL_TAGS = ("___eval_initial__", "____Vdpiimwrap_")
MAKE_JOBS = int(os.environ.get("HDFE_MAKE_JOBS", len(os.sched_getaffinity(0))))

RESP = {"OKAY": 0, "SLVERR": 2, "DECERR": 3}


class BuildError(RuntimeError):
    pass


# compiler cache
# Where ccache is installed, every Verilator build of the suite, top or
# unit, compiles its C++ through it. Its key holds the compiler, every flag
# and the text of the source and of each header it reads, so only a compile
# of identical input is served from the cache, and a failed compile is not
# stored. The cache lives in the build folder unless CCACHE_DIR names another.
CCACHE_DIR = ROOT / "build" / "ccache"


def use_compiler_cache():
    """Routes the C++ compiles of later Verilator builds of this process and its children through ccache."""
    if shutil.which("ccache") is None or "OBJCACHE" in os.environ:
        return
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(CCACHE_DIR))
    # paths under the root are hashed relative to the build folder, so a copy
    # of the tree elsewhere shares the entries
    os.environ["CCACHE_BASEDIR"] = str(ROOT)


def source_name(path):
    """Name of a source as Verilator is given it from the root.

    Verilator writes the names into the C++ it generates, so without coverage
    they are relative and a copy of the tree generates the same text. The
    coverage report finds the checker files by their absolute names.
    """
    path = Path(path)
    if coverage_on() or not path.is_relative_to(ROOT):
        return str(path)
    return str(path.relative_to(ROOT))


# coverage
# make test sets HDFE_COVERAGE=1. Every bench, top or unit, then carries
# line, branch and cover-point counters, and every run writes its own data
# file under build/coverage/data for make coverage.
def coverage_on():
    return os.environ.get("HDFE_COVERAGE", "0") == "1"


def coverage_flags():
    """Verilator flags of an instrumented bench, or none."""
    if not coverage_on():
        return []
    return ["--coverage-line", "--coverage-user", str(COVERAGE_CONFIG)]


# Line and branch counters double the run time of a top-level simulation.
# With HDFE_COVERAGE_LINES=0, which conftest.py sets for the tests whose
# points other tests hit, a test runs on a second top build that keeps the
# assertions and cover points but has no such counters.
def line_coverage():
    return coverage_on() and os.environ.get("HDFE_COVERAGE_LINES", "1") == "1"


def variant(build):
    """Folder and coverage bench name of the top build that runs now."""
    return f"{build}_cover" if coverage_on() and not line_coverage() else build


def top_coverage_flags():
    if line_coverage():
        return coverage_flags()
    if coverage_on():
        return ["--coverage-user", str(COVERAGE_CONFIG)]
    return []


def run_label():
    """File-name form of the running test's id, so the data of each test can be told apart."""
    test = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" (", 1)[0]
    test = test.rpartition("/")[2].replace("::", "--")
    return re.sub(r"[^\w.-]+", "_", test).strip("_")[:150] or "run"


def coverage_plusargs(bench):
    """Run argument that names a fresh data file for one run of a bench, or none."""
    if not coverage_on():
        return []
    folder = COVERAGE_DIR / "data" / bench
    folder.mkdir(parents=True, exist_ok=True)
    name = f"{run_label()}.{uuid.uuid4().hex[:12]}.dat"
    return [f"+verilator+coverage+file+{folder / name}"]


def coverage_digest(flags=None):
    """Build-cache key part of the coverage settings."""
    flags = coverage_flags() if flags is None else flags
    return repr(flags).encode() + (COVERAGE_CONFIG.read_bytes() if flags else b"")


def filelist():
    """Include folders and sources named by the RTL file lists.

    HDFE_SIM_FILELIST replaces rtl/hdfe.f, for a top that lives elsewhere.
    """
    top_list = Path(os.environ.get("HDFE_SIM_FILELIST", ROOT / "rtl" / "hdfe.f"))
    lists = [top_list]
    check_list = ROOT / "rtl" / "check" / "check.f"
    if check_list.exists() and "HDFE_SIM_FILELIST" not in os.environ:
        lists.append(check_list)
    incdirs, sources = [], []
    for path in lists:
        if not path.exists():
            raise BuildError(f"file list {path} does not exist")
        _read_list(path, incdirs, sources)
    return incdirs, sources


def _resolve(text):
    path = Path(text)
    return path if path.is_absolute() else ROOT / path


def _read_list(path, incdirs, sources):
    words = []
    for raw in path.read_text().splitlines():
        words += raw.split("//")[0].split("#")[0].split()
    words = iter(words)
    for word in words:
        if word in ("-I", "-f", "-F"):
            argument = next(words, "")
            if word == "-I":
                incdirs.append(_resolve(argument))
            else:
                _read_list(_resolve(argument), incdirs, sources)
        elif word.startswith("-I"):
            incdirs.append(_resolve(word[2:]))
        elif word.startswith("+incdir+"):
            incdirs.extend(_resolve(d) for d in word[8:].split("+") if d)
        elif not word.startswith(("-", "+")):
            sources.append(_resolve(word))


def _digest(build, incdirs, sources):
    digest = hashlib.sha256()
    digest.update(repr((build, BUILDS[build], VERILATOR_FLAGS, OPT_RULES, INITIAL_ONLY, SLOW_TIMED_BYTES,
                          INITIAL_TAGS)).encode())
    digest.update(coverage_digest(top_coverage_flags()))
    files = list(sources) + tb_files() + sorted(TB_DIR.glob("*.svh")) + tb_cpp_files()
    for folder in incdirs:
        if folder.is_dir():
            files += sorted(p for p in folder.iterdir() if p.is_file())
    for path in files:
        digest.update(str(path).encode())
        digest.update(path.read_bytes() if path.exists() else b"missing")
    return digest.hexdigest()[:16]


_BUILT = {}


def prepare(build="large"):
    """Builds the testbench for one build once and returns the binary."""
    if build not in BUILDS:
        raise ValueError(f"unknown build {build}")
    name = variant(build)
    if name in _BUILT:
        return _BUILT[name]
    incdirs, sources = filelist()
    digest = _digest(build, incdirs, sources)
    folder = SIM_DIR / name
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / f"obj_{digest}" / "Vhdfe_tb"
    with open(SIM_DIR / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not binary.exists():
            _compile(build, digest, incdirs, sources, folder)
        # other test runs may still be about to start an older binary, so
        # the three newest are kept
        objects = sorted(folder.glob("obj_*"), key=lambda p: p.stat().st_mtime, reverse=True)
        for old in objects[3:]:
            if old != binary.parent:
                shutil.rmtree(old, ignore_errors=True)
    _BUILT[name] = binary
    return binary


def _compile(build, digest, incdirs, sources, folder):
    obj = folder / f"obj_{digest}"
    scratch = folder / f"tmp_{digest}"
    shutil.rmtree(scratch, ignore_errors=True)
    command = ["verilator", *VERILATOR_FLAGS, *top_coverage_flags(), "-Mdir", str(scratch), "-o", "Vhdfe_tb"]
    command += [f"-G{name}={value}" for name, value in BUILDS[build].items()]
    command += [f"-I{source_name(d)}" for d in incdirs] + [f"-I{source_name(TB_DIR)}"]
    testbench = tb_files()
    command += [source_name(path) for path in [testbench[0], *sources, *testbench[1:]]]
    command += [str(path) for path in tb_cpp_files()]
    log = folder / f"build_{digest}.log"
    start = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            rules = scratch / "hdfe_opt.mk"
            rules.write_text(OPT_RULES + "".join(INITIAL_ONLY.format(obj=name)
                                                 for name in initial_only(scratch)))
            out.flush()
            result = subprocess.run(["make", "-C", str(scratch), "-f", "Vhdfe_tb.mk", "-f", rules.name,
                                     "-j", str(MAKE_JOBS)], stdout=out, stderr=subprocess.STDOUT)
        end = resource.getrusage(resource.RUSAGE_CHILDREN)
        cpu = end.ru_utime + end.ru_stime - start.ru_utime - start.ru_stime
        out.write(f"build of {variant(build)}: {cpu:.0f} CPU seconds\n")
    if result.returncode != 0 or not (scratch / "Vhdfe_tb").exists():
        tail = "\n".join(log.read_text().splitlines()[-40:])
        raise BuildError(f"verilator build {build} failed, see {log}\n{tail}")
    shutil.rmtree(obj, ignore_errors=True)
    scratch.rename(obj)


def initial_only(folder):
    """Objects of generated files that define nothing but initial blocks, other than small timed ones."""
    names = []
    for path in sorted(folder.glob("Vhdfe_tb_*.cpp")):
        if "__Slow" in path.name:
            continue
        text = path.read_text()
        functions = re.findall(r"^\S[^\n]*?(\w+)\([^\n]*\) \{$", text, re.M)
        if not functions or not all(any(tag in name for tag in INITIAL_TAGS) for name in functions):
            continue
        if "VlCoroutine" not in text or len(text) > SLOW_TIMED_BYTES:
            names.append(path.with_suffix(".o").name)
    return names


@dataclass
class Event:
    cycle: int
    time: int
    accepted: list
    dac: list
    kind: str
    fields: list


@dataclass
class SimResult:
    passed: bool
    errors: int
    returncode: int
    log: str
    outdir: Path
    files: dict = field(default_factory=dict)

    def error_lines(self):
        return [line for line in self.log.splitlines()
                if line.startswith("ERROR") or "%Error" in line]

    def summary(self):
        if self.errors < 0:
            return "no final TB line, the run ended with:\n" + "\n".join(
                self.log.splitlines()[-15:])
        status = "TB PASS" if self.passed else f"TB FAIL ({self.errors} errors)"
        return "\n".join([status, *self.error_lines()[:20]])

    def events(self, kind=None):
        path = self.files.get("events")
        if path is None or not path.exists():
            return []
        found = []
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) < 5:
                continue
            event = Event(
                cycle=int(words[0]),
                time=int(words[1], 16),
                accepted=[int(v) for v in words[2][4:].split(",")],
                dac=[int(v) for v in words[3][4:].split(",")],
                kind=words[4],
                fields=words[5:],
            )
            if kind is None or event.kind == kind:
                found.append(event)
        return found

    def dac_beats(self, ant):
        path = self.files.get(f"dac{ant}")
        if path is None or not path.exists():
            return []
        return [int(line, 16) for line in path.read_text().split()]

    def accepted(self, ant):
        """(index, time count) of every accepted sample."""
        path = self.files.get(f"acc{ant}")
        if path is None or not path.exists():
            return []
        pairs = []
        for line in path.read_text().splitlines():
            index, time = line.split()
            pairs.append((int(index, 16), int(time, 16)))
        return pairs


def write_samples(path, samples):
    """Writes a stimulus file from (tuser, 32-bit word) pairs."""
    with open(path, "w") as out:
        for user, word in samples:
            out.write(f"{int(user)} {int(word) & 0xFFFFFFFF:08x}\n")


def write_beats(path, beats):
    with open(path, "w") as out:
        for beat in beats:
            out.write(f"{int(beat) & ((1 << 128) - 1):032x}\n")


def read_beats(path):
    return [int(line, 16) for line in Path(path).read_text().split()]


def run(
    outdir,
    build="large",
    test=None,
    script=None,
    seed=1,
    stim=None,
    obs=None,
    dac=True,
    acc=False,
    events=True,
    watchdog=None,
    plusargs=(),
    timeout=900,
):
    """Runs one test and returns a SimResult.

    script is a path or a list of lines. stim maps an antenna to a stimulus
    file, dac and acc are True for every antenna or a list of antennas.
    """
    binary = prepare(build)
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    num_ant = BUILDS[build]["NUM_ANT"]
    args = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+SEED={seed}"]
    args += coverage_plusargs(f"top_{variant(build)}")
    files = {}
    if test is not None:
        args.append(f"+TEST={test}")
    if script is not None:
        if not isinstance(script, (str, Path)):
            path = outdir / "script.txt"
            path.write_text("\n".join(script) + "\n")
            script = path
        args.append(f"+SCRIPT={script}")
    for ant, path in (stim or {}).items():
        args.append(f"+STIM{ant}={path}")
    if obs is not None:
        args.append(f"+OBS={obs}")
    for key, wanted in (("dac", dac), ("acc", acc)):
        ants = range(num_ant) if wanted is True else (wanted or [])
        for ant in ants:
            files[f"{key}{ant}"] = outdir / f"{key}{ant}.txt"
            args.append(f"+{key.upper()}{ant}={files[f'{key}{ant}']}")
    if events:
        files["events"] = outdir / "events.txt"
        args.append(f"+EVENTS={files['events']}")
    if watchdog is not None:
        args.append(f"+WATCHDOG={watchdog}")
    args += list(plusargs)
    try:
        result = subprocess.run(
            args, cwd=outdir, capture_output=True, text=True, timeout=timeout
        )
        log = result.stdout + result.stderr
        returncode = result.returncode
    except subprocess.TimeoutExpired as expired:
        log = (expired.stdout or b"").decode(errors="replace") + "\nERROR: run timed out"
        returncode = -1
    (outdir / "sim.log").write_text(log)
    # every copy of a forked run ends with its own line
    failed = [int(count) for count in re.findall(r"^TB FAIL (\d+) errors$", log, re.M)]
    passed = returncode == 0 and not failed and re.search(r"^TB PASS$", log, re.M) is not None
    if passed:
        errors = 0
    elif failed:
        errors = sum(failed)
    else:
        errors = -1
    return SimResult(passed, errors, returncode, log, outdir, files)


def top_missing():
    """Name of a missing top-level file, or None."""
    if "HDFE_SIM_FILELIST" in os.environ:
        return None
    for path in (ROOT / "rtl" / "hdfe_top.v", ROOT / "rtl" / "hdfe.f"):
        if not path.exists():
            return path.name
    return None
