#!/usr/bin/env python3
import argparse
import math
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "tests"))

import ofdm  # noqa: E402
import pa_model  # noqa: E402
import test_unit_accum as accum  # noqa: E402

SUM_W = 52
SLOT_W = 18
POWER_W = 17
OFFSET = 1000


def capture(seed, level):
    """u and the normalized PA output z of one stream, as integers."""
    signal = ofdm.OfdmSignal(2, seed=seed, rms=0.2)
    u = accum.quantize(signal.samples[OFFSET:OFFSET + accum.SAMPLES] * 2**15, 32767)
    params = pa_model.pa_params()
    pa_out = pa_model.pa_run(params, u / 2**15)
    z = accum.quantize(pa_out / params.main[0, 0] * level * 2**15, accum.LIMIT)
    return z, u


def signed_bits(peak):
    return int(peak).bit_length() + 1


def ranges(case):
    """Peak of every fixed-point value in LSB, with its power where it has one."""
    q = accum.block_exponent(case.peak_bits)
    zn_i = accum.normalize(case.z_i, q)
    zn_q = accum.normalize(case.z_q, q)
    pows = accum.envelope_powers(zn_i, zn_q, accum.power_shifts(case.peak_bits))
    phi_i, phi_q, u_i, u_q, _ = accum.basis(case)
    rows = [("zn", "I, Q", SLOT_W, int(max(np.max(np.abs(zn_i)), np.max(np.abs(zn_q)))), True)]
    rows.append(("power", "zn_I^2 + zn_Q^2", 36, int(np.max(zn_i * zn_i + zn_q * zn_q)), False))
    for power in range(1, 8):
        rows.append(("envelope", f"a{power}", POWER_W, int(np.max(pows[power])), False))
    rows.append(("basis", "phi I, Q", SLOT_W, int(max(np.max(np.abs(phi_i)), np.max(np.abs(phi_q)))), True))
    gram_re = phi_i @ phi_i.T + phi_q @ phi_q.T
    gram_im = phi_i @ phi_q.T - phi_q @ phi_i.T
    rows.append(("lane", "Gram sum", SUM_W, int(max(np.max(np.abs(gram_re)), np.max(np.abs(gram_im)))), True))
    cross_re = phi_i @ u_i + phi_q @ u_q
    cross_im = phi_i @ u_q - phi_q @ u_i
    rows.append(("lane", "cross sum", SUM_W, int(max(np.max(np.abs(cross_re)), np.max(np.abs(cross_im)))), True))
    rows.append(("lane", "sum of abs(U)^2", SUM_W, int(np.sum(u_i * u_i + u_q * u_q)), True))
    return q, rows


def hermitian(values, count):
    matrix = np.zeros((count, count), dtype=complex)
    for j in range(count):
        for i in range(j + 1):
            matrix[i, j] = values[j * (j + 1) // 2 + i]
            matrix[j, i] = np.conj(matrix[i, j])
    return matrix


def decibels(values):
    return 20 * np.log10(np.maximum(values, 1e-30))


def errors(case, count):
    """Entry errors against float64, relative to sqrt(G[i][i] G[j][j]), and the fit they give."""
    words = accum.expected_matrix(case)
    values = accum.words_to_complex(words, count)
    gram, cross, norm = accum.float_reference(case)
    entries = count * (count + 1) // 2
    fixed_gram = hermitian(values, count)
    fixed_cross = values[entries:entries + count]
    diag = np.real(np.diag(gram))
    scale = np.sqrt(np.outer(diag, diag))
    upper = np.triu_indices(count)
    gram_error = (np.abs(fixed_gram - gram) / scale)[upper]
    cross_error = np.abs(fixed_cross - cross) / np.sqrt(diag * norm)
    signed = np.real((fixed_gram - gram) / scale)[upper]

    def fit(matrix, vector):
        solution = np.linalg.solve(matrix, vector)
        residual = norm - 2 * np.real(np.vdot(solution, cross)) + np.real(np.vdot(solution, gram @ solution))
        return solution, residual / norm

    w_float, nmse_float = fit(gram, cross)
    w_fixed, nmse_fixed = fit(fixed_gram, fixed_cross)
    shift = np.linalg.norm(w_fixed - w_float) / np.linalg.norm(w_float)
    return gram_error, cross_error, signed, (nmse_float, nmse_fixed, shift, np.linalg.cond(gram))


def table(headers, rows):
    widths = [max(len(str(item)) for item in column) for column in zip(headers, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(item).ljust(width) for item, width in zip(headers, widths)), rule]
    for entry in rows:
        lines.append("  ".join(str(item).ljust(width) for item, width in zip(entry, widths)))
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="accumulator ranges and Gram matrix error against float64")
    parser.add_argument("--build", default="large", choices=list(accum.BUILDS))
    parser.add_argument("--seeds", type=int, nargs="+", default=[ofdm.DEFAULT_SEED, 11, 12])
    args = parser.parse_args()

    params = accum.BUILDS[args.build]
    count = params["NUM_COEF"]
    coefs, delays = accum.structured_settings(args.build)
    levels = [("full", 1.0), ("-20 dB", 0.1)]

    range_rows = {}
    error_rows = []
    for label, level in levels:
        for seed in args.seeds:
            z, u = capture(seed, level)
            case = accum.Case(args.build, z, u, coefs, delays)
            q, rows = ranges(case)
            for stage, value, width, peak, signed in rows:
                key = (label, stage, value)
                needed = signed_bits(peak) if signed else int(peak).bit_length()
                old = range_rows.get(key)
                if old is None or peak > old[3]:
                    range_rows[key] = (label, stage, value, peak, width, needed, q)
            gram_error, cross_error, signed, (nmse_float, nmse_fixed, shift, cond) = errors(case, count)
            error_rows.append((
                label, seed, q,
                f"{decibels(abs(np.mean(signed))):.1f}",
                f"{decibels(math.sqrt(np.mean(gram_error**2))):.1f}",
                f"{decibels(np.max(gram_error)):.1f}",
                f"{decibels(np.max(cross_error)):.1f}",
                f"{10 * np.log10(nmse_float):.2f}",
                f"{10 * np.log10(nmse_fixed):.2f}",
                f"{decibels(shift):.1f}",
                f"{cond:.2e}",
            ))

    print(f"{args.build} build, {count} coefficients, {accum.SAMPLES - accum.FIRST_TERM} terms, captures {args.seeds}")
    print()
    print(table(
        ["level", "stage", "value", "peak (LSB)", "width", "bits needed", "q"],
        [(label, stage, value, peak, width, needed, q) for label, stage, value, peak, width, needed, q in range_rows.values()],
    ))
    print()
    print(table(
        ["level", "seed", "q", "mean (dB)", "RMS (dB)", "max (dB)", "cross max (dB)",
         "fit float (dB)", "fit fixed (dB)", "w change (dB)", "condition"],
        error_rows,
    ))


if __name__ == "__main__":
    main()
