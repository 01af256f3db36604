# =============================================================================
# test_ref_mlse.py : sequence detector against serial window searches
# =============================================================================

from fractions import Fraction

import numpy as np
import pytest

from nt_ref import MODE_MLSE, CoefSet
from nt_ref_mlse import MlseDetector
from test_ref_arith import round_away

WORD = 160
BLOCK = 16


def metrics(y, coef):
    """Branch metrics of one symbol, written out from the definition."""
    level = coef.level
    out = np.zeros((4, 4), dtype=np.int64)
    for p in range(4):
        feedback = round_away(Fraction(coef.a * level[p], 256))
        for q in range(4):
            distance = abs(int(y) - (level[q] + feedback))
            out[p, q] = min(((distance + 4) >> 3) ** 2, 255)
    return out


def run_detector(words, coefs):
    detector = MlseDetector()
    decided = []
    for y, coef in zip(words, coefs):
        out = detector.push(y, coef)
        if out is not None:
            decided.append(out)
    return decided


def stream_metrics(words, coefs):
    return [metrics(v, coef) for y, coef in zip(words, coefs) for v in y]


def check_window(bm, start, decisions):
    """The decided block lies on an optimal path of its 48-symbol window."""
    forward = np.zeros(4, dtype=np.int64)
    for n in range(max(start - BLOCK, 0), start):
        forward = (forward[:, None] + bm[n]).min(axis=0)
    backward = np.zeros(4, dtype=np.int64)
    for n in range(start + 2 * BLOCK - 1, start + BLOCK - 1, -1):
        backward = (bm[n] + backward[None, :]).min(axis=1)

    best = forward.copy()
    for n in range(start, start + BLOCK):
        best = (best[:, None] + bm[n]).min(axis=0)
    optimum = int((best + backward).min())

    chosen = []
    for first in range(4):
        cost = int(forward[first])
        previous = first
        for offset, decision in enumerate(decisions):
            cost += int(bm[start + offset][previous, decision])
            previous = decision
        chosen.append(cost + int(backward[decisions[-1]]))
    return min(chosen) == optimum, optimum, min(chosen)


def random_mlse_set(rng):
    outer = int(rng.integers(150, 400))
    inner = int(rng.integers(20, outer))
    levels = [-outer, -inner, inner, outer]
    if rng.integers(0, 4) == 0:
        levels = rng.integers(-512, 512, 4).tolist()
    return CoefSet(mode=MODE_MLSE, a=int(rng.integers(0, 256)),
                   level=tuple(levels))


@pytest.mark.parametrize("seed", [51, 52, 53])
def test_blocks_are_window_optimal(seed):
    rng = np.random.default_rng(seed)
    coefs = [random_mlse_set(rng) for _ in range(5)]
    words = [rng.integers(-512, 512, WORD) for _ in range(5)]
    decided = run_detector(words, coefs)
    bm = stream_metrics(words, coefs)
    for index, decisions in enumerate(decided):
        for block in range(WORD // BLOCK):
            start = index * WORD + block * BLOCK
            ok, optimum, got = check_window(bm, start,
                                            decisions[block * BLOCK:
                                                      (block + 1) * BLOCK])
            assert ok, (index, block, optimum, got)


def test_clean_target_is_recovered():
    rng = np.random.default_rng(54)
    coefs = []
    words = []
    sent = []
    previous = 0
    for _ in range(6):
        coef = CoefSet(mode=MODE_MLSE, a=int(rng.integers(0, 160)),
                       level=(-300, -100, 100, 300))
        symbols = rng.integers(0, 4, WORD)
        y = []
        for s in symbols.tolist():
            y.append(coef.level[s]
                     + round_away(Fraction(coef.a * coef.level[previous], 256))
                     + int(rng.integers(-6, 7)))
            previous = s
        coefs.append(coef)
        words.append(np.array(y))
        sent.append(symbols)
    decided = run_detector(words, coefs)
    assert len(decided) == 5
    for index, decisions in enumerate(decided):
        assert decisions.tolist() == sent[index].tolist()


def test_ties_take_lowest_index():
    coef = CoefSet(mode=MODE_MLSE, a=0, level=(-100, -100, 100, 100))
    # every metric saturates, so every argmin is state 0
    decided = run_detector([np.full(WORD, 511)] * 3, [coef] * 3)
    assert all(d.tolist() == [0] * WORD for d in decided)
    # levels 0 and 1 tie everywhere, as do 2 and 3
    rng = np.random.default_rng(55)
    words = [rng.choice([-100, 100], WORD) for _ in range(3)]
    decided = run_detector(words, [coef] * 3)
    for index, decisions in enumerate(decided):
        assert decisions.tolist() == np.where(words[index] > 0, 2, 0).tolist()


def test_first_word_has_zero_warm_up():
    rng = np.random.default_rng(56)
    coef = random_mlse_set(rng)
    words = [rng.integers(-512, 512, WORD) for _ in range(2)]
    decided = run_detector(words, [coef] * 2)
    bm = stream_metrics(words, [coef] * 2)
    # with no warm-up the window starts from equal metrics at the block
    for block in range(WORD // BLOCK):
        start = block * BLOCK
        ok, _, _ = check_window(bm, start, decided[0][start:start + BLOCK])
        assert ok


def test_straddling_window_uses_both_sets():
    rng = np.random.default_rng(57)
    first = CoefSet(mode=MODE_MLSE, a=0, level=(-300, -100, 100, 300))
    second = CoefSet(mode=MODE_MLSE, a=0, level=(-150, -50, 50, 150))
    symbols = rng.integers(0, 4, 3 * WORD)
    coefs = [first, second, second]
    words = [np.array([coefs[w].level[s] for s in
                       symbols[w * WORD:(w + 1) * WORD].tolist()])
             for w in range(3)]
    decided = run_detector(words, coefs)
    assert decided[0].tolist() == symbols[:WORD].tolist()
    assert decided[1].tolist() == symbols[WORD:2 * WORD].tolist()
    # scoring every word with the first set errs
    wrong = run_detector(words, [first] * 3)
    assert wrong[1].tolist() != symbols[WORD:2 * WORD].tolist()


def test_skipped_words_leave_decisions_alone():
    # words pushed without a decision still give their edge blocks to the
    # words either side, so every decided word matches the full detector
    rng = np.random.default_rng(63)
    words = [rng.integers(-512, 512, WORD) for _ in range(40)]
    coefs = [CoefSet(mode=MODE_MLSE, a=int(rng.integers(0, 256)),
                     level=tuple(sorted(int(v) for v in rng.integers(-400, 400, 4))))
             for _ in range(40)]
    decide = rng.integers(0, 2, 40).astype(bool)
    full = MlseDetector()
    lazy = MlseDetector()
    for y, coef, wanted in zip(words, coefs, decide):
        reference = full.push(y, coef)
        out = lazy.push(y, coef, bool(wanted))
        if reference is None or not wanted:
            assert out is None
        else:
            assert out.tolist() == reference.tolist()
