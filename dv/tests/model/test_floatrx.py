# =============================================================================
# test_floatrx.py : float receiver and fixed-point sweep lane
# =============================================================================

from itertools import product

import numpy as np
import pytest

import nt_ref_mlse
from nt_adc import capture
from nt_channel import Channel
from nt_fartx import FarTx
from nt_floatrx import (CTLE_CODE, ECHO_CHANNEL, VGA_CODE, FloatRx, best_setting, dfe,
                        dfe_two_tap, echo_channel, noise_lags, quantize, solve_mmse,
                        symbol_response, viterbi)
from nt_ref import CoefSet
from nt_ref import dfe_serial
from nt_sweep import (branch_metrics, dfe_fixed, dfe_fixed_two_tap, expected_values,
                      ffe_fixed, mlse_fixed)

BLOCK = 16


def rnd(value, shift):
    if shift == 0:
        return value
    half = 1 << (shift - 1)
    return (value + half - 1) >> shift if value < 0 else (value + half) >> shift


@pytest.fixture(scope="module")
def quiet():
    channel = Channel(noise_rms=0.0)
    setting = best_setting(channel, CTLE_CODE, VGA_CODE, phases=np.arange(32, 44) / 64)
    pi_code = int(round(setting["phase"] * 64))
    tx = FarTx("prbs31")
    samples = capture(channel, tx, 130, pi_code, VGA_CODE, CTLE_CODE)
    return setting, samples, tx.symbol_log()[:len(samples)]


# -----------------------------------------------------------------------------
# Float receiver
# -----------------------------------------------------------------------------
def test_mmse_response(quiet):
    setting = quiet[0]
    assert setting["main"] in range(8)
    assert abs(setting["pre"]) < 0.02 * setting["main_gain"]
    assert 0.0 < setting["post"] < setting["main_gain"]


def test_noise_free_detection(quiet):
    setting, samples, sent = quiet
    receiver = FloatRx(setting)
    window = slice(320, len(samples) - 64)
    assert np.array_equal(receiver.detect_dfe(samples)[window], sent[window])
    assert np.array_equal(receiver.detect_mlse(samples)[window], sent[window])


def test_viterbi_is_maximum_likelihood():
    rng = np.random.default_rng(11)
    expected = rng.normal(0.0, 1.0, (4, 4))
    sequences = np.array(list(product(range(4), repeat=7)))
    for _ in range(20):
        y = rng.normal(0.0, 1.5, 6)
        # first column is the free start state
        cost = np.sum((y[None, :] - expected[sequences[:, :-1], sequences[:, 1:]]) ** 2, axis=1)
        best = sequences[np.argmin(cost), 1:]
        assert np.array_equal(viterbi(y, expected), best)


# -----------------------------------------------------------------------------
# Two DFE taps
# -----------------------------------------------------------------------------
@pytest.fixture(scope="module")
def echo():
    return echo_channel()


def least_squares_mmse(response, noise, main, pre, taps, dfe_taps):
    """The joint MMSE as a stacked least-squares problem.

    The cost P |M' c - e0 - E b|^2 + c' N c is written as the norm of one
    residual with N = L L', so no normal equation is formed.
    """
    span = len(response)
    reach = np.arange(-taps - pre, span)
    matrix = np.zeros((taps, len(reach)))
    for k in range(taps):
        for column, r in enumerate(reach):
            index = main - k + r + pre
            if 0 <= index < span:
                matrix[k, column] = response[index]
    cursor = int(np.nonzero(reach == 0)[0][0])
    power = np.sqrt(5.0)
    lags = np.arange(taps)
    chol = np.linalg.cholesky(noise[np.abs(lags[:, None] - lags[None, :])])
    unit = np.eye(len(reach))
    system = np.zeros((len(reach) + taps, taps + dfe_taps))
    system[:len(reach), :taps] = power * matrix.T
    system[:len(reach), taps:] = -power * unit[:, cursor + 1:cursor + 1 + dfe_taps]
    system[len(reach):, :taps] = chol.T
    target = np.concatenate((power * unit[:, cursor], np.zeros(taps)))
    solution = np.linalg.lstsq(system, target, rcond=None)[0]
    return solution[:taps], solution[taps:]


@pytest.mark.parametrize("dfe_taps", [1, 2])
@pytest.mark.parametrize("main", [1, 3])
def test_mmse_against_least_squares(echo, dfe_taps, main):
    response = symbol_response(echo, CTLE_CODE, VGA_CODE, 38 / 64)
    noise = noise_lags(echo, CTLE_CODE, VGA_CODE)
    result = solve_mmse(response, noise, main, echo.PRE, dfe_taps=dfe_taps)
    taps, post = least_squares_mmse(response, noise, main, echo.PRE, 24, dfe_taps)
    assert np.allclose(result["taps"], taps, rtol=1e-6, atol=1e-9)
    assert result["dfe_taps"] == dfe_taps
    assert result["post"] == pytest.approx(post[0], rel=1e-6)
    if dfe_taps == 2:
        assert result["post2"] == pytest.approx(post[1], rel=1e-6)


def test_second_tap_raises_snr(echo):
    phases = np.arange(32, 44) / 64
    one = best_setting(echo, CTLE_CODE, VGA_CODE, phases=phases, dfe_taps=1)
    two = best_setting(echo, CTLE_CODE, VGA_CODE, phases=phases, dfe_taps=2)
    assert two["snr_db"] > one["snr_db"] + 1.0
    assert two["post2"] > 0.4 * two["main_gain"]
    assert abs(one["post2"]) < 0.05 * one["main_gain"]
    assert ECHO_CHANNEL["echo_ui"] == 2.0


def test_two_tap_dfe_serial():
    rng = np.random.default_rng(5)
    y = rng.normal(0.0, 3.0, 3000)
    main_gain, post, post2 = 1.1, 0.7, -0.45
    out = dfe_two_tap(y, main_gain, post, post2, first=(2, 1), chunk=700)
    levels = main_gain * np.array([-3.0, -1.0, 1.0, 3.0])
    p1, p2 = 2, 1
    for n, value in enumerate(y.tolist()):
        offset = value - post * (2 * p1 - 3) - post2 * (2 * p2 - 3)
        decision = int(sum(offset > 0.5 * (levels[k - 1] + levels[k]) for k in (1, 2, 3)))
        assert out[n] == decision
        p1, p2 = decision, p1
    assert np.array_equal(dfe_two_tap(y, main_gain, post, 0.0), dfe(y, main_gain, post))


def test_noise_free_two_tap(echo):
    quiet_echo = echo_channel()
    quiet_echo.noise_rms = 0.0
    setting = best_setting(quiet_echo, CTLE_CODE, VGA_CODE, phases=np.arange(32, 44) / 64,
                           dfe_taps=2)
    pi_code = int(round(setting["phase"] * 64))
    tx = FarTx("prbs31")
    samples = capture(quiet_echo, tx, 130, pi_code, VGA_CODE, CTLE_CODE)
    sent = tx.symbol_log()[:len(samples)]
    window = slice(320, len(samples) - 64)
    assert np.array_equal(FloatRx(setting).detect_dfe(samples)[window], sent[window])


def test_quantized_two_tap_set(echo, quiet):
    setting = best_setting(echo, CTLE_CODE, VGA_CODE, phases=[38 / 64], dfe_taps=2)
    codes = quantize(setting)
    equalized = codes["ffe"] / 32.0 @ setting["matrix"]
    cursor = setting["cursor"]
    assert codes["h1"] == int(np.round(equalized[cursor + 1]))
    assert codes["h2"] == int(np.round(equalized[cursor + 2]))
    assert codes["h2"] > 0.4 * codes["levels"][3] / 3
    scale = 384 / (3 * (setting["main_gain"] + setting["post"]))
    assert codes["levels"][3] == int(np.round(3 * equalized[cursor]))
    assert abs(equalized[cursor] / scale - setting["main_gain"]) < 0.01
    assert quantize(quiet[0])["h2"] == 0


# -----------------------------------------------------------------------------
# Fixed-point lane
# -----------------------------------------------------------------------------
def test_ffe_fixed_formula():
    rng = np.random.default_rng(2)
    samples = rng.integers(-128, 128, 400)
    taps = rng.integers(-512, 512, 24)
    out = ffe_fixed(samples, taps)
    for j in range(400):
        total = sum(int(taps[k]) * int(samples[j - k]) for k in range(24) if j >= k)
        assert out[j] == min(max(rnd(total, 5), -512), 511)


def test_dfe_fixed_serial():
    rng = np.random.default_rng(3)
    y = rng.integers(-512, 512, 2000)
    levels, h1 = [-300, -90, 110, 280], 47
    out = dfe_fixed(y, levels, h1)
    last = 0
    for n, value in enumerate(y.tolist()):
        feedback = h1 * (2 * last - 3)
        last = sum(2 * (value - feedback) >= levels[k - 1] + levels[k] for k in (1, 2, 3))
        assert out[n] == last


@pytest.mark.parametrize("h1, h2", [(61, 23), (-512, 511), (511, -512), (47, 0)])
def test_dfe_fixed_two_tap_against_lane_model(h1, h2):
    rng = np.random.default_rng(6)
    y = rng.integers(-512, 512, 3000)
    levels = [-203, -68, 68, 203]
    out = dfe_fixed_two_tap(y, levels, h1, h2, chunk=1000)
    coef = CoefSet(h1=h1, h2=h2, level=tuple(levels))
    assert np.array_equal(out, dfe_serial(y, coef, (0, 0))[0])
    if h2 == 0:
        assert np.array_equal(out, dfe_fixed(y, levels, h1))


def test_expected_values():
    expected = expected_values([-230, -77, 77, 230], 172)
    for p, q in product(range(4), repeat=2):
        level = [-230, -77, 77, 230]
        assert expected[p, q] == level[q] + rnd(172 * level[p], 8)


def window_decisions(metrics, start):
    """Block starting at symbol start, written out from the specification."""
    def compose(left, right):
        value = np.zeros((4, 4), dtype=np.int64)
        pick = np.zeros((4, 4), dtype=np.int64)
        for p, q in product(range(4), repeat=2):
            sums = [left[p, r] + right[r, q] for r in range(4)]
            value[p, q] = min(sums)
            pick[p, q] = sums.index(min(sums))
        return value, pick

    def tree(first):
        level = [metrics[first + k] for k in range(BLOCK)]
        picks = []
        while len(level) > 1:
            pairs = [compose(level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
            level = [value for value, _ in pairs]
            picks.append([pick for _, pick in pairs])
        return level[0], picks

    previous, _ = tree(start - BLOCK)
    matrix, picks = tree(start)
    following, _ = tree(start + BLOCK)
    warm = [min(previous[p, q] for p in range(4)) for q in range(4)]
    step1 = [[warm[p] + matrix[p, q] for p in range(4)] for q in range(4)]
    block_end = [min(column) for column in step1]
    step2 = [[block_end[p] + following[p, q] for p in range(4)] for q in range(4)]
    window_end = [min(column) for column in step2]
    end = window_end.index(min(window_end))
    last = step2[end].index(min(step2[end]))
    first = step1[last].index(min(step1[last]))

    states = [None] * (BLOCK + 1)
    states[0], states[BLOCK] = first, last
    length = BLOCK
    for level_picks in reversed(picks):
        for segment in range(BLOCK // length):
            low = segment * length
            states[low + length // 2] = level_picks[segment][states[low], states[low + length]]
        length //= 2
    return states[1:]


@pytest.mark.parametrize("shift, width", [(0, 12), (3, 10), (3, 7), (4, 6), (5, 6), (1, 8)])
def test_mlse_fixed_against_written_algorithm(shift, width):
    rng = np.random.default_rng(shift * 16 + width)
    expected = expected_values([-230, -77, 77, 230], 172)
    sent = rng.integers(0, 4, 16 * 12)
    y = expected[np.concatenate([[0], sent[:-1]]), sent] + rng.normal(0.0, 60.0, len(sent))
    y = np.clip(np.round(y), -512, 511).astype(np.int64)
    out = mlse_fixed(y, expected, shift, width)
    metrics = branch_metrics(y, expected, shift, width).astype(np.int64)
    for start in range(BLOCK, len(y) - BLOCK, BLOCK):
        assert list(out[start:start + BLOCK]) == window_decisions(metrics, start)


def test_mlse_fixed_against_reference_model():
    rng = np.random.default_rng(9)
    coef = CoefSet(a=172, level=(-230, -77, 77, 230))
    expected = expected_values(coef.level, coef.a)
    sent = rng.integers(0, 4, 160 * 6)
    y = expected[np.concatenate([[0], sent[:-1]]), sent] + rng.normal(0.0, 30.0, len(sent))
    y = np.clip(np.round(y), -512, 511).astype(np.int64)

    detector = nt_ref_mlse.MlseDetector()
    words = [detector.push(y[160 * w:160 * (w + 1)], coef) for w in range(6)]
    reference = np.concatenate([word for word in words if word is not None])
    out = mlse_fixed(y, expected, nt_ref_mlse.BM_SHIFT, nt_ref_mlse.BM_WIDTH)
    assert np.array_equal(out[BLOCK:len(reference)], reference[BLOCK:])


def test_quantized_set(quiet):
    codes = quantize(quiet[0])
    assert np.all(np.abs(codes["ffe"]) <= 511)
    assert list(codes["levels"]) == sorted(codes["levels"])
    assert codes["levels"][3] == -codes["levels"][0]
    assert 0 < codes["a"] < 256
    ratio = codes["h1"] / (codes["levels"][2] - codes["levels"][1]) * 2
    assert ratio == pytest.approx(codes["a"] / 256, abs=0.02)
