import numpy as np
import pytest

import hdfe_model as hm
import hdfe_model_accum as accum
import hdfe_model_adapt as adapt
import hdfe_model_align as align
import ofdm
import pa_model

CAPTURE_AT = 30_000
RESIDUAL_RISE_DB = 0.05


@pytest.fixture(scope="module")
def carrier():
    words, _ = adapt.stimulus(3)
    x_part = adapt.actuator_input(words)
    return hm.join_words(*x_part) & 0xFFFFFFFF, (x_part[0] + 1j * x_part[1]) / 32768


def receive(samples, delay, fraction, gain, phase, snr_db=40.0, seed=3):
    pa = pa_model.PaParams()
    pa.main[0, 0] = 1.0
    noise = 0.2 * gain * 10 ** (-snr_db / 20)
    rx = pa_model.RxParams(delay=delay, fraction=fraction, gain=gain + 0j, phase=phase, noise_rms=noise)
    return pa_model.rx_run(rx, pa_model.pa_run(pa, samples), seed), noise


def window(words, shift=0):
    return words[CAPTURE_AT + shift:CAPTURE_AT + shift + align.CAP_SAMPLES]


# scalar arithmetic


def test_reciprocal():
    worst = 0.0
    for mantissa in range(8192, 16385, 7):
        m, _, exponent = align.recip((mantissa, 0, 3))
        worst = max(worst, abs(m * 2.0**exponent * mantissa * 8 - 1))
    assert worst < 2e-4, f"reciprocal off by {worst:.2e}"


def test_pack_and_fp32():
    assert align.pack(0, 5) == 0
    assert align.pack(3, -1) == 0x3FC0_0000
    assert align.pack(-1, 0) == 0xBF80_0000
    assert accum.to_fp32(1, 0) == 0x3F80_0000
    assert accum.to_fp32((1 << 25) + 2, -25) == 0x3F80_0000
    assert accum.to_fp32((1 << 25) + 3, -25) == 0x3F80_0001
    assert accum.to_fp32((1 << 25) + 6, -25) == 0x3F80_0002
    assert accum.to_fp32(-((1 << 25) - 1), -25) == 0xBF80_0000
    assert accum.to_fp32(1, -127) == 0
    assert accum.to_fp32(-1, -130) == 0x8000_0000


def test_entry_sequence():
    for build, expected in (("large", 13), ("small", 10)):
        params = accum.BUILDS[build]
        order = accum.entry_sequence(params["NUM_COEF"], params["NUM_LANES"])
        size = params["NUM_COEF"]
        assert sorted(order) == [(i, j) for i in range(size) for j in range(i, size)]
        assert -(-len(order) // params["NUM_LANES"]) == expected


# alignment against the documented bounds


def delayed_capture(samples, delay, gain, snr_db=40.0, seed=3):
    """y = gain u(n - delay) + noise, by a windowed sinc, quantized; u and y capture words."""
    u = samples[CAPTURE_AT - 200:CAPTURE_AT + align.CAP_SAMPLES + 200]
    rng = np.random.default_rng(seed)
    noise = abs(gain) * np.sqrt(np.mean(np.abs(u) ** 2)) * 10 ** (-snr_db / 20)
    y = gain * adapt.delayed(u, delay) + noise * (rng.standard_normal(len(u)) + 1j * rng.standard_normal(len(u))) / np.sqrt(2)
    cut = slice(200, 200 + align.CAP_SAMPLES)
    return ofdm.complex_to_words(u[cut]), ofdm.complex_to_words(y[cut])


DELAYS = [-32.0, -31.15, -12.7, 0.0, 0.45, 9.3, 20.62, 30.85, 31.0, 31.4]

# white noise passes the cubic interpolator with a gain down to 0.64 near half a sample
ERR_NOTE = "err reads up to 1.9 dB under the noise-to-signal ratio near half-sample delays"


def truth_gain(delay):
    return (0.25 + 1.75 * abs(np.sin(delay))) * np.exp(0.37j * delay)


@pytest.mark.parametrize("delay", DELAYS)
def test_align_bounds(carrier, delay):
    """Lag, fraction, gain and z of the alignment document's accuracy table on its own kind of stimulus."""
    _, samples = carrier
    truth = truth_gain(delay)
    u_words, y_words = delayed_capture(samples, delay, truth)
    found = align.align(u_words, u_words, y_words)
    assert not found.fail
    assert found.lag == int(np.floor(delay + 0.5))
    if -32 < found.lag < 31 or delay == round(delay):
        assert abs(found.delay() - delay) <= 0.02
        assert abs(abs(found.gain()) / abs(truth) - 1) <= 0.005
        assert abs(np.degrees(np.angle(found.gain() / truth))) <= 0.3
        z = (found.z[0] + 1j * found.z[1]) / 32768
        u = (found.u[0] + 1j * found.u[1]) / 32768
        assert 10 * np.log10(np.mean(np.abs(z - u) ** 2) / np.mean(np.abs(u) ** 2)) <= -35
    else:
        assert found.mu == 0


@pytest.mark.parametrize(
    "delay",
    [pytest.param(delay, marks=pytest.mark.xfail(strict=True, reason=ERR_NOTE)) if delay in (0.45, 20.62) else delay
     for delay in DELAYS if -32 < round(delay) < 31 or delay == round(delay)],
)
def test_align_err_bound(carrier, delay):
    """err within 1 dB of the noise-to-signal ratio of y against the gain."""
    _, samples = carrier
    truth = truth_gain(delay)
    u_words, y_words = delayed_capture(samples, delay, truth)
    found = align.align(u_words, u_words, y_words)
    u = ofdm.words_to_complex(u_words)
    expected = 10 * np.log10(adapt.noise_to_signal(u, ofdm.words_to_complex(y_words), delay, truth))
    seen = 10 * np.log10(align.bits_fp32(found.err))
    assert abs(seen - expected) <= 1.0, f"err {seen:.2f} dB, noise-to-signal {expected:.2f} dB"


def test_align_float_agrees(carrier):
    words, samples = carrier
    y_words, _ = receive(samples, 10, 0.3, 0.85, 0.4)
    found = align.align(window(words), window(words), window(y_words))
    estimate = adapt.align_float(ofdm.words_to_complex(window(words)), ofdm.words_to_complex(window(y_words)))
    assert abs(found.delay() - (estimate.lag + estimate.fraction)) < 0.02
    assert abs(found.gain() * estimate.gain - 1) < 0.005


def test_align_fails_on_silence(carrier):
    words, _ = carrier
    silent = np.zeros(align.CAP_SAMPLES, np.int64)
    assert align.align(window(words), window(words), silent).fail
    assert align.align(window(words), silent, window(words)).fail


# accumulator against a float64 Gram


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("level", [1.0, 0.2, 0.05])
def test_accum_float(carrier, build, level):
    """The matrix of the model solves as well as a float64 fit, at three block exponents."""
    _, samples = carrier
    scaled = ofdm.complex_to_words(samples * level)
    y_words, _ = receive(samples * level, 10, 0.3, 0.85, 0.4)
    found = align.align(window(scaled), window(scaled), window(y_words))
    table = adapt.TABLES[build]
    result = accum.accumulate(found.z, found.u, found.z_peak, table.map_words(), table.delay_words(), build)
    values = result.complex_entries()
    gram, cross, energy, count = accum.float_gram(found.z, found.u, table.map_words(), table.delay_words(), build)
    size = table.num_coef
    first = size * (size + 1) // 2
    z = (found.z[0] + 1j * found.z[1]) / 32768
    u = (found.u[0] + 1j * found.u[1]) / 32768
    assert adapt.residual_rise(z, u, values, table) < RESIDUAL_RISE_DB
    assert values[first + size].imag == count == 16249
    assert abs(values[first + size].real / energy - 1) < 1e-6
    assert all(pair == (0, 0) for pair in result.entries[first + size + 1:])


def test_accum_exponent_range():
    assert accum.block_exponent(0) == -14
    assert accum.block_exponent(0x7F80_0000) == 3
    assert accum.block_exponent(0x3F80_0000) == 1
    assert accum.block_exponent(0x3F7F_FFFF) == 0
    assert accum.block_exponent(0x3E80_0000) == 0
    assert accum.block_exponent(0x3E00_0000) == -1
    assert accum.block_exponent(0x0080_0000) == -14


# closed loop in NumPy


@pytest.mark.parametrize("build", ["large", "small"])
def test_closed_loop_target(build):
    """Five damped iterations take the PA output from about -32 dBc to better than -45 dBc."""
    loop = adapt.AdaptLoop(build)
    log = loop.run(5)
    for item in log:
        print(f"{build} iteration {item.number}: ACLR {item.aclr:.2f} dBc, error {10 * np.log10(item.error):.2f} dB, "
              f"{item.action}")
    assert -33.5 < log[0].aclr < -31.0
    assert log[-1].aclr < -45.0
    assert all(item.action != "rollback" for item in log)
