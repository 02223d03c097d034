#!/usr/bin/env python3
import argparse

import numpy as np

import cfr_pulse
import hdfe_model as hm
import hdfe_model_float as hf
import hdfe_model_regs as regs
import ofdm

NUM_LUT = 12
DPD_SCALE = 0x8000
TRIM = (15504, 1356)
SETTLE = 2000


def analysis_path(signal):
    path = hm.TxPath(NUM_LUT)
    pulse = cfr_pulse.pulse_words(cfr_pulse.TUNED_HALF)
    for stage in range(2):
        path.set_pulse(stage, 0, pulse)
    for table, words in enumerate(hm.predistorter_words(NUM_LUT)):
        path.set_lut(1, table, words)

    delays = regs.dpd_delays(hm.predistorter_delays(NUM_LUT))
    fields = cfr_pulse.tuned_fields(signal.rms)
    fields.update(
        dpd_ctrl=regs.dpd_ctrl(0, DPD_SCALE),
        dpd_delay0=delays[0],
        dpd_delay1=delays[1],
        dpd_delay2=delays[2],
        trim=regs.trim_word(*TRIM),
        out_ctrl=0,
        out_ramp=1,
    )
    commits = [hm.Commit(1, regs.make_group(**fields), flip=True)]
    return path, commits


def signed_bits(peak):
    return int(peak).bit_length() + 1


def unsigned_bits(peak):
    return int(peak).bit_length()


def peak_of(*parts):
    return max(int(np.max(np.abs(part))) if len(part) else 0 for part in parts)


def ranges(path, result):
    stages = result.stages
    rows = []

    def row(stage, value, design, frac, peak, signed=True):
        needed = signed_bits(peak) if signed else unsigned_bits(peak)
        rows.append((stage, value, "s" if signed else "u", design, frac, peak / 2.0**frac, needed))

    row("input", "I, Q", 16, 15, peak_of(*stages["in"]))
    for number, stage in enumerate(path.cfr):
        name = f"CFR stage {number + 1}"
        source = stages["in"] if number == 0 else stages["cfr1"]
        power = source[0] ** 2 + source[1] ** 2
        row(name, "P", 32, 30, int(power.max()), signed=False)
        excess = [(peak.excess_i, peak.excess_q) for peak in stage.peaks]
        row(name, "E", 16, 15, max((max(abs(a), abs(b)) for a, b in excess), default=0))
        row(name, "S", 21, 15, peak_of(*stage.correction))
        row(name, "output", 16, 15, peak_of(*stages[f"cfr{number + 1}"]))

    coefs = path.halfband.coefs
    source = stages["cfr2"]
    acc_peak = 0
    for part in source:
        padded = np.concatenate([np.zeros(6, np.int64), part, np.zeros(7, np.int64)])
        acc = np.full(len(part), 16384, dtype=np.int64)
        for offset, coef in enumerate(coefs):
            acc += coef * (padded[6 - offset:6 - offset + len(part)] + padded[7 + offset:7 + offset + len(part)])
        acc_peak = max(acc_peak, int(np.max(np.abs(acc))))
    row("interpolator", "accumulator", 32, 30, acc_peak)
    row("interpolator", "output", 16, 15, peak_of(*stages["hb"]))

    power = stages["hb"][0] ** 2 + stages["hb"][1] ** 2
    row("polar clip", "m", 32, 30, int(power.max()), signed=False)
    row("polar clip", "output", 16, 15, peak_of(*stages["clip"]))

    row("actuator", "index", 16, 10, int(path.actuator.index.max()), signed=False)
    row("actuator", "sum", 37, 29, peak_of(*path.actuator.sum))
    row("actuator", "output", 16, 15, peak_of(*stages["dpd"]))

    trim_i, trim_q = TRIM
    u_i, u_q = stages["dpd"]
    row("output", "trim sum", 33, 29, peak_of(u_i * trim_i - u_q * trim_q, u_i * trim_q + u_q * trim_i))
    row("output", "output", 16, 15, peak_of(*stages["out"]))
    return rows


def error_stats(fixed, floating, skip):
    fixed = hf.to_float(*fixed)[skip:]
    floating = floating[skip:]
    error = fixed - floating
    reference = np.sqrt(np.mean(np.abs(floating) ** 2))

    def decibels(value):
        return 20 * np.log10(max(value, 1e-12) / reference)

    return (
        decibels(abs(np.mean(error))),
        decibels(np.sqrt(np.mean(np.abs(error) ** 2))),
        decibels(np.max(np.abs(error))),
    )


def stage_errors(path, result, schedule):
    stages = result.stages
    twin = hf.TxPathFloat(path)
    rows = []

    source = stages["in"]
    for number, stage in enumerate(twin.cfr):
        output = stage.run(hf.to_float(*source), schedule, path.pulses)
        source_name = f"cfr{number + 1}"
        rows.append((f"CFR stage {number + 1}", error_stats(stages[source_name], output, SETTLE)))
        source = stages[source_name]

    output = twin.halfband.run(hf.to_float(*stages["cfr2"]))
    rows.append(("interpolator", error_stats(stages["hb"], output, 2 * SETTLE)))
    output = twin.clip.run(hf.to_float(*stages["hb"]), schedule)
    rows.append(("polar clip", error_stats(stages["clip"], output, 2 * SETTLE)))
    output = twin.actuator.run(hf.to_float(*stages["clip"]), schedule, path.luts)
    rows.append(("actuator", error_stats(stages["dpd"], output, 2 * SETTLE)))
    output = twin.output.run(hf.to_float(*stages["dpd"]), schedule, path.output.gain)
    rows.append(("output", error_stats(stages["out"], output, 2 * SETTLE)))

    whole = twin.run(ofdm.complex_to_words(hf.to_float(*stages["in"])), schedule, path.output.gain)
    rows.append(("whole path", error_stats(stages["out"], whole["out"], 2 * SETTLE)))
    return rows


def table(headers, rows):
    widths = [max(len(str(item)) for item in column) for column in zip(headers, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(item).ljust(width) for item, width in zip(headers, widths)), rule]
    for entry in rows:
        lines.append("  ".join(str(item).ljust(width) for item, width in zip(entry, widths)))
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="measured ranges and fixed-point error per stage")
    parser.add_argument("--symbols", type=int, default=14)
    parser.add_argument("--seed", type=int, default=ofdm.DEFAULT_SEED)
    args = parser.parse_args()

    signal = ofdm.OfdmSignal(args.symbols, seed=args.seed, rms=cfr_pulse.TUNED_RMS)
    path, commits = analysis_path(signal)
    result = path.run(signal.words(), signal.tuser, commits)
    schedule = path.schedule

    print(f"OFDM, {args.symbols} symbols, {len(signal)} samples, RMS {signal.rms}")
    print()
    range_rows = [
        (stage, value, f"{sign}{design}.{frac}", f"{peak:.4f}", needed, design - needed)
        for stage, value, sign, design, frac, peak, needed in ranges(path, result)
    ]
    print(table(["stage", "value", "format", "peak", "bits needed", "spare bits"], range_rows))
    print()
    error_rows = [
        (stage, f"{mean:.1f}", f"{rms:.1f}", f"{peak:.1f}") for stage, (mean, rms, peak) in stage_errors(path, result, schedule)
    ]
    print(table(["stage", "mean (dB)", "RMS (dB)", "max (dB)"], error_rows))


if __name__ == "__main__":
    main()
