# =============================================================================
# test_ref_dfe_two_tap.py : two-tap DFE against a 16-state loop break
# =============================================================================

from dataclasses import replace
from fractions import Fraction

import numpy as np
import pytest

from nt_ref import (LAT_DFE, LAT_DFE_ERR, LAT_MLSE, MODE_DFE, MODE_MLSE,
                    RESET_SET, SEAM_D, CoefSet, Lane, dfe_serial, dfe_word,
                    feedback, next_seed)
from test_ref_arith import round_away
from test_ref_dfe import loop_break as one_tap_loop_break
from test_ref_dfe import random_word

SYMBOL_VALUE = (-3, -1, 1, 3)
EXTREME_TAPS = (511, -512)


# -----------------------------------------------------------------------------
# Loop-break formulation
# -----------------------------------------------------------------------------
def feedback_table(coef):
    """F(p1, p2) written out from the specification, indexed [p1, p2]."""
    table = np.zeros((4, 4), dtype=np.int64)
    for p1 in range(4):
        for p2 in range(4):
            if coef.mode == MODE_DFE:
                table[p1, p2] = (coef.h1 * SYMBOL_VALUE[p1]
                                 + coef.h2 * SYMBOL_VALUE[p2])
            else:
                table[p1, p2] = round_away(Fraction(coef.a * coef.level[p1], 256))
    return table


def loop_break(y, coef, seed, seg):
    """16 sub-chains per segment, pair maps, look-ahead, pre- and post-cell.

    A state is the pair (d(n-1), d(n-2)) as p = 4 d(n-1) + d(n-2).
    """
    y = np.asarray(y, dtype=np.int64)
    fb = feedback_table(coef).reshape(16)
    level = np.array(coef.level)
    doubled = np.clip(level[:-1, None] + level[1:, None] + 2 * fb[None, :],
                      -1024, 1024)
    candidates = (2 * y[:, None, None] >= doubled[None, :, :]).sum(axis=1)

    # sub-chains: reduce by d(n-2), then pick by d(n-1)
    count = len(y) // seg
    candidates = candidates.reshape(count, seg, 4, 4)
    rows = np.arange(count)[:, None]
    first = np.tile(np.arange(16) // 4, (count, 1))
    second = np.tile(np.arange(16) % 4, (count, 1))
    sub = np.zeros((count, 16, seg), dtype=np.int64)
    for i in range(seg):
        by_older = candidates[:, i][rows, :, second]
        decision = by_older[rows, np.arange(16)[None, :], first]
        first, second = decision, first
        sub[:, :, i] = decision
    overlap = 4 * sub[:, :, -1] + sub[:, :, -2]

    # look-ahead tree over the pair maps
    maps = overlap
    while maps.shape[0] > 1:
        pairs = maps.shape[0] // 2
        joined = maps[1:2 * pairs:2][np.arange(pairs)[:, None],
                                     maps[0:2 * pairs:2]]
        maps = np.concatenate((joined, maps[2 * pairs:]))
    word_map = maps[0]

    # pre-cell chain of segment seeds and post-cell select
    start = 4 * seed[0] + seed[1]
    seeds = [start]
    for index in range(count - 1):
        seeds.append(int(overlap[index, seeds[-1]]))
    decisions = sub[np.arange(count), seeds].reshape(-1)
    assert word_map[start] == 4 * decisions[-1] + decisions[-2]

    previous = np.concatenate(([seed[0]], decisions[:-1]))
    older = np.concatenate(([seed[1], seed[0]], decisions[:-2]))
    errors = np.clip(y - feedback_table(coef)[previous, older]
                     - level[decisions], -2048, 2047)
    return decisions, errors


def random_set(rng, mode):
    kind = rng.integers(0, 4)
    if kind == 0:
        levels = sorted(rng.integers(-512, 512, 4).tolist())
    elif kind == 1:
        levels = rng.integers(-512, 512, 4).tolist()
    else:
        outer = int(rng.integers(200, 512))
        inner = int(rng.integers(20, outer))
        levels = [-outer, -inner, inner, outer]
    h1, h2 = (int(rng.choice([511, -512, int(rng.integers(-512, 512)),
                              int(rng.integers(-64, 64))])) for _ in range(2))
    return CoefSet(mode=mode, h1=h1, h2=h2, a=int(rng.integers(0, 256)),
                   level=tuple(levels))


def random_pair(rng):
    return int(rng.integers(0, 4)), int(rng.integers(0, 4))


# -----------------------------------------------------------------------------
# Feedback and latency constants
# -----------------------------------------------------------------------------
def test_feedback_table():
    rng = np.random.default_rng(4101)
    for _ in range(200):
        coef = random_set(rng, int(rng.integers(0, 2)))
        assert np.array_equal(np.array(feedback(coef)), feedback_table(coef))
    largest = CoefSet(h1=-512, h2=-512)
    assert feedback(largest)[0][0] == 3072
    assert feedback(replace(largest, h1=511, h2=511))[3][3] == 3066


def test_latency_constants():
    assert LAT_DFE == 4
    assert LAT_DFE_ERR == LAT_DFE + 1
    assert SEAM_D == LAT_MLSE - LAT_DFE == 6


# -----------------------------------------------------------------------------
# Serial, loop-break and word forms
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("size,seg", [(160, 8), (16, 4), (160, 2)])
@pytest.mark.parametrize("mode", [MODE_DFE, MODE_MLSE])
def test_serial_equals_loop_break(size, seg, mode):
    rng = np.random.default_rng(4111 + 3 * mode + {8: 0, 4: 1, 2: 2}[seg])
    seed_serial = seed_loop = (0, 0)
    for _ in range(200):
        coef = random_set(rng, mode)
        y = random_word(rng, size)
        serial, serial_err = dfe_serial(y, coef, seed_serial)
        loop, loop_err = loop_break(y, coef, seed_loop, seg)
        assert serial.tolist() == loop.tolist()
        assert serial_err.tolist() == loop_err.tolist()
        seed_serial = next_seed(serial, seed_serial)
        seed_loop = (int(loop[-1]), int(loop[-2]))


@pytest.mark.parametrize("size", [160, 16])
@pytest.mark.parametrize("mode", [MODE_DFE, MODE_MLSE])
def test_word_equals_serial(size, mode):
    rng = np.random.default_rng(4121 + 2 * (size == 16) + mode)
    for _ in range(400):
        coef = random_set(rng, mode)
        y = random_word(rng, size)
        seed = random_pair(rng)
        serial, serial_err = dfe_serial(y, coef, seed)
        word, word_err = dfe_word(y, coef, seed)
        assert serial.tolist() == word.tolist()
        assert serial_err.tolist() == word_err.tolist()


@pytest.mark.parametrize("h1", EXTREME_TAPS)
@pytest.mark.parametrize("h2", EXTREME_TAPS)
def test_extreme_taps_every_seed(h1, h2):
    rng = np.random.default_rng(4131 + (h1 > 0) + 2 * (h2 > 0))
    for _ in range(40):
        coef = replace(random_set(rng, MODE_DFE), h1=h1, h2=h2)
        y = random_word(rng, 160)
        for p1 in range(4):
            for p2 in range(4):
                serial, serial_err = dfe_serial(y, coef, (p1, p2))
                word, word_err = dfe_word(y, coef, (p1, p2))
                loop, loop_err = loop_break(y, coef, (p1, p2), 8)
                assert serial.tolist() == word.tolist() == loop.tolist()
                assert serial_err.tolist() == word_err.tolist() == loop_err.tolist()


def test_threshold_edges_every_pair():
    rng = np.random.default_rng(4141)
    for _ in range(150):
        coef = random_set(rng, int(rng.integers(0, 2)))
        fb = feedback_table(coef).reshape(16)
        level = np.array(coef.level)
        edges = []
        for value in fb:
            for k in range(3):
                half = Fraction(int(level[k] + level[k + 1]), 2) + int(value)
                edges += [int(np.floor(half)), int(np.ceil(half)),
                          int(np.floor(half)) - 1, int(np.ceil(half)) + 1]
        y = np.clip(rng.choice(edges, 160), -512, 511)
        seed = random_pair(rng)
        assert dfe_serial(y, coef, seed)[0].tolist() == \
            loop_break(y, coef, seed, 8)[0].tolist() == \
            dfe_word(y, coef, seed)[0].tolist()


# -----------------------------------------------------------------------------
# h2 = 0 against the one-tap DFE
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("mode", [MODE_DFE, MODE_MLSE])
def test_zero_h2_equals_one_tap(mode):
    rng = np.random.default_rng(4151 + mode)
    seed_one = 0
    seed_two = (0, 0)
    for _ in range(300):
        coef = replace(random_set(rng, mode), h2=0)
        y = random_word(rng, 160)
        one, one_err = one_tap_loop_break(y, coef, seed_one, 8)
        two, two_err = dfe_word(y, coef, seed_two)
        assert one.tolist() == two.tolist()
        assert one_err.tolist() == two_err.tolist()

        # d(-2) has no effect with h2 = 0
        other = (seed_two[0], int(rng.integers(0, 4)))
        assert dfe_serial(y, coef, other)[0].tolist() == one.tolist()
        seed_one = int(one[-1])
        seed_two = next_seed(two, seed_two)


def test_mlse_mode_ignores_h2():
    rng = np.random.default_rng(4161)
    for _ in range(100):
        coef = random_set(rng, MODE_MLSE)
        y = random_word(rng, 160)
        seed = random_pair(rng)
        assert dfe_word(y, coef, seed)[0].tolist() == \
            dfe_word(y, replace(coef, h2=0), (seed[0], 0))[0].tolist()


# -----------------------------------------------------------------------------
# Feedback past the 12-bit range
# -----------------------------------------------------------------------------
def test_wide_feedback_case():
    coef = replace(RESET_SET, h1=511, h2=200)
    assert feedback(coef)[3][3] == 2133
    y = np.array([200] + [0] * 159)
    decisions, errors = dfe_serial(y, coef, (3, 3))
    assert decisions[0] == 0 and errors[0] == -1703
    word, word_err = dfe_word(y, coef, (3, 3))
    loop, loop_err = loop_break(y, coef, (3, 3), 8)
    assert word[0] == loop[0] == 0
    assert word_err[0] == loop_err[0] == -1703

    # a saturated F gives -1617 and a wrapped one decides 3
    saturated = 200 - 2047 - coef.level[0]
    wrapped = 2133 - 4096
    assert saturated == -1617
    assert sum(2 * (200 - wrapped) >= coef.level[k - 1] + coef.level[k]
               for k in (1, 2, 3)) == 3


def test_errors_exact_before_saturation():
    # y - F - L(d) reaches -4095 .. +4095
    coef = CoefSet(h1=-512, h2=-512, level=(511, 511, 511, 511))
    decisions, errors = dfe_serial(np.full(160, -512), coef, (0, 0))
    assert decisions[0] == 0 and errors[0] == -2048
    coef = CoefSet(h1=511, h2=511, level=(-512, -300, 100, 300))
    decisions, errors = dfe_serial(np.array([511] + [0] * 159), coef, (3, 3))
    assert decisions[0] == 0 and errors[0] == 511 - 3066 + 512
    coef = CoefSet(h1=-512, h2=-512, level=(-512, -512, -512, -512))
    decisions, errors = dfe_serial(np.full(160, 511), coef, (3, 3))
    assert decisions[0] == 3 and errors[0] == 2047


# -----------------------------------------------------------------------------
# Seed pair across words and in the lane
# -----------------------------------------------------------------------------
def test_seed_pair_across_words():
    rng = np.random.default_rng(4171)
    coef = replace(RESET_SET, h1=60, h2=-45)
    words = [random_word(rng, 160) for _ in range(40)]
    serial, serial_err = dfe_serial(np.concatenate(words), coef, (0, 0))
    seed = (0, 0)
    decisions = []
    errors = []
    for y in words:
        word, word_err = dfe_word(y, coef, seed)
        decisions.append(word)
        errors.append(word_err)
        seed = next_seed(word, seed)
    assert np.concatenate(decisions).tolist() == serial.tolist()
    assert np.concatenate(errors).tolist() == serial_err.tolist()


def test_lane_carries_seed_pair():
    rng = np.random.default_rng(4181)
    coef = replace(CoefSet(), h1=40, h2=-30, level=(-420, -140, 140, 420))
    lane = Lane()
    adc = [rng.integers(-128, 128, 160) for _ in range(30)]
    for word in adc:
        lane.step(adc=word, live=coef)
    records = [lane.records[index] for index in range(1, 30)]
    assert lane.records[0].seed == (0, 0)
    y = np.concatenate([record.y for record in records])
    serial, serial_err = dfe_serial(y, coef, lane.records[1].seed)
    assert np.concatenate([r.dfe for r in records]).tolist() == serial.tolist()
    assert np.concatenate([r.errors for r in records]).tolist() == \
        serial_err.tolist()
    for before, after in zip(records, records[1:]):
        assert after.seed == (int(before.dfe[-1]), int(before.dfe[-2]))
    pairs = {record.seed for record in records}
    assert len(pairs) > 4
