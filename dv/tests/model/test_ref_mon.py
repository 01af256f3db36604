# =============================================================================
# test_ref_mon.py : monitor and bank model checks
# =============================================================================

from dataclasses import replace
from itertools import groupby

import numpy as np

from nt_ref import MODE_DFE, MODE_MLSE, CoefSet
from nt_ref_mon import (RESET_FREEZE, BankState, BurstHistogram, EyeScanner,
                        MseEstimator, bank_cycle, burst_class, eye_bins,
                        fixed_log, restore_merge, snr_estimate)
from nt_regmap import CONTROL_RESET, RegMap


def test_eye_bin_edges():
    y = np.array([-512, -497, -496, -1, 0, 15, 16, 496, 511])
    assert eye_bins(y).tolist() == [0, 0, 1, 31, 32, 32, 33, 63, 63]
    everything = np.arange(-512, 512)
    assert np.array_equal(eye_bins(everything), everything // 16 + 32)


def test_eye_windows_and_restarts():
    rng = np.random.default_rng(81)
    scanner = EyeScanner()
    words = {cycle: rng.integers(-512, 512, 160) for cycle in range(200)}
    for cycle in range(40):
        scanner.step(cycle, True, False, 0, words[cycle])
    # windows of 16 cycles on bins 0 and 1, the third still open
    assert [store[1] for store in scanner.stores] == [0, 1]
    assert scanner.stores[0][0] == 15 + 3
    expected = sum(int(np.count_nonzero(eye_bins(words[c]) == 1))
                   for c in range(16, 32))
    assert scanner.stores[1][2] == expected
    # enable low restarts at bin 0 and keeps the table
    scanner.step(40, False, False, 0, words[40])
    scanner.step(41, True, False, 1, words[41])
    assert scanner.bin == 0 and scanner.length == 32
    assert scanner.table_at(100)[1] == expected
    # a clear drops a window not yet stored
    for cycle in range(42, 73):
        scanner.step(cycle, True, False, 3, words[cycle])
    assert scanner.stores[-1][3] == 72
    scanner.step(74, True, True, 0, words[74])
    assert scanner.table_at(74)[0] == scanner.stores[0][2]
    assert all(value == 0 for value in scanner.table_at(75))
    assert all(value == 0 for value in scanner.table_at(120))


def independent_bursts(stream):
    """Lengths of the closed runs of a concatenated symbol stream."""
    lengths = [len(list(group)) for error, group in groupby(stream) if error]
    if stream and stream[-1]:
        lengths = lengths[:-1]
    return lengths


def test_bursts_across_words():
    rng = np.random.default_rng(82)
    histogram = BurstHistogram()
    stream = []
    found = []
    for _ in range(300):
        kind = rng.integers(0, 4)
        if kind == 0:
            errors = None
            stream += [False] * 160
        else:
            errors = rng.random(160) < [0, 0.02, 0.6, 0.97][kind]
            stream += errors.tolist()
        found += histogram.word(errors)
    assert sorted(found) == sorted(independent_bursts(stream))
    assert burst_class(1) == 0 and burst_class(15) == 14
    assert burst_class(16) == 15 and burst_class(400) == 15


def test_fixed_log_and_snr():
    rng = np.random.default_rng(83)
    for value in [1, 2, 3, 127, 128, 129, 255, 65025, 2 ** 20]:
        assert abs(fixed_log(value) - 256 * np.log2(value)) <= 1.51
    assert fixed_log(0) == 0
    assert snr_estimate((-512,) * 4, 1) == 867
    assert snr_estimate((100, 200, 300, 400), 0) == 65535
    assert snr_estimate((1, 1, 1, 1), 65025) == 0
    for _ in range(2000):
        levels = rng.integers(-512, 512, 4)
        mse = int(rng.integers(1, 65026))
        power = int(np.sum(levels.astype(np.int64) ** 2))
        exact = 160 * np.log10(power / (4 * mse)) if power else -1
        got = snr_estimate(levels, mse)
        if exact > 2:
            assert abs(got - exact) < 1.3
        elif exact < -2:
            assert got == 0


def test_mse_windows():
    rng = np.random.default_rng(84)
    estimator = MseEstimator()
    errors = {c: rng.integers(-400, 400, 160) for c in range(100)}
    estimator.step(0, False, None, 0)
    for cycle in range(1, 40):
        estimator.step(cycle, cycle != 5, errors[cycle], 0)
    first = sum(int(np.sum(np.minimum(np.abs(errors[c][:128]), 255) ** 2))
                for c in range(1, 17) if c != 5)
    assert estimator.results[0] == (16 + 5, first >> 11, 4, 16)
    assert len(estimator.results) == 2
    assert estimator.mse_at(20) == 0 and estimator.mse_at(21) == first >> 11


def test_bank_meetings():
    base = CoefSet()
    adapted = CoefSet(h1=40, level=(-500, -170, 170, 500), vga=30)
    shadow = CoefSet(h1=-7, a=20, vga=12, ctle=3)
    state = BankState(base, adapted, base, base)

    # capture and promote in one cycle promote the old (invalid) candidate
    state, _ = bank_cycle(state, capture=True, promote=True)
    assert state.lastgood == base and state.candidate == adapted
    state, _ = bank_cycle(state, promote=True)
    assert state.lastgood == adapted

    # restore and commit: restore applied, commit next cycle
    state, applied = bank_cycle(state, commit=shadow, restore=True)
    assert applied["held"] and state.live.h1 == adapted.h1
    assert state.committed == base
    state, applied = bank_cycle(state)
    assert applied["commit"] and state.live == shadow
    assert state.lastgood == shadow and state.committed == shadow

    # fallback with a step, a capture and a commit
    state = BankState(shadow, adapted, adapted, adapted, True)
    state, applied = bank_cycle(state, commit=base, fallback=True,
                                capture=True, step=adapted)
    assert state.live == shadow and state.lastgood == shadow
    assert not state.candidate_valid and applied["held"]
    assert not applied["step"]

    # commit wins over a promote
    state = BankState(base, adapted, adapted, base, True)
    state, _ = bank_cycle(state, commit=shadow, promote=True)
    assert state.lastgood == shadow and not state.candidate_valid


def test_restore_h2_by_freeze_bit():
    committed = CoefSet(h1=30, h2=-60, level=(-470, -150, 150, 470))
    lastgood = CoefSet(h1=44, h2=12, level=(-480, -160, 160, 480))
    state = BankState(committed, lastgood, lastgood, lastgood)
    free, _ = bank_cycle(state, restore=True, freeze={"H1": 1})
    assert free.live.h2 == 12 and free.live.h1 == 30
    frozen, _ = bank_cycle(state, restore=True, freeze={"H2": 1})
    assert frozen.live.h2 == -60 and frozen.live.h1 == 44
    assert frozen.live.level == lastgood.level
    assert restore_merge(committed, lastgood, 0, {"H2": 1}) == frozen.live

    # the readback words carry h2 in DFE bits 25:16
    word = frozen.live.bank_words()[24]
    assert word == (44 & 0x3FF) | ((-60 & 0x3FF) << 16)
    assert CoefSet.from_bank_words(frozen.live.bank_words()) == frozen.live


def test_restore_default_freeze_is_the_reset_value():
    """A restore without a freeze word takes the reset value of ADAPT_FREEZE:
    h2 from the committed bank where H2 resets set, from last-good where it
    resets clear, and the rest from last-good."""
    h2_frozen = RegMap().get("ADAPT_FREEZE", "H2", CONTROL_RESET["ADAPT_FREEZE"])
    assert RESET_FREEZE["H2"] == h2_frozen
    committed = CoefSet(h1=30, h2=-60, level=(-470, -150, 150, 470))
    lastgood = CoefSet(h1=44, h2=12, level=(-480, -160, 160, 480))
    state = BankState(committed, lastgood, lastgood, lastgood)
    restored, _ = bank_cycle(state, restore=True)
    assert restored.live.h2 == (-60 if h2_frozen else 12) and restored.live.h1 == 44


def test_mlse_set_with_h2_loads_in_dfe_mode():
    base = CoefSet()
    draining = CoefSet(mode=MODE_MLSE, h2=4)
    state = BankState(base, base, base, base)
    state, applied = bank_cycle(state, commit=draining)
    assert applied["commit"] and state.switching
    assert state.live == replace(draining, mode=MODE_DFE)
    assert state.committed == draining and state.lastgood == draining

    # steps toward zero keep DFE mode until h2 reaches it
    state, _ = bank_cycle(state, step=replace(state.live, h2=1))
    assert state.live.mode == MODE_DFE and state.switching
    state, _ = bank_cycle(state, step=replace(state.live, h2=0))
    assert state.live.mode == MODE_MLSE and not state.switching

    # a restore with h2 from last-good enters the switch again
    state, _ = bank_cycle(state, restore=True)
    assert state.live == replace(draining, mode=MODE_DFE) and state.switching
    state, _ = bank_cycle(state, commit=replace(draining, h2=0))
    assert state.live.mode == MODE_MLSE and not state.switching
