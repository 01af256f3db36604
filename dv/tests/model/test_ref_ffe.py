# =============================================================================
# test_ref_ffe.py : front-end correction and FFE against direct sums
# =============================================================================

from fractions import Fraction

import numpy as np

from nt_ref import N_SLICE, N_ACT, N_TAPS, ffe_word, rxfe_correct
from test_ref_arith import round_away


def clamp(value, bits):
    return min(max(value, -(1 << (bits - 1))), (1 << (bits - 1)) - 1)


def test_slice_correction():
    rng = np.random.default_rng(31)
    offsets = rng.integers(-512, 512, N_SLICE)
    gains = rng.integers(0, 1024, N_SLICE)
    samples = rng.integers(-128, 128, N_ACT)
    got = rxfe_correct(samples, offsets, gains)
    for i in range(N_ACT):
        slice_ = i % N_SLICE
        value = (Fraction(int(samples[i])) - Fraction(int(offsets[slice_]), 4)) \
            * Fraction(int(gains[slice_]), 512)
        assert got[i] == clamp(round_away(value), 8)


def test_identity_correction():
    samples = np.arange(-128, 32)
    got = rxfe_correct(samples, np.zeros(N_SLICE, dtype=np.int64),
                       np.full(N_SLICE, 512, dtype=np.int64))
    assert got.tolist() == samples.tolist()


def test_ffe_with_tail():
    rng = np.random.default_rng(32)
    stream = []
    tail = np.zeros(N_TAPS - 1, dtype=np.int64)
    for word in range(5):
        taps = rng.integers(-512, 512, N_TAPS)
        samples = rng.integers(-128, 128, N_ACT)
        y, tail = ffe_word(samples, tail, taps)
        stream.extend(samples.tolist())
        base = word * N_ACT
        for j in range(N_ACT):
            total = sum(int(taps[k]) * stream[base + j - k]
                        for k in range(N_TAPS) if base + j - k >= 0)
            assert y[j] == clamp(round_away(Fraction(total, 32)), 10)


def test_tail_starts_at_zero():
    taps = np.zeros(N_TAPS, dtype=np.int64)
    taps[23] = 128
    samples = np.full(N_ACT, 50)
    y, _ = ffe_word(samples, np.zeros(N_TAPS - 1, dtype=np.int64), taps)
    assert y[:23].tolist() == [0] * 23
    assert y[23:].tolist() == [200] * (N_ACT - 23)
