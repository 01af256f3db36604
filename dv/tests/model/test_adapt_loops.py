# =============================================================================
# test_adapt_loops.py : adaptation loop model against the MMSE margin
# =============================================================================

from dataclasses import replace

import numpy as np
import pytest

from nt_adapt_loops import (A, GROUPS, H1, H2, LEVEL, N_COEF, N_SYM, N_TAPS,
                            RESET_FROZEN, TAP_TOLERANCE, TERM_DELAY,
                            VISIT_DELAY, Loops,
                            LoopSet, apply_group,
                            detect, feedback_tables, fir_channel, frozen_of,
                            gear_dead_zone, gear_window, level_unit,
                            mmse_reference, mse_limit, post_cursor, run)
from nt_ref import (LAT_DFE_ERR, LAT_FFE, LAT_RXFE, MODE_DFE, MODE_MLSE,
                    RESET_SET, CoefSet, dfe_serial)
from nt_ref_closed import H2 as CLOSED_H2
from nt_ref_closed import Adaptation, Registers
from nt_ref_seq import SeqControls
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


@pytest.mark.parametrize("mode_mlse, main_pos, seed, h2_free", [
    (False, 0, 81, False), (False, 3, 82, False), (False, 7, 83, False),
    (True, 0, 84, False), (True, 3, 85, False),
    (False, 0, 81, True), (False, 3, 82, True), (False, 7, 83, True),
    (True, 0, 84, True), (True, 3, 85, True)])
def test_converges_within_margin(mode_mlse, main_pos, seed, h2_free):
    """h2 free as it resets and as test_adapt runs, and frozen.

    Manual adaptation runs stage 2 with the link down, so the DFE span rule
    acts only through the transfer. It fixes no split on this channel, whose
    largest tap is c(m), so only the MSE and the taps against the FFE's own
    post-cursor are judged.
    """
    rng = np.random.default_rng(seed)
    start = random_start(rng, main_pos)
    symbols = rng.integers(0, 4, CYCLES * N_SYM)
    samples = fir_channel(symbols, FIR, SIGMA, rng).reshape(CYCLES, N_SYM)
    live, mse = run(samples, start, mode_mlse, main_pos, window=16,
                    dead_zone=8, frozen=() if h2_free else (H2,))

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


@pytest.mark.parametrize("link_up", [False, True])
def test_tracking_gear_within_margin(link_up):
    """A longer window and a finer dead zone after acquisition. With the
    link up, as in the tracking state of the sequencer, the DFE span rule
    keeps DEAD_ZONE and adds the pair and reversal parts."""
    rng = np.random.default_rng(87)
    main_pos = 3
    start = random_start(rng, main_pos)
    symbols = rng.integers(0, 4, CYCLES * N_SYM)
    samples = fir_channel(symbols, FIR, SIGMA, rng).reshape(CYCLES, N_SYM)
    window = 1 << (gear_window(0, 2) + 4)
    live, mse = run(samples, start, False, main_pos, window=16, dead_zone=8,
                    track=(CYCLES // 2, window, gear_dead_zone(8, 1)),
                    stage=1, link_up=link_up)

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
    visits have stepped h2 to zero, one LSB per window while T = c(6) is
    frozen. With T free its sum is due on every window, and h2 waits on
    every other one."""
    samples = np.zeros((RESTART_CYCLES, N_SYM), dtype=np.int64)
    start = LoopSet(taps=np.full(N_TAPS, -512, dtype=np.int64), h1=0, a=0,
                    level=np.array([-504, -168, 400, 504], dtype=np.int64))
    committed = start.copy()
    committed.h2 = -3
    trail = []
    for count in range(40, RESTART_CYCLES, 10):
        live, _ = run(samples[:count], start, False, 3, window=16,
                      dead_zone=8, frozen=(H1, LEVEL + 1, 6),
                      commit=(5, committed, True))
        trail.append((live.h2, live.mode_mlse))
    # zero input pulls h2 down, so every step up is the drain
    assert trail[0] == (-3, False)
    assert [step for step in trail if step[1]][0] == (0, True)
    assert sorted({value for value, mode in trail if not mode}) == [-3, -2, -1]

    # the taps step and restart every window, so the switch comes with the
    # sixth close
    closes = []
    loops = Loops(start, False, 3, 16, 8, frozen=(H1, LEVEL + 1),
                  commit=(5, committed, True), closes=closes)
    levels = []
    for word in samples:
        live = loops.begin()
        levels.append(live.h2)
        loops.step(word)
    assert live.h2 == 0 and live.mode_mlse and loops.drain_waits == 3
    assert len(closes) == 6
    changes = [cycle for cycle in range(6, len(levels))
               if levels[cycle] != levels[cycle - 1]]
    assert changes == [close + VISIT_DELAY + GROUPS - 1
                       for close in closes[1::2]]

    frozen, _ = run(samples, start, False, 3, window=16, dead_zone=8,
                    frozen=(H1, LEVEL + 1, 6, H2),
                    commit=(5, committed, True))
    assert frozen.h2 == -3 and not frozen.mode_mlse


def test_drain_step_against_t():
    """h2 steps toward zero unless T = c(m + 3) is allowed and its sum is
    beyond the bound of the gear, 128 here. h2's own sum plays no part."""
    for main_pos in (0, 3, 7):
        transfer = main_pos + 3
        for h2, toward in ((2, -1), (-2, 1)):
            for total, wanted in ((0, toward), (128, toward),
                                  (-128, toward), (129, 0), (-129, 0)):
                loops = Loops(span_start(main_pos, h2=h2), False, main_pos,
                              16, 8, frozen=())
                loops.switching = True
                sums = np.zeros(N_COEF, dtype=np.int64)
                sums[transfer], sums[H2] = total, -toward * 1000
                steps = loops.decide(sums, 16, 8, True)
                assert steps[H2] == wanted, (main_pos, h2, total)
            loops = Loops(span_start(main_pos, h2=h2), False, main_pos, 16,
                          8, frozen=(transfer,))
            loops.switching = True
            sums = np.zeros(N_COEF, dtype=np.int64)
            sums[transfer] = 1000
            assert loops.decide(sums, 16, 8, True)[H2] == toward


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
    options = {"frozen": (H1, LEVEL + 1, 6), "commit": (5, committed, True)}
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


# =============================================================================
# DFE span
# =============================================================================
# A constant input of 64 with c(m) = 150 gives y = 300 and decision 2 in every
# symbol. With the levels and a frozen, e(n) stays positive until h1 + h2
# reaches 132, so every free FFE tap is due down and h1 and h2 are due up in
# every window.
SPAN_LEVELS = np.array([-504, -168, 168, 504], dtype=np.int64)
SPAN_CYCLES = 400


def span_start(main_pos, h2=0):
    taps = np.zeros(N_TAPS, dtype=np.int64)
    taps[main_pos] = 150
    return LoopSet(taps=taps, level=SPAN_LEVELS.copy(), h2=h2)


def span_frozen(free_taps, frozen=()):
    taps = tuple(k for k in range(N_TAPS) if k not in free_taps)
    return taps + (A,) + tuple(LEVEL + q for q in range(4)) + tuple(frozen)


def span_run(main_pos, free_taps, frozen=(), mode_mlse=False, stage=2,
             link_up=True, cycles=SPAN_CYCLES):
    samples = np.full((cycles, N_SYM), 64, dtype=np.int64)
    live, _ = run(samples, span_start(main_pos), mode_mlse, main_pos,
                  window=16, dead_zone=8, stage=stage, link_up=link_up,
                  frozen=span_frozen(free_taps, frozen))
    return live


@pytest.mark.parametrize("main_pos", [0, 3, 7])
def test_span_pair_in_tracking(main_pos):
    """With the link up c(m + 2) and c(m + 3) hold against h1 and h2 due
    up, while c(m + 1) and c(m + 4) fall. T = c(m + 3) is zero, and its
    sum of 160 a word passes 4D."""
    free = [main_pos + j for j in (1, 2, 3, 4)]
    live = span_run(main_pos, free)
    assert live.taps[main_pos + 2] == 0 and live.taps[main_pos + 3] == 0
    assert live.taps[main_pos + 1] <= -5 and live.taps[main_pos + 4] <= -5
    assert live.h1 >= 5 and live.h2 >= 5


@pytest.mark.parametrize("stage", [1, 2])
def test_span_no_pair_with_the_link_down(stage):
    """In stage 1 and in manual adaptation the span taps fall with the
    others. T leaves zero beyond 4D and is then pulled away from zero
    beyond 4D."""
    live = span_run(3, [4, 5, 6, 7], stage=stage, link_up=False)
    assert live.taps[7] <= -5 and (live.taps[4:8] == live.taps[7]).all()
    assert span_run(3, [4, 5, 6, 7], stage=1).taps.tolist() == \
        live.taps.tolist()


def test_span_frozen_partner_holds_no_tap():
    live = span_run(3, [4, 5, 6, 7], frozen=(H1,))
    assert live.h1 == 0 and live.taps[5] < 0 and live.taps[6] == 0
    live = span_run(3, [4, 5, 6, 7], frozen=(H2,))
    assert live.h2 == 0 and live.taps[6] < 0 and live.taps[5] == 0
    live = span_run(3, [4, 5, 6, 7], frozen=(H1, H2))
    assert live.taps[7] < 0 and (live.taps[4:8] == live.taps[7]).all()


def test_span_rule_off_in_mlse_mode():
    live = span_run(3, [4, 5, 6, 7], mode_mlse=True)
    assert live.taps[7] < 0 and (live.taps[4:8] == live.taps[7]).all()


def transfer_steps(transfer, totals, link_up, frozen=()):
    """Requests of T = c(6) at m = 3 for each sum, with D = 128 either way."""
    start = span_start(3)
    start.taps[6] = transfer
    steps = []
    for total in totals:
        loops = Loops(start, False, 3, 16, 8, frozen=frozen, link_up=link_up)
        sums = np.zeros(N_COEF, dtype=np.int64)
        sums[6] = total
        steps.append(int(loops.decide(sums, 16, 8, link_up)[6]))
    return steps


@pytest.mark.parametrize("link_up", [False, True])
def test_span_transfer_zero_beyond_four_times_the_bound(link_up):
    """T = 0 steps only for |A| > 4D = 512, T = 5 toward zero down to
    A' = -2D, held to -4D and outward below."""
    totals = (129, -129, 512, -512, 513, -513)
    assert transfer_steps(0, totals, link_up) == [0, 0, 0, 0, 1, -1]
    totals = (0, 256, 257, 512, 513)
    assert transfer_steps(5, totals, link_up) == [-1, -1, 0, 0, 1]
    assert transfer_steps(-5, [-total for total in totals],
                          link_up) == [1, 1, 0, 0, -1]


def test_span_transfer_off_with_h2_frozen():
    """T steps by its own sum against D = 128."""
    totals = (0, 128, 129, -129, 513)
    assert transfer_steps(0, totals, True, (H2,)) == [0, 0, 1, -1, 1]
    assert transfer_steps(5, totals, False, (H2,)) == [0, 0, 1, -1, 1]


def test_span_directions_cleared_when_the_link_falls():
    """Recorded at a close with the link up, kept over the cycles after it,
    and cleared by the first cycle with the link down."""
    loops = Loops(span_start(3), False, 3, 16, 8, link_up=True,
                  frozen=span_frozen([4, 5, 6, 7]))
    word = np.full(N_SYM, 64, dtype=np.int64)
    while not loops.directions:
        loops.step(word)
    recorded = dict(loops.directions)
    loops.step(word)
    assert loops.directions == recorded
    loops.link_up = False
    loops.begin()
    assert loops.directions == {}


def drain_trail(free_taps):
    """h2 and c(4) to c(7) in every cycle of a pending switch of h2 = 4."""
    committed = span_start(3, h2=4)
    loops = Loops(span_start(3), False, 3, 16, 8, link_up=True,
                  frozen=span_frozen(free_taps),
                  commit=(5, committed, True))
    seen = []
    for _ in range(SPAN_CYCLES):
        live = loops.begin()
        if loops.switching:
            seen.append((live.h2, live.taps[4:8].tolist()))
            assert loops.directions == {}
        loops.step(np.full(N_SYM, 64, dtype=np.int64))
    return seen, live, loops.drain_waits


def test_span_rule_off_while_h2_drains():
    """A set committed in MLSE mode with h2 = 4 and T = c(6) frozen drains
    h2 in DFE mode, and with the link up its span tap c(5) steps with c(4)
    and c(7) on every window of the drain."""
    seen, live, waits = drain_trail([4, 5, 7])
    assert seen[-1][0] == 1 and live.mode_mlse and waits == 0
    assert all(taps[2] == 0 and len({taps[0], taps[1], taps[3]}) == 1
               for _, taps in seen)

    # the taps of the fourth window land before its h2 step ends the drain
    assert seen[-1][1] == [-4, -4, 0, -4]


def test_drain_waits_on_a_due_t():
    """With T = c(6) free its sum is due down on every window, so h2 waits
    on every other window, and the span taps fall together on each of the
    eight windows of the drain."""
    seen, live, waits = drain_trail([4, 5, 6, 7])
    held = [h2 for h2, _ in seen]
    assert [held.count(h2) > 0 for h2 in (4, 3, 2, 1)] == [True] * 4
    assert held[-1] == 1 and live.mode_mlse and waits == 4
    assert all(len(set(taps)) == 1 for _, taps in seen)
    assert seen[-1][1] == [-8] * 4
    assert [taps[0] for h2, taps in seen if h2 == 1][0] == -6


def test_drain_never_waits_twice_in_a_row():
    """A wait sets the flag and the next visit steps h2 whatever T's sum. A
    visit that steps clears it, so a due T holds h2 again at the visit after
    a step."""
    loops = Loops(span_start(3, h2=5), False, 3, 16, 8, frozen=())
    loops.switching = True
    seen = []
    for total in (1000, 1000, 1000, 0, 1000, -1000, 0, 0, -1000):
        sums = np.zeros(N_COEF, dtype=np.int64)
        sums[6] = total
        seen.append((int(loops.decide(sums, 16, 8, True)[H2]),
                     loops.drain_wait))
    assert seen == [(0, True), (-1, False), (0, True), (-1, False),
                    (0, True), (-1, False), (-1, False), (-1, False),
                    (0, True)]
    assert loops.drain_waits == 4


def test_drain_wait_cleared_by_the_load_and_the_end():
    """The commit that enters the switch clears a set flag, and so does the
    step that ends it."""
    committed = span_start(3, h2=1)
    loops = Loops(span_start(3), False, 3, 16, 8, frozen=(),
                  commit=(5, committed, True))
    for _ in range(5):
        loops.step(np.zeros(N_SYM, dtype=np.int64))
    loops.drain_wait = True
    loops.begin()
    assert loops.switching and not loops.drain_wait

    steps = np.zeros(N_COEF, dtype=np.int64)
    steps[H2] = -1
    loops.step(np.zeros(N_SYM, dtype=np.int64))
    loops.pending.append((loops.cycle, GROUPS - 1, steps))
    loops.drain_wait = True
    live = loops.begin()
    assert live.h2 == 0 and live.mode_mlse
    assert not loops.switching and not loops.drain_wait


def test_span_dead_zone_in_tracking():
    """With the rule active and the link up the bound is span_zone times
    the window. With the link down and in MLSE mode it is the dead zone of
    the gear."""
    sums = np.zeros(N_COEF, dtype=np.int64)
    sums[8], sums[9] = 16 * 8, 16 * 8 + 1
    for mode_mlse, link_up, wanted in ((False, True, [0, 1]),
                                       (False, False, [1, 1]),
                                       (True, True, [1, 1])):
        loops = Loops(span_start(3), mode_mlse, 3, 16, 4, span_zone=8,
                      link_up=link_up)
        assert loops.decide(sums, 16, 4, link_up)[8:10].tolist() == wanted


@pytest.mark.parametrize("main_pos", [21, 22, 23])
def test_span_ends_at_the_last_tap(main_pos):
    """c(m - 1) steps, c(m + 2) up to c(23) holds, and no index past c(23)
    stands for a span tap or T. MAIN_POS holds 0 to 7, so only the model
    meets these positions."""
    span = [k for k in (main_pos + 1, main_pos + 2) if k < N_TAPS]
    live = span_run(main_pos, [main_pos - 1] + span)
    assert live.taps[main_pos - 1] <= -5 and live.h1 >= 5 and live.h2 >= 5
    if main_pos + 2 < N_TAPS:
        assert live.taps[main_pos + 2] == 0

    # h1, a and h2 due up and every tap due down: an alias of h1 or a as a
    # span tap would be held by h2
    loops = Loops(span_start(main_pos), False, main_pos, 16, 8, frozen=())
    sums = np.full(N_COEF, -200, dtype=np.int64)
    sums[H1], sums[H2], sums[A] = 200, 200, 200
    wanted = np.where(sums > 128, 1, -1)
    wanted[main_pos] = 0
    if main_pos + 2 < N_TAPS:
        wanted[main_pos + 2] = 0
    assert loops.decide(sums, 16, 8, True).tolist() == wanted.tolist()


def closed_steps(adapt, sums, live, config, controls):
    """Steps of one round of the closed lane's visits, in loop indices."""
    closed_sums = np.zeros(N_COEF + 1, dtype=np.int64)
    closed_sums[:N_TAPS + 6] = sums[:N_TAPS + 6]
    closed_sums[CLOSED_H2] = sums[H2]
    steps = np.zeros(N_COEF, dtype=np.int64)
    for group in range(8):
        up, down, _ = adapt.decide(group, closed_sums, live, config,
                                   controls)
        for index in up | down:
            if index == CLOSED_H2:
                steps[H2] = 1 if index in up else -1
            elif index < N_TAPS + 6:
                steps[index] = 1 if index in up else -1
    return steps


@pytest.mark.parametrize("seed", range(8))
def test_span_rule_matches_the_closed_lane(seed):
    """Random sums, T, main positions, freeze bits, stages, links and modes
    over runs of windows: the steps of a loop-model window equal those of
    the closed lane's visits, and both record the same directions. TRK_DZ
    is 1, so the dead zone of stage 2 depends on the link."""
    rng = np.random.default_rng(900 + seed)
    window, zone = 16, 8
    bound = window * zone
    config = replace(Registers().config, adapt_win=0, dead_zone=zone,
                     trk_win=0, trk_dz=1, main_en=0, freeze_taps=0,
                     freeze_a=0, freeze_levels=0)
    for _ in range(12):
        main_pos = int(rng.integers(0, 8))
        mode_mlse = bool(rng.integers(0, 4) == 0)
        switching = not mode_mlse and bool(rng.integers(0, 4) == 0)
        freeze_h1, freeze_h2 = (int(bit) for bit in rng.integers(0, 2, 2)
                                * (rng.integers(0, 3, 2) == 0))
        start = span_start(main_pos)
        start.taps[main_pos + 3] = int(rng.integers(-3, 4))
        loops = Loops(start, mode_mlse, main_pos, window, zone,
                      frozen=((H1,) if freeze_h1 else ())
                      + ((H2,) if freeze_h2 else ()))
        loops.switching = switching
        adapt = Adaptation()
        adapt.switching = switching
        closed = replace(config, freeze_h1=freeze_h1, freeze_h2=freeze_h2)
        for cycle in range(8):
            stage = 1 if rng.integers(0, 4) == 0 else 2
            link_up = stage == 2 and bool(rng.integers(0, 2))
            controls = SeqControls(adapt_en=1, stage=stage,
                                   link_up=int(link_up))
            live = replace(CoefSet(), mode=MODE_MLSE if mode_mlse
                           else MODE_DFE, main_pos=main_pos,
                           ffe=tuple(int(tap) for tap in loops.live.taps),
                           h2=3 if switching else 0)
            adapt.live = live
            adapt.step(cycle, closed, controls, None, None, None, None, 0, 0)
            sums = rng.integers(-5 * bound, 5 * bound + 1, N_COEF)
            loops.live.h2 = live.h2
            steps = loops.decide(sums, window, zone >> (stage - 1),
                                 link_up)
            wanted = closed_steps(adapt, sums, live, closed, controls)
            assert steps.tolist() == wanted.tolist(), (main_pos, stage,
                                                       link_up)
            directions = {CLOSED_H2 if index == H2 else index: value
                          for index, value in loops.directions.items()}
            assert directions == adapt.directions
            assert loops.drain_wait == adapt.drain_wait
            apply_group_all(loops.live, steps)


def apply_group_all(live, steps):
    for group in range(GROUPS):
        apply_group(live, group, steps)
