import numpy as np

SAMPLE_RATE = 368.64e6
SUBCARRIER_SPACING = 30e3
FFT_SIZE = 12288
ACTIVE_SUBCARRIERS = 3276
SYMBOLS_PER_SLOT = 14
CP_NORMAL = 864
CP_LONG = 1056
QAM_ORDER = 256
DEFAULT_RMS = 0.2
DEFAULT_SEED = 20260


def active_bins(fft_size=FFT_SIZE):
    half = ACTIVE_SUBCARRIERS // 2
    offsets = np.arange(-half, ACTIVE_SUBCARRIERS - half)
    return offsets % fft_size


def qam_levels(order=QAM_ORDER):
    side = int(round(np.sqrt(order)))
    levels = np.arange(-(side - 1), side, 2, dtype=float)
    return levels / np.sqrt(2.0 * np.mean(levels**2))


def cp_length(symbol):
    return CP_LONG if symbol % SYMBOLS_PER_SLOT == 0 else CP_NORMAL


class OfdmSignal:
    """NR-like 100 MHz carrier, 256-QAM on every active subcarrier."""

    def __init__(self, num_symbols, seed=DEFAULT_SEED, rms=DEFAULT_RMS):
        self.num_symbols = num_symbols
        self.rms = rms
        rng = np.random.default_rng(seed)

        levels = qam_levels()
        side = len(levels)
        real = levels[rng.integers(0, side, (num_symbols, ACTIVE_SUBCARRIERS))]
        imag = levels[rng.integers(0, side, (num_symbols, ACTIVE_SUBCARRIERS))]
        self.qam = real + 1j * imag

        bins = active_bins()
        pieces = []
        self.starts = []
        self.cp = []
        position = 0
        for symbol in range(num_symbols):
            spectrum = np.zeros(FFT_SIZE, dtype=complex)
            spectrum[bins] = self.qam[symbol]
            body = np.fft.ifft(spectrum)
            cp = cp_length(symbol)
            pieces.append(np.concatenate([body[-cp:], body]))
            self.starts.append(position)
            self.cp.append(cp)
            position += cp + FFT_SIZE
        signal = np.concatenate(pieces)

        self.gain = rms / np.sqrt(np.mean(np.abs(signal) ** 2))
        self.samples = signal * self.gain

        self.tuser = np.zeros(len(signal), dtype=int)
        self.tuser[self.starts] = 1

    def __len__(self):
        return len(self.samples)

    def words(self):
        return complex_to_words(self.samples)


def quantize(values, frac_bits=15, width=16):
    top = (1 << (width - 1)) - 1
    scaled = np.floor(np.asarray(values) * (1 << frac_bits) + 0.5)
    return np.clip(scaled, -top - 1, top).astype(np.int64)


def complex_to_words(samples):
    i_part = quantize(np.real(samples)) & 0xFFFF
    q_part = quantize(np.imag(samples)) & 0xFFFF
    return (q_part << 16) | i_part


def words_to_complex(words, frac_bits=15):
    words = np.asarray(words, dtype=np.int64)
    i_part = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    q_part = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return (i_part + 1j * q_part) / (1 << frac_bits)


def random_words(count, seed, rms=0.3, peak_rate=0.0):
    """Gaussian complex samples with optional isolated large peaks."""
    rng = np.random.default_rng(seed)
    samples = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * (rms / np.sqrt(2))
    if peak_rate > 0:
        where = rng.random(count) < peak_rate
        phase = np.exp(2j * np.pi * rng.random(where.sum()))
        samples[where] = phase * rng.uniform(0.7, 0.99, where.sum())
    return complex_to_words(samples)


def write_stim(path, words, tuser):
    with open(path, "w") as handle:
        for word, flag in zip(words, tuser):
            handle.write(f"{int(flag)} {int(word) & 0xFFFFFFFF:08x}\n")
