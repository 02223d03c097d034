import numpy as np

from ofdm import FFT_SIZE, active_bins

CCDF_PROBABILITY = 1e-4


def papr_db(samples, probability=CCDF_PROBABILITY):
    power = np.abs(np.asarray(samples)) ** 2
    level = np.quantile(power, 1.0 - probability)
    return 10.0 * np.log10(level / np.mean(power))


def demodulate(samples, signal, delay, oversample=1):
    """FFT of every symbol body at known timing, active subcarriers only.

    Input sample n of the signal is expected at output index
    oversample * n + delay.
    """
    samples = np.asarray(samples)
    size = FFT_SIZE * oversample
    bins = active_bins(size)
    rows = []
    for start, cp in zip(signal.starts, signal.cp):
        first = oversample * (start + cp) + delay
        if first < 0 or first + size > len(samples):
            continue
        spectrum = np.fft.fft(samples[first:first + size])
        rows.append(spectrum[bins])
    return np.array(rows)


def evm_percent(samples, signal, delay, oversample=1):
    received = demodulate(samples, signal, delay, oversample)
    if len(received) == 0:
        raise ValueError("no complete symbol in the measured window")
    ideal = signal.qam[:len(received)]
    gain = np.vdot(ideal, received) / np.vdot(ideal, ideal)
    error = received - gain * ideal
    return 100.0 * np.sqrt(np.sum(np.abs(error) ** 2) / np.sum(np.abs(gain * ideal) ** 2))


def symbols_measured(samples, signal, delay, oversample=1):
    return len(demodulate(samples, signal, delay, oversample))
