# =============================================================================
# test_adapt_loops.py : adaptation loop model against the MMSE margin
# =============================================================================

import numpy as np
import pytest

from nt_adapt_loops import (N_SYM, N_TAPS, TAP_TOLERANCE, LoopSet, fir_channel,
                            gear_dead_zone, gear_window, level_unit,
                            mmse_reference, mse_limit, post_cursor, run)

FIR = (-1, 14, 3, 1)
SIGMA = 2.0
MAIN_GAIN = 160
CYCLES = 3000
TAIL = 768                  # three 256-cycle MSE windows


def random_start(rng, main_pos):
    taps = rng.integers(-8, 9, N_TAPS)
    taps[main_pos] = MAIN_GAIN
    outer = int(rng.integers(360, 461))
    inner = int(round(outer / 3))
    return LoopSet(taps=taps.astype(np.int64), h1=int(rng.integers(0, 33)),
                   a=int(rng.integers(0, 65)),
                   level=np.array([-outer, -inner, inner, outer], dtype=np.int64))


@pytest.mark.parametrize("mode_mlse, main_pos, seed",
                         [(False, 0, 81), (False, 3, 82), (False, 7, 83),
                          (True, 0, 84), (True, 3, 85)])
def test_converges_within_margin(mode_mlse, main_pos, seed):
    rng = np.random.default_rng(seed)
    start = random_start(rng, main_pos)
    symbols = rng.integers(0, 4, CYCLES * N_SYM)
    samples = fir_channel(symbols, FIR, SIGMA, rng).reshape(CYCLES, N_SYM)
    live, mse = run(samples, start, mode_mlse, main_pos, window=16,
                    dead_zone=8)

    response = np.array(FIR, dtype=float) * 2.0
    unit = level_unit(live)
    limit = mse_limit(mmse_reference(response, SIGMA, main_pos), unit,
                      response, SIGMA)
    assert mse[-TAIL:].mean() <= limit

    # the tap in force and the other tap follow the FFE's own post-cursor
    post = post_cursor(live.taps, response, main_pos) / unit
    assert abs(live.h1 / unit - post) <= TAP_TOLERANCE
    assert abs(live.a / 256 - post) <= TAP_TOLERANCE


def test_main_en_holds_outer_level():
    """With MAIN_EN the outer level holds the gain and c(m) adapts to it."""
    rng = np.random.default_rng(86)
    main_pos = 3
    start = random_start(rng, main_pos)
    start.taps[main_pos] = MAIN_GAIN - 16
    symbols = rng.integers(0, 4, CYCLES * N_SYM)
    samples = fir_channel(symbols, FIR, SIGMA, rng).reshape(CYCLES, N_SYM)
    live, mse = run(samples, start, False, main_pos, window=16, dead_zone=8,
                    main_en=True)

    assert live.level[3] == start.level[3]
    assert live.taps[main_pos] != start.taps[main_pos]
    response = np.array(FIR, dtype=float) * 2.0
    limit = mse_limit(mmse_reference(response, SIGMA, main_pos),
                      level_unit(live), response, SIGMA)
    assert mse[-TAIL:].mean() <= limit


def test_tracking_gear_within_margin():
    """A longer window and a finer dead zone after acquisition."""
    rng = np.random.default_rng(87)
    main_pos = 3
    start = random_start(rng, main_pos)
    symbols = rng.integers(0, 4, CYCLES * N_SYM)
    samples = fir_channel(symbols, FIR, SIGMA, rng).reshape(CYCLES, N_SYM)
    window = 1 << (gear_window(0, 2) + 4)
    live, mse = run(samples, start, False, main_pos, window=16, dead_zone=8,
                    track=(CYCLES // 2, window, gear_dead_zone(8, 1)))

    response = np.array(FIR, dtype=float) * 2.0
    unit = level_unit(live)
    limit = mse_limit(mmse_reference(response, SIGMA, main_pos), unit,
                      response, SIGMA)
    assert mse[-TAIL:].mean() <= limit
    post = post_cursor(live.taps, response, main_pos) / unit
    assert abs(live.h1 / unit - post) <= TAP_TOLERANCE
