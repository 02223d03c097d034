import fcntl
import hashlib
import re
import shutil
import subprocess
import time
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = ROOT / "build" / "unit_regs"
BUILDS = {
    "large": {"NUM_ANT": 4, "NUM_LUT": 12, "NUM_COEF": 40, "NUM_LANES": 64},
    "small": {"NUM_ANT": 2, "NUM_LUT": 8, "NUM_COEF": 24, "NUM_LANES": 32},
}
SOURCES = [
    ROOT / "rtl" / "hdfe_apb_regs.v",
    ROOT / "rtl" / "check" / "hdfe_apb_check.sv",
    ROOT / "rtl" / "check" / "hdfe_regs_check.sv",
    ROOT / "dv" / "unit" / "regs" / "tb_apb_regs.sv",
]
INCLUDES = [ROOT / "rtl" / "include" / "hdfe_defs.vh"]

# test, seeds, extra plusargs
RUNS = [
    ("reset", [1, 2], []),
    ("directed", [1, 2], []),
    ("sweep", [3], []),
    ("random", [11, 12, 13, 14], ["+COUNT=20000"]),
]


def wait_states():
    """Wait-state rule of the register file as doc/interface.rst states it.

    Returns the fewest and most wait states and whether the cycle in which
    an access acts is named exactly.
    """
    text = " ".join((ROOT / "doc" / "interface.rst").read_text().split())
    if "Every access takes exactly one wait state." in text:
        if "In the first cycle of the access phase ``pready`` is low and the access acts" in text:
            return 1, 1, True
        return 1, 1, False
    found = re.search(r"register file completes every access with ([a-z ]+?) wait states?", text)
    if found is None:
        pytest.fail("doc/interface.rst states no wait-state rule for the register file")
    rule = found.group(1).strip()
    known = {"at most one": (0, 1), "exactly one": (1, 1), "one": (1, 1), "no": (0, 0)}
    if rule not in known:
        pytest.fail(f"wait-state rule '{rule}' in doc/interface.rst is not understood")
    return known[rule] + (False,)


def source_hash(params):
    digest = hashlib.sha256(repr(sorted(params.items())).encode())
    for path in SOURCES + INCLUDES:
        digest.update(path.read_bytes())
    return digest.hexdigest()[:12]


def build(name):
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not on PATH, the register file test cannot run")
    for path in SOURCES + INCLUDES:
        if not path.exists():
            pytest.fail(f"{path} is missing")
    params = BUILDS[name]
    folder = BUILD_ROOT / name
    folder.mkdir(parents=True, exist_ok=True)
    obj = folder / f"obj_{source_hash(params)}"
    binary = obj / "Vtb_apb_regs"
    with open(folder / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if binary.exists():
            return binary
        command = [
            "verilator",
            "--binary",
            "--timing",
            "--assert",
            "--timescale", "1ns/1ps",
            "--x-initial", "unique",
            "--x-assign", "unique",
            "-I" + str(ROOT / "rtl" / "include"),
            "-y", str(ROOT / "rtl"),
            "--top-module", "tb_apb_regs",
            "-Mdir", str(obj),
            "-j", "2",
            "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0",
            "-o", binary.name,
        ]
        command += [f"-G{key}={value}" for key, value in params.items()]
        command += [str(path) for path in SOURCES]
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
        (obj / "build.log").parent.mkdir(parents=True, exist_ok=True)
        (obj / "build.log").write_text(result.stdout + result.stderr)
        if result.returncode != 0 or not binary.exists():
            pytest.fail(f"verilator build failed, see {obj / 'build.log'}\n"
                        + result.stderr[-3000:])
    return binary


@pytest.fixture(scope="module", params=sorted(BUILDS))
def simulator(request):
    return request.param, build(request.param)


@pytest.mark.parametrize("test,seed,extra", [
    (test, seed, extra) for test, seeds, extra in RUNS for seed in seeds
])
def test_unit_regs(simulator, test, seed, extra):
    name, binary = simulator
    wait_min, wait_max, exact = wait_states()
    command = [
        str(binary),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        f"+seed={seed}",
        f"+TEST={test}",
        f"+WAIT_MIN={wait_min}",
        f"+WAIT_MAX={wait_max}",
    ] + (["+EXACT"] if exact else []) + extra
    start = time.monotonic()
    result = subprocess.run(command, cwd=binary.parent, capture_output=True, text=True,
                            timeout=900)
    log = result.stdout + result.stderr
    (binary.parent / f"{test}_seed{seed}.log").write_text(log)
    summary = [line for line in log.splitlines() if line.startswith("TB ")]
    passed = (result.returncode == 0 and summary == ["TB PASS"]
              and "%Error" not in log and "Assertion failed" not in log)
    print(f"{name} {test} seed {seed}: {'PASS' if passed else 'FAIL'} "
          f"in {time.monotonic() - start:.1f} s")
    assert passed, log[-4000:]
