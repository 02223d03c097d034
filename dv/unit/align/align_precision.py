"""Ranges, error statistics and accuracy of the alignment datapath."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import hdfe_model_align as fixed  # noqa: E402
from test_unit_align import ERR_FLOOR_DB, Case, gain_of  # noqa: E402

FIRST = fixed.STREAM_FIRST
STOP = fixed.STREAM_STOP
SEED = 7001


def words(signal):
    return (signal.real.astype(np.int64) & 0xFFFF) | ((signal.imag.astype(np.int64) & 0xFFFF) << 16)


def bits_signed(peak):
    return int(peak).bit_length() + 1


def lagrange(t):
    return [-t * (t - 1) * (t - 2) / 6, (t + 1) * (t - 1) * (t - 2) / 2,
            -(t + 1) * t * (t - 2) / 2, (t + 1) * t * (t - 1) / 6]


def analyse(case):
    x, u, y = case.x, case.u, case.y
    result = fixed.align(words(x), words(u), words(y))
    assert not result.fail

    # correlation and peak in floating point, fed with the same samples
    n = np.arange(fixed.CORR_FIRST, fixed.CORR_STOP)
    corr = np.array([np.sum(y[n + d] * np.conj(u[n])) for d in range(-32, 32)])
    power = np.abs(corr) ** 2
    best = result.lag + 32
    mu_float = 0.0
    if 0 < best < 63:
        left, top, right = power[best - 1:best + 2]
        mu_float = (right - left) / (2 * (2 * top - left - right))

    # interpolator fed with the fixed fraction
    base = result.lag - 1 if result.mu < 0 else result.lag
    t = (result.mu & 0xFFFF) / 65536.0
    coef_float = lagrange(t)
    coef_fixed = fixed.farrow(result.mu & 0xFFFF)
    index = np.arange(FIRST, STOP)
    sums = sum(c * y[index + base + k - 1] for k, c in enumerate(coef_fixed))
    ya_fixed = np.clip(np.floor((sums.real + 8192) / 16384), -32768, 32767) + \
        1j * np.clip(np.floor((sums.imag + 8192) / 16384), -32768, 32767)
    ya_float = sum(c * y[index + base + k - 1] for k, c in enumerate(coef_float))

    # gain, z and error power fed with the fixed interpolator output
    su, sx = u[FIRST:STOP], x[FIRST:STOP]
    gain_float = np.sum(ya_fixed * np.conj(su)) / np.sum(np.abs(su) ** 2)
    gain_fixed = result.gain()
    z_fixed = result.z[0] + 1j * result.z[1]
    z_float = ya_fixed / gain_float
    err_float = np.sum(np.abs(z_float - sx) ** 2) / np.sum(np.abs(sx) ** 2)
    err_fixed = fixed.bits_fp32(result.err)
    peak_fixed = fixed.bits_fp32(result.z_peak)
    peak_float = np.max(np.abs(z_float) ** 2) / 2.0**30

    g_sum = np.sum(ya_fixed * np.conj(su))
    ranges = {
        "C": bits_signed(np.max(np.abs(np.concatenate([corr.real, corr.imag])))),
        "a": bits_signed(np.max(np.abs(np.concatenate([sums.real, sums.imag])))),
        "ya": bits_signed(np.max(np.abs(np.concatenate([ya_fixed.real, ya_fixed.imag])))),
        "G": bits_signed(max(abs(g_sum.real), abs(g_sum.imag))),
        "W": int(np.sum(np.abs(su) ** 2)).bit_length(),
        "z": bits_signed(np.max(np.abs(np.concatenate([z_fixed.real, z_fixed.imag])))),
        "Ez": int(np.sum(np.abs(z_fixed - sx) ** 2)).bit_length(),
        "X": int(np.sum(np.abs(sx) ** 2)).bit_length(),
    }
    errors = {
        "fractional lag": (np.array([result.mu / 65536.0 - mu_float]), 1.0),
        "interpolator": (ya_fixed - ya_float, np.sqrt(np.mean(np.abs(ya_float) ** 2))),
        "gain": (np.array([gain_fixed - gain_float]), abs(gain_float)),
        "aligned stream": (z_fixed - z_float, np.sqrt(np.mean(np.abs(z_float) ** 2))),
        "error power": (np.array([err_fixed - err_float]), err_float),
        "z_peak": (np.array([peak_fixed - peak_float]), peak_float),
    }
    delay = result.delay() - case.tau
    gain = result.gain() / case.gain
    floor = 10 * np.log10(10 ** (-case.snr_db / 10) + 10 ** (ERR_FLOOR_DB / 10))
    return ranges, errors, (delay, abs(gain) - 1, np.degrees(np.angle(gain)),
                            10 * np.log10(err_fixed) + case.snr_db, 10 * np.log10(err_fixed) - floor)


def db(value):
    return 20 * np.log10(max(value, 1e-30))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--captures", type=int, default=120)
    args = parser.parse_args()

    rng = np.random.default_rng(SEED)
    widths = {"C": 44, "a": 33, "ya": 16, "G": 56, "W": 56, "z": 18, "Ez": 56, "X": 56}
    peak_bits = {key: 0 for key in widths}
    collected = {}
    accuracy = []
    for capture in range(args.captures):
        tau = float(rng.uniform(-31.45, 30.45))
        gain = gain_of(rng.uniform(0.25, 1.5), rng.uniform(-180, 180))
        snr = float(rng.choice([30, 40, 50, 60]))
        ranges, errors, quality = analyse(Case(SEED + capture, tau, gain, snr))
        for key, bits in ranges.items():
            peak_bits[key] = max(peak_bits[key], bits)
        for key, (error, scale) in errors.items():
            collected.setdefault(key, []).append(error / scale)
        accuracy.append(quality)

    print("value  bits needed  width  spare")
    for key, width in widths.items():
        print(f"{key:6s} {peak_bits[key]:11d} {width:6d} {width - peak_bits[key]:6d}")

    print("\nstage            mean (dB)  RMS (dB)  max (dB)")
    for key, parts in collected.items():
        error = np.concatenate(parts)
        print(f"{key:16s} {db(abs(np.mean(error))):9.1f} {db(np.sqrt(np.mean(np.abs(error) ** 2))):9.1f}"
              f" {db(np.max(np.abs(error))):9.1f}")

    table = np.array(accuracy)
    print("\nlargest delay error {:.4f} samples, gain error {:.3%}, phase error {:.3f} degrees".format(
        np.max(np.abs(table[:, 0])), np.max(np.abs(table[:, 1])), np.max(np.abs(table[:, 2]))))
    print("err from {:+.2f} dB against the noise-to-signal ratio to {:+.2f} dB against its power sum"
          " with the alignment floor".format(np.min(table[:, 3]), np.max(table[:, 4])))


if __name__ == "__main__":
    main()
