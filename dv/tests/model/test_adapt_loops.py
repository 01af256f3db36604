# =============================================================================
# test_adapt_loops.py : adaptation loop model against the MMSE margin
# =============================================================================

import numpy as np
import pytest

from nt_adapt_loops import (H1, H2, LEVEL, N_COEF, N_SYM, N_TAPS,
                            RESET_FROZEN, TAP_TOLERANCE, TERM_DELAY, Loops,
                            LoopSet, apply_group,
                            detect, feedback_tables, fir_channel, frozen_of,
                            gear_dead_zone, gear_window, level_unit,
                            mmse_reference, mse_limit, post_cursor, run)
from nt_ref import (LAT_DFE_ERR, LAT_FFE, LAT_RXFE, CoefSet, dfe_serial)
from nt_regmap import CONTROL_RESET, RegMap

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


# Zero input gives y = 0 and one decision in every symbol, so the set of
# coefficients that step is known. A window of 16 words closes first in
# cycle 32, when the term of word 15 is added.
RESTART_CYCLES = 200
FIRST_CLOSE = 32


def restart_closes(start, main_en, frozen=()):
    samples = np.zeros((RESTART_CYCLES, N_SYM), dtype=np.int64)
    closes = []
    live, _ = run(samples, start, False, 3, window=16, dead_zone=8,
                  main_en=main_en, closes=closes, frozen=frozen)
    return live, closes


def test_restart_by_last_moving_group():
    """Taps clamped at -512 and h2 frozen, so only group 6 (h1 and L(1))
    moves."""
    start = LoopSet(taps=np.full(N_TAPS, -512, dtype=np.int64), h1=0, a=0,
                    level=np.array([-504, -168, 400, 504], dtype=np.int64))
    live, closes = restart_closes(start, main_en=False, frozen=(H2,))
    assert (live.taps == start.taps).all() and live.a == 0
    assert live.level[1] > start.level[1] and live.h1 < 0
    assert (live.level[2:] == start.level[2:]).all() and live.h2 == 0

    # C + 19 + g + 2^(E+4) with g = 6
    expected = [FIRST_CLOSE + k * (16 + 19 + 6) for k in range(4)]
    assert closes[:4] == expected


def test_restart_by_h2_in_last_group():
    """As above with h2 free: h2 steps with the last group and restarts."""
    start = LoopSet(taps=np.full(N_TAPS, -512, dtype=np.int64), h1=0, a=0,
                    level=np.array([-504, -168, 400, 504], dtype=np.int64))
    live, closes = restart_closes(start, main_en=False)
    assert (live.level[2:] == start.level[2:]).all()
    assert live.h2 < 0 and live.h1 < 0

    # C + 19 + g + 2^(E+4) with g = 7
    expected = [FIRST_CLOSE + k * (16 + 19 + 7) for k in range(4)]
    assert closes[:4] == expected


def test_term_delay_from_detector_depths():
    assert TERM_DELAY == LAT_RXFE + LAT_FFE + LAT_DFE_ERR + 3 == 17


def test_windows_without_steps_run_on():
    """A dead zone above every sum, so no window restarts."""
    samples = np.zeros((RESTART_CYCLES, N_SYM), dtype=np.int64)
    start = LoopSet(taps=np.zeros(N_TAPS, dtype=np.int64))
    closes = []
    live, _ = run(samples, start, False, 3, window=16, dead_zone=1000,
                  closes=closes)
    assert (live.taps == start.taps).all()
    assert closes[:6] == [FIRST_CLOSE + 16 * k for k in range(6)]


def test_clamped_step_is_no_move():
    steps = np.zeros(N_COEF, dtype=np.int64)
    steps[:4] = (-1, 1, -1, 1)
    steps[N_TAPS:N_TAPS + 4] = (1, -1, 1, -1)
    at_ends = LoopSet(taps=np.tile([-512, 511], N_TAPS // 2), h1=511, a=0,
                      level=np.array([511, -512, 0, 0], dtype=np.int64))
    assert not apply_group(at_ends, 0, steps)
    assert not apply_group(at_ends, 6, steps)
    assert not apply_group(at_ends, 1, steps)

    inside = LoopSet(taps=np.zeros(N_TAPS, dtype=np.int64), h1=0, a=8)
    assert apply_group(inside, 0, steps) and inside.taps[1] == 1
    assert apply_group(inside, 6, steps) and inside.a == 7


def test_h2_clamps_in_last_group():
    steps = np.zeros(N_COEF, dtype=np.int64)
    for value, step in ((511, 1), (-512, -1)):
        steps[H2] = step
        at_end = LoopSet(taps=np.zeros(N_TAPS, dtype=np.int64), h2=value)
        assert not apply_group(at_end, 7, steps) and at_end.h2 == value
        assert not apply_group(at_end, 6, steps)
        inside = LoopSet(taps=np.zeros(N_TAPS, dtype=np.int64),
                         h2=value - step)
        assert apply_group(inside, 7, steps) and inside.h2 == value


def test_frozen_steps_leave_window_running():
    """As above with h1 and L(1) frozen, so group 6 moves nothing either."""
    start = LoopSet(taps=np.full(N_TAPS, -512, dtype=np.int64), h1=0, a=0,
                    level=np.array([-504, -168, 400, 504], dtype=np.int64))
    samples = np.zeros((RESTART_CYCLES, N_SYM), dtype=np.int64)
    closes = []
    live, _ = run(samples, start, False, 3, window=16, dead_zone=8,
                  closes=closes, frozen=(H1, LEVEL + 1, H2))
    assert live.h1 == 0 and live.h2 == 0 and (live.level == start.level).all()
    assert closes[:6] == [FIRST_CLOSE + 16 * k for k in range(6)]


# =============================================================================
# Second DFE tap
# =============================================================================
SYMBOL = (-3, -1, 1, 3)


def serial_decisions(y, level, h1, h2, seed):
    out = []
    last, before = seed
    for sample in y.tolist():
        offset = 2 * (sample - h1 * SYMBOL[last] - h2 * SYMBOL[before])
        decision = sum(offset >= level[k - 1] + level[k] for k in (1, 2, 3))
        out.append(decision)
        last, before = decision, last
    return out


@pytest.mark.parametrize("seed", range(6))
def test_detect_is_the_serial_two_tap_dfe(seed):
    rng = np.random.default_rng(700 + seed)
    y = rng.integers(-512, 512, N_SYM)
    level = np.sort(rng.integers(-512, 512, 4))
    h1, h2 = (int(v) for v in rng.integers(-512, 512, 2))
    if seed == 0:
        h1, h2 = 511, 200
    start = (int(rng.integers(0, 4)), int(rng.integers(0, 4)))
    coef = LoopSet(taps=np.zeros(N_TAPS, dtype=np.int64), h1=h1, h2=h2,
                   level=level)
    taps, _ = feedback_tables(coef, level)
    assert detect(y, level, taps, start).tolist() == \
        serial_decisions(y, level, h1, h2, start)
    if start == (start[0], 0) and h2 == 0:
        reference = CoefSet(h1=h1, level=tuple(int(v) for v in level))
        assert detect(y, level, taps, start).tolist() == \
            dfe_serial(y, reference, start[0])[0].tolist()


# A strong second post-cursor and the FFE frozen at its main tap, so h1 and
# h2 must take the first and second post-cursors of the FFE output alone.
H2_FIR = (-1, 13, 3, 3)
H2_CYCLES = 2500


@pytest.mark.parametrize("mode_mlse", [False, True])
def test_h2_follows_second_post_cursor(mode_mlse):
    rng = np.random.default_rng(91 + mode_mlse)
    main_pos = 2
    taps = np.zeros(N_TAPS, dtype=np.int64)
    taps[main_pos] = MAIN_GAIN
    start = LoopSet(taps=taps, h1=0, a=0,
                    level=np.array([-360, -120, 120, 360], dtype=np.int64))
    symbols = rng.integers(0, 4, H2_CYCLES * N_SYM)
    samples = fir_channel(symbols, H2_FIR, SIGMA, rng).reshape(H2_CYCLES, N_SYM)
    live, _ = run(samples, start, mode_mlse, main_pos, window=16,
                  dead_zone=8, frozen=tuple(range(N_TAPS)))

    # FFE output per level unit at each lag: c(m) 2 FIR / 32
    unit = level_unit(live)
    post1 = MAIN_GAIN * 2 * H2_FIR[2] / 32
    post2 = MAIN_GAIN * 2 * H2_FIR[3] / 32
    assert abs(live.h1 - post1) <= TAP_TOLERANCE * unit
    assert abs(live.h2 - post2) <= TAP_TOLERANCE * unit


def test_mlse_commit_with_h2_drains_first():
    """A set committed in MLSE mode with h2 = -3 runs in DFE mode until its
    visits have stepped h2 to zero, one LSB per window."""
    samples = np.zeros((RESTART_CYCLES, N_SYM), dtype=np.int64)
    start = LoopSet(taps=np.full(N_TAPS, -512, dtype=np.int64), h1=0, a=0,
                    level=np.array([-504, -168, 400, 504], dtype=np.int64))
    committed = start.copy()
    committed.h2 = -3
    trail = []
    for count in range(40, RESTART_CYCLES, 10):
        live, _ = run(samples[:count], start, False, 3, window=16,
                      dead_zone=8, frozen=(H1, LEVEL + 1),
                      commit=(5, committed, True))
        trail.append((live.h2, live.mode_mlse))
    # zero input pulls h2 down, so every step up is the drain
    assert trail[0] == (-3, False)
    assert [step for step in trail if step[1]][0] == (0, True)
    assert sorted({value for value, mode in trail if not mode}) == [-3, -2, -1]

    frozen, _ = run(samples, start, False, 3, window=16, dead_zone=8,
                    frozen=(H1, LEVEL + 1, H2), commit=(5, committed, True))
    assert frozen.h2 == -3 and not frozen.mode_mlse


def test_default_freeze_is_the_reset_value():
    """Without a freeze list the loops hold what ADAPT_FREEZE holds from
    reset, and h2 moves on zero input only where its bit resets clear."""
    reset_word = CONTROL_RESET["ADAPT_FREEZE"]
    h2_frozen = bool(RegMap().get("ADAPT_FREEZE", "H2", reset_word))
    assert RESET_FROZEN == frozen_of(reset_word)
    assert (H2 in RESET_FROZEN) == h2_frozen
    start = LoopSet(taps=np.full(N_TAPS, -512, dtype=np.int64), h1=0, a=0,
                    level=np.array([-504, -168, 400, 504], dtype=np.int64))
    samples = np.zeros((RESTART_CYCLES, N_SYM), dtype=np.int64)
    closes = []
    live, _ = run(samples, start, False, 3, window=16, dead_zone=8,
                  closes=closes)
    given, given_closes = restart_closes(start, main_en=False,
                                         frozen=frozen_of(reset_word))
    assert (live.h2 == 0) == h2_frozen and closes == given_closes
    assert live.h1 == given.h1 and live.h2 == given.h2
    assert (live.level == given.level).all()


def test_loops_give_the_mode_before_the_word():
    """Cycle by cycle, the mode that begin() gives for a cycle is the mode
    of run() over the words up to that cycle."""
    samples = np.zeros((RESTART_CYCLES, N_SYM), dtype=np.int64)
    start = LoopSet(taps=np.full(N_TAPS, -512, dtype=np.int64), h1=0, a=0,
                    level=np.array([-504, -168, 400, 504], dtype=np.int64))
    committed = start.copy()
    committed.h2 = -3
    options = {"frozen": (H1, LEVEL + 1), "commit": (5, committed, True)}
    loops = Loops(start, False, 3, 16, 8, **options)
    modes = []
    for word in samples:
        modes.append(loops.begin().mode_mlse)
        loops.step(word)
    switch = modes.index(True)
    assert not any(modes[:switch]) and all(modes[switch:])
    for count in (switch, switch + 1):
        live, _ = run(samples[:count], start, False, 3, window=16,
                      dead_zone=8, **options)
        assert live.mode_mlse == (count > switch)
