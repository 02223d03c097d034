from pathlib import Path

import numpy as np
import pytest

import unit_bench as ub

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "solver" / "fp"

RTL = [
    "rtl/hdfe_fp_add.v",
    "rtl/hdfe_fp_mul.v",
    "dv/unit/fp/tb_fp.sv",
]

PASS_LINE = "TB_FP PASS"
QNAN = 0x7FC00000


def flush(bits):
    """Subnormals become zero of the same sign."""
    bits = np.asarray(bits, dtype=np.uint32)
    subnormal = (bits & 0x7F800000) == 0
    return np.where(subnormal, bits & 0x80000000, bits).astype(np.uint32)


def reference(a_bits, b_bits, operation):
    a = flush(a_bits).view(np.float32)
    b = flush(b_bits).view(np.float32)
    with np.errstate(all="ignore"):
        result = operation(a, b).astype(np.float32)
    bits = flush(result.view(np.uint32))
    return np.where(np.isnan(result), np.uint32(QNAN), bits).astype(np.uint32)


def corner_values():
    values = [
        0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00400000,
        0x00800000, 0x80800000, 0x00800001, 0x00FFFFFF, 0x01000000,
        0x3F800000, 0xBF800000, 0x3F800001, 0x3F7FFFFF, 0x3FFFFFFF,
        0x40000000, 0x3F000000, 0x3FC00000, 0x33800000, 0x34000000,
        0x4B800000, 0x4B7FFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000,
        0x7E800000, 0x1F800000, 0x20000000, 0x1F7FFFFF, 0x5F800000,
        0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001,
        0x7FFFFFFF, 0x3EAAAAAB, 0x3DCCCCCD, 0xC0490FDB, 0x00000010,
    ]
    return np.array(values, dtype=np.uint32)


def random_operands(rng, count):
    """Random bits, near-equal magnitudes, nearby exponents and the range edges."""
    pieces = []
    pieces.append((rng.integers(0, 2**32, count, dtype=np.uint64).astype(np.uint32),
                   rng.integers(0, 2**32, count, dtype=np.uint64).astype(np.uint32)))
    a = rng.integers(0, 2**32, count, dtype=np.uint64).astype(np.uint32)
    delta = rng.integers(-3, 4, count).astype(np.int64)
    b = ((a.astype(np.int64) + delta) & 0xFFFFFFFF).astype(np.uint32) ^ np.uint32(0x80000000)
    pieces.append((a, b))
    a = rng.integers(0, 2**32, count, dtype=np.uint64).astype(np.uint32)
    shift = rng.integers(-30, 31, count).astype(np.int64)
    exponent = ((a >> 23) & 0xFF).astype(np.int64)
    b_exp = np.clip(exponent + shift, 0, 255)
    b = (rng.integers(0, 2**32, count, dtype=np.uint64).astype(np.uint32) & np.uint32(0x807FFFFF))
    b = b | (b_exp.astype(np.uint32) << 23)
    pieces.append((a, b))
    # products near overflow and underflow
    ea = rng.integers(1, 255, count)
    eb = 254 + 127 - ea + rng.integers(-2, 3, count)
    eb_low = 127 - ea + rng.integers(-2, 4, count)
    mant = rng.integers(0, 2**23, (3, count))
    a = (ea.astype(np.uint32) << 23) | mant[0].astype(np.uint32)
    b = (np.clip(eb, 1, 254).astype(np.uint32) << 23) | mant[1].astype(np.uint32)
    pieces.append((a, b))
    b = (np.clip(eb_low, 1, 254).astype(np.uint32) << 23) | mant[2].astype(np.uint32)
    pieces.append((a, b))
    a_all = np.concatenate([p[0] for p in pieces])
    b_all = np.concatenate([p[1] for p in pieces])
    return a_all, b_all


@pytest.fixture(scope="module")
def simulator():
    return ub.build(BUILD / "obj", "tb_fp", RTL, ub.QUIET)


def run(binary, name, a, b, seed, gap):
    directory = BUILD / name
    directory.mkdir(parents=True, exist_ok=True)
    with open(directory / "ops.hex", "w") as handle:
        for x, y in zip(a, b):
            handle.write(f"{int(x):08x}{int(y):08x}\n")
    code, log = ub.run(binary, directory, [f"+dir={directory}", f"+count={len(a)}", f"+gap={gap}"], seed)
    ub.expect_pass(code, log, PASS_LINE)
    sums, products = [], []
    for line in (directory / "out.txt").read_text().split("\n"):
        if line.startswith("a "):
            sums.append(int(line[2:], 16))
        elif line.startswith("m "):
            products.append(int(line[2:], 16))
    return np.array(sums, dtype=np.uint32), np.array(products, dtype=np.uint32)


def compare(a, b, got, operation, label):
    expected = reference(a, b, operation)
    assert len(got) == len(a), f"{label}: {len(got)} results for {len(a)} operations"
    bad = np.nonzero(got != expected)[0]
    lines = [f"{label} {int(a[i]):08x} {int(b[i]):08x} got {int(got[i]):08x} expected {int(expected[i]):08x}"
             for i in bad[:10]]
    assert bad.size == 0, f"{bad.size} mismatches\n" + "\n".join(lines)


def test_fp_corners(simulator):
    values = corner_values()
    a, b = np.meshgrid(values, values)
    a = a.ravel()
    b = b.ravel()
    sums, products = run(simulator, "corners", a, b, seed=3, gap=0)
    compare(a, b, sums, np.add, "add")
    compare(a, b, products, np.multiply, "mul")


@pytest.mark.parametrize("seed", [1, 2])
def test_fp_random(simulator, seed):
    rng = np.random.default_rng(seed)
    a, b = random_operands(rng, 40000)
    sums, products = run(simulator, f"random{seed}", a, b, seed=seed, gap=20)
    compare(a, b, sums, np.add, "add")
    compare(a, b, products, np.multiply, "mul")
