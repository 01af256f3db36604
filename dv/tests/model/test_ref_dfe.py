# =============================================================================
# test_ref_dfe.py : serial DFE against a loop-break formulation
# =============================================================================

from fractions import Fraction

import numpy as np
import pytest

from nt_ref import MODE_DFE, MODE_MLSE, CoefSet, dfe_serial, dfe_word
from test_ref_arith import round_away

SYMBOL_VALUE = np.array([-3, -1, 1, 3])


def loop_feedback(coef):
    if coef.mode == MODE_DFE:
        return np.array([coef.h1 * int(s) for s in SYMBOL_VALUE])
    return np.array([round_away(Fraction(coef.a * level, 256))
                     for level in coef.level])


def compose(first, second):
    """Map of two segments in a row: seed to the second's last decision."""
    return second[np.arange(first.shape[0])[:, None], first]


def loop_break(y, coef, seed, seg):
    """Candidates, sub-chains, overlap maps, look-ahead, pre- and post-cell."""
    y = np.asarray(y, dtype=np.int64)
    fb = loop_feedback(coef)
    level = np.array(coef.level)
    doubled = np.clip(level[:-1, None] + level[1:, None] + 2 * fb[None, :],
                      -1024, 1024)
    candidates = (2 * y[:, None, None] >= doubled[None, :, :]).sum(axis=1)

    count = len(y) // seg
    candidates = candidates.reshape(count, seg, 4)
    rows = np.arange(count)[:, None]
    chain = np.tile(np.arange(4), (count, 1))
    sub = np.zeros((count, 4, seg), dtype=np.int64)
    for i in range(seg):
        chain = candidates[:, i, :][rows, chain]
        sub[:, :, i] = chain
    overlap = sub[:, :, -1]

    # Look-ahead tree over the overlap maps
    maps = overlap
    while maps.shape[0] > 1:
        odd = maps[-1:] if maps.shape[0] % 2 else maps[:0]
        maps = np.concatenate((compose(maps[0:-1:2] if odd.size else maps[0::2],
                                       maps[1::2]), odd))
    word_map = maps[0]

    # Pre-cell chain and post-cell select
    seeds = [seed]
    for index in range(count - 1):
        seeds.append(int(overlap[index, seeds[-1]]))
    decisions = sub[np.arange(count), seeds].reshape(-1)
    assert word_map[seed] == decisions[-1]

    previous = np.concatenate(([seed], decisions[:-1]))
    errors = np.clip(y - fb[previous] - level[decisions], -2048, 2047)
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
    h1 = int(rng.choice([511, -512, int(rng.integers(-512, 512)),
                         int(rng.integers(-64, 64))]))
    return CoefSet(mode=mode, h1=h1, a=int(rng.integers(0, 256)),
                   level=tuple(levels))


def random_word(rng, size):
    kind = rng.integers(0, 3)
    if kind == 0:
        return rng.integers(-512, 512, size)
    if kind == 1:
        return rng.choice([-512, -511, 511, -1, 0, 1], size)
    return np.clip(rng.choice([-504, -168, 168, 504], size)
                   + rng.integers(-90, 90, size), -512, 511)


@pytest.mark.parametrize("size,seg", [(160, 8), (16, 4)])
@pytest.mark.parametrize("mode", [MODE_DFE, MODE_MLSE])
def test_serial_equals_loop_break(size, seg, mode):
    rng = np.random.default_rng(41 + 2 * (size == 16) + mode)
    seed_serial = 0
    seed_loop = 0
    for _ in range(300):
        coef = random_set(rng, mode)
        y = random_word(rng, size)
        serial, serial_err = dfe_serial(y, coef, seed_serial)
        loop, loop_err = loop_break(y, coef, seed_loop, seg)
        assert serial.tolist() == loop.tolist()
        assert serial_err.tolist() == loop_err.tolist()
        seed_serial = int(serial[-1])
        seed_loop = int(loop[-1])


def test_every_seed_and_threshold_edge():
    rng = np.random.default_rng(45)
    for _ in range(200):
        coef = random_set(rng, int(rng.integers(0, 2)))
        fb = loop_feedback(coef)
        level = np.array(coef.level)
        edges = []
        for p in range(4):
            for k in range(3):
                half = Fraction(int(level[k] + level[k + 1]), 2) + int(fb[p])
                edges += [int(np.floor(half)), int(np.ceil(half)),
                          int(np.floor(half)) - 1, int(np.ceil(half)) + 1]
        y = np.clip(rng.choice(edges, 160), -512, 511)
        for seed in range(4):
            assert dfe_serial(y, coef, seed)[0].tolist() == \
                loop_break(y, coef, seed, 8)[0].tolist()


def test_rail_case():
    # h1 = 150 after a +3 puts every threshold above the rail
    coef = CoefSet(h1=150, level=(-300, -100, 100, 300))
    y = np.array([511, 511, -512, -512, 511, 0, -512] * 22 + [0] * 6)
    serial, errors = dfe_serial(y, coef, 3)
    loop, loop_errors = loop_break(y, coef, 3, 8)
    assert serial.tolist() == loop.tolist()
    assert errors.tolist() == loop_errors.tolist()
    # 511 - 450 = 61 lies between thresholds 0 and 200: decision 2
    assert serial[0] == 2
    # -512 after a 0 decision: -512 + 450 = -62, decision 1
    assert dfe_serial(np.array([-512] + [0] * 159), coef, 0)[0][0] == 1


def test_errors_saturate_at_twelve_bits():
    coef = CoefSet(h1=-512, level=(511, 511, 511, 511))
    y = np.full(160, -512)
    _, errors = dfe_serial(y, coef, 3)
    # -512 - (-512 * 3) - L(d) with d = 3
    assert errors[0] == -512 + 1536 - 511
    coef = CoefSet(h1=511, level=(511, 511, 511, 511))
    decisions, errors = dfe_serial(np.full(160, -512), coef, 3)
    assert decisions[0] == 0 and errors[0] == -2048
    coef = CoefSet(h1=511, level=(-512, -512, -512, -512))
    decisions, errors = dfe_serial(np.full(160, 511), coef, 0)
    assert decisions[0] == 3 and errors[0] == 2047


@pytest.mark.parametrize("size", [160, 16])
@pytest.mark.parametrize("mode", [MODE_DFE, MODE_MLSE])
def test_word_equals_serial(size, mode):
    rng = np.random.default_rng(47 + 2 * (size == 16) + mode)
    for _ in range(300):
        coef = random_set(rng, mode)
        y = random_word(rng, size)
        seed = int(rng.integers(0, 4))
        serial, serial_err = dfe_serial(y, coef, seed)
        word, word_err = dfe_word(y, coef, seed)
        assert serial.tolist() == word.tolist()
        assert serial_err.tolist() == word_err.tolist()
