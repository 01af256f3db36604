# =============================================================================
# test_channel.py : channel, ADC and far-end transmitter models
# =============================================================================

import numpy as np
import pytest

from nt_adc import SLICES, SYMS, Adc
from nt_channel import BAUD, NYQUIST, Channel
from nt_fartx import LEVELS, FarTx, Prbs, gray_demap, gray_map, precode


@pytest.fixture(scope="module")
def channel():
    return Channel()


def quiet_adc(channel, **options):
    return Adc(channel, FarTx("prbs31"), vga_code=32, ctle_code=8, **options)


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def test_loss_at_nyquist(channel):
    assert channel.loss_curve_db(NYQUIST) == pytest.approx(25.0, abs=1e-12)
    assert channel.measured_loss_db() == pytest.approx(25.0, abs=0.05)


def test_pulse_span(channel):
    # the kept span holds all but -40 dB of the pulse energy
    for code in (0, 6, 15):
        full = channel.full_pulse(code)
        kept = channel.pulse(code)[:-1]
        assert np.sum(kept ** 2) > (1 - 1e-4) * np.sum(full ** 2)
        assert np.argmax(np.abs(kept)) < (channel.PRE + 1) * 64


def test_dc_gain(channel):
    full = channel.full_pulse(0)
    assert np.sum(full[::64]) == pytest.approx(1.0, abs=1e-6)


def test_ctle_codes():
    # code k: unit gain at Nyquist, DC gain k dB below it
    freq = np.linspace(0.0, 2 * BAUD, 4001)
    for code in range(Channel.CTLE_CODES):
        response = np.abs(Channel.ctle_response(code, freq))
        assert response[0] == pytest.approx(10 ** (-code / 20), rel=1e-12)
        assert abs(Channel.ctle_response(code, NYQUIST)) == pytest.approx(1.0, rel=1e-12)
        assert 20 * np.log10(response.max() / response[0]) < code + 0.5


def test_vga_linear():
    gains = [Channel.vga_gain(code) for code in range(Channel.VGA_CODES)]
    assert np.allclose(np.diff(gains), Channel.VGA_STEP)
    with pytest.raises(ValueError):
        Channel.vga_gain(64)


def test_noise_filter_power(channel):
    # Nyquist-band white noise keeps the band average of |H|^2 after the CTLE
    freq = np.linspace(-NYQUIST, NYQUIST, 20001)
    band = np.mean(np.abs(Channel.ctle_response(6, freq)) ** 2)
    taps = channel.noise_filter(6)
    assert np.sum(taps ** 2) == pytest.approx(band, rel=0.01)


# -----------------------------------------------------------------------------
# ADC
# -----------------------------------------------------------------------------
def test_adc_matches_convolution(channel):
    adc = quiet_adc(channel, pi_code=20)
    words = np.concatenate([adc.step(20) for _ in range(40)])
    levels = LEVELS[adc.tx.symbol_log()]
    response = Channel.vga_gain(32) * channel.sampled(8, 20 / 64)
    full = np.convolve(levels, response)[channel.PRE:channel.PRE + len(words)]
    expected = np.clip(np.floor(full + 0.5), -128, 127)
    assert np.array_equal(words, expected)


def test_pi_code_delay(channel):
    driven = [10] * 8 + [11] * 8
    adc = quiet_adc(channel, pi_code=10)
    words = [adc.step(code) for code in driven]
    reference = quiet_adc(channel, pi_code=10, delay=0)
    expected = [reference.step(code) for code in [10] * 10 + [11] * 6]
    assert all(np.array_equal(a, b) for a, b in zip(words, expected))


def test_pi_wrap_is_seamless(channel):
    # 120 .. 127, 0 .. 9 is the same phase ramp as 56 .. 73 one UI later
    wrapped = [(120 + step) % 128 for step in range(18)]
    plain = [56 + step for step in range(18)]
    adc = quiet_adc(channel, pi_code=120)
    shifted = quiet_adc(channel, pi_code=56, phase=1.0)
    for code_a, code_b in zip(wrapped, plain):
        assert np.array_equal(adc.step(code_a), shifted.step(code_b))


def test_ppm_drift(channel):
    adc = quiet_adc(channel, ppm=200.0, phase=0.25)
    for _ in range(10):
        adc.step(0)
    index = 9 * SYMS + np.arange(SYMS)
    assert np.allclose(adc.instants, index * (1 + 200e-6) + 0.25, rtol=0, atol=1e-9)


def test_slice_offset_and_gain(channel):
    offset = np.zeros(SLICES)
    offset[3] = 5.0
    gain = np.ones(SLICES)
    gain[7] = 0.0
    base = quiet_adc(channel)
    skewed = quiet_adc(channel, offset=offset, gain=gain)
    for _ in range(6):
        a, b = base.step(0), skewed.step(0)
    slices = np.arange(SYMS) % SLICES
    assert np.array_equal(b[slices == 3], np.clip(a[slices == 3] + 5, -128, 127))
    assert np.all(b[slices == 7] == 0)
    other = (slices != 3) & (slices != 7)
    assert np.array_equal(a[other], b[other])


def test_adc_noise_level():
    channel = Channel(noise_rms=0.05)
    adc = Adc(channel, FarTx("prbs31"), vga_code=32, ctle_code=8, seed=3)
    noise = []
    for _ in range(400):
        adc.step(0)
        noise.append(adc.noise)
    expected = 0.05 * np.sqrt(np.sum(channel.noise_filter(8) ** 2))
    assert np.std(noise) == pytest.approx(expected, rel=0.03)


# -----------------------------------------------------------------------------
# Far-end transmitter
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("order, feedback", [(15, 14), (31, 28)])
def test_prbs_recurrence(order, feedback):
    generator = Prbs(order, feedback)
    bits = np.concatenate([generator.next(count) for count in (1, 320, 4097, 5, 9000)])
    serial = [1] * order
    for _ in range(len(bits)):
        serial.append(serial[-order] ^ serial[-feedback])
    assert np.array_equal(bits, serial[order:])


def test_prbs15_period():
    bits = Prbs(15, 14).next(2 * 32767)
    assert np.array_equal(bits[:32767], bits[32767:])
    assert bits[:32767].sum() == 16384


def test_gray_map():
    # bit 2i is b0 and bit 2i + 1 is b1 of symbol i
    bits = [0, 0, 1, 0, 1, 1, 0, 1]
    assert list(gray_map(bits)) == [0, 1, 2, 3]
    assert list(gray_demap([0, 1, 2, 3])) == bits


def test_precoder_inverts_decoder():
    rng = np.random.default_rng(5)
    symbols = rng.integers(0, 4, 1000)
    coded, carry = precode(symbols)
    previous = np.concatenate([[0], coded[:-1]])
    assert np.array_equal((coded + previous) % 4, symbols)
    assert carry == coded[-1]


def test_fir_levels():
    tx = FarTx("prbs15", fir=(-0.1, 0.7, -0.2))
    out = np.concatenate([tx.levels(count) for count in (100, 220, 1)])
    symbols = LEVELS[tx.symbol_log()]
    expected = 0.7 * symbols[:320] - 0.1 * symbols[1:321]
    expected[1:] -= 0.2 * symbols[:319]
    assert np.allclose(out[:320], expected)
