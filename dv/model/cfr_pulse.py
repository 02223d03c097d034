#!/usr/bin/env python3
import argparse
import pathlib

import numpy as np

from ofdm import FFT_SIZE, active_bins, quantize

PULSE_TAPS = 256
PULSE_CENTRE = 128
DEFAULT_BETA = 6.0
CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
PULSE_FILE = "cfr_pulse_100m.hex"

# thresholds in dB above the input RMS, tuned on the model
TUNED_RMS = 0.2
TUNED_STAGE1_DB = 7.8
TUNED_STAGE2_DB = 7.3
TUNED_CLIP_DB = 7.3
TUNED_HALF = 128


def pulse_float(half_length=PULSE_CENTRE, beta=DEFAULT_BETA):
    spectrum = np.zeros(FFT_SIZE, dtype=complex)
    spectrum[active_bins()] = 1.0
    response = np.fft.fftshift(np.fft.ifft(spectrum))
    middle = FFT_SIZE // 2
    taps = response[middle - half_length:middle + half_length + 1]
    taps = taps * np.kaiser(2 * half_length + 1, beta)
    taps = taps / np.abs(taps[half_length])

    pulse = np.zeros(PULSE_TAPS, dtype=complex)
    for offset in range(-half_length, half_length + 1):
        tap = PULSE_CENTRE + offset
        if 0 <= tap < PULSE_TAPS:
            pulse[tap] = taps[offset + half_length]
    return pulse


def pulse_words(half_length=PULSE_CENTRE, beta=DEFAULT_BETA):
    pulse = pulse_float(half_length, beta)
    i_part = quantize(pulse.real) & 0xFFFF
    q_part = quantize(pulse.imag) & 0xFFFF
    return [int(word) for word in (q_part << 16) | i_part]


def level(rms, decibels):
    return min(int(round(rms * 10 ** (decibels / 20) * 32768)), 32767)


def tuned_fields(rms=TUNED_RMS, bank=0):
    return {
        "cfr1_thresh": level(rms, TUNED_STAGE1_DB),
        "cfr1_ctrl": 1 | (bank << 1) | (TUNED_HALF << 8),
        "cfr2_thresh": level(rms, TUNED_STAGE2_DB),
        "cfr2_ctrl": 1 | (bank << 1) | (TUNED_HALF << 8),
        "clip_ceil": level(rms, TUNED_CLIP_DB),
    }


def load_words(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle if line.strip()]


def beats(words):
    """Four taps a 128-bit window beat, lowest tap in bits 31:0."""
    lines = []
    for first in range(0, len(words), 4):
        group = words[first:first + 4]
        value = 0
        for index, word in enumerate(group):
            value |= (word & 0xFFFFFFFF) << (32 * index)
        lines.append(f"{value:032x}")
    return lines


def write_beats(path, words):
    with open(path, "w") as handle:
        handle.write("\n".join(beats(words)) + "\n")


def main():
    parser = argparse.ArgumentParser(description="CFR cancellation pulse for the 100 MHz carrier")
    parser.add_argument("--half", type=int, default=PULSE_CENTRE)
    parser.add_argument("--beta", type=float, default=DEFAULT_BETA)
    parser.add_argument("--out", type=pathlib.Path, default=CASES / PULSE_FILE)
    args = parser.parse_args()

    words = pulse_words(args.half, args.beta)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as handle:
        for word in words:
            handle.write(f"{word:08x}\n")
    print(f"wrote {len(words)} taps to {args.out}")


if __name__ == "__main__":
    main()
