# =============================================================================
# test_ref_cdr.py : clock recovery model checks
# =============================================================================

import numpy as np

from nt_ref_cdr import (INTEG_MAX, INTEG_MIN, STEP, CdrOpenLoop, LockDetector,
                        LoopFilter, word_vote)


def sign_e(value):
    return 1 if value >= 0 else -1


def sign_d(value):
    return 1 if value >= 2 else -1


def test_vote_matches_symbol_formula():
    rng = np.random.default_rng(71)
    carry = (0, 0)
    previous_e, previous_d = 0, 0
    for _ in range(30):
        errors = rng.integers(-40, 40, 160)
        decisions = rng.integers(0, 4, 160)
        vote, carry = word_vote(errors, decisions, carry)
        total = 0
        for e, d in zip(errors.tolist(), decisions.tolist()):
            v = sign_e(e) * sign_d(previous_d) - sign_e(previous_e) * sign_d(d)
            assert v in (-2, 0, 2)
            total += v // 2
            previous_e, previous_d = e, d
        assert vote == min(max(total, -128), 127)


def test_vote_saturates():
    # sgn(e(n)) = sgn(d(n-1)) and sgn(d(n)) = -sgn(d(n-2)) vote +1 each
    errors = np.tile([-5, 5, 5, -5], 40)
    decisions = np.tile([3, 3, 0, 0], 40)
    vote, _ = word_vote(errors, decisions)
    assert vote == 127
    vote, _ = word_vote(-errors - 1, decisions)
    assert vote == -128


def test_code_moves_one_step_at_most():
    rng = np.random.default_rng(72)
    loop = LoopFilter()
    code = loop.code
    for _ in range(5000):
        vote = int(rng.integers(-128, 128))
        kp = int(rng.integers(0, 32))
        ki = int(rng.integers(0, 32))
        new = loop.update(vote, kp, ki)
        assert (new - code) % 128 in (0, 1, 127)
        assert INTEG_MIN <= loop.integ <= INTEG_MAX
        code = new


def test_integrator_hold_in_clamp():
    loop = LoopFilter()
    loop.integ = STEP
    before = loop.integ
    loop.update(10, 20, 10)           # inc > one step and dI > 0: hold
    assert loop.integ == before
    assert loop.phase == STEP
    loop.update(-1, 0, 10)            # dI < 0 while clamped high: applied
    assert loop.integ == before - 1024
    loop = LoopFilter()
    loop.integ = -2 * STEP
    loop.update(-1, 0, 3)             # inc < -one step and dI < 0: hold
    assert loop.integ == -2 * STEP
    assert loop.phase == (1 << 31) - STEP


def test_small_increments_accumulate():
    loop = LoopFilter()
    for _ in range(1 << 12):
        loop.update(1, 12, 0)
    # P alone adds 2^12 a cycle, I adds 1 a cycle
    total = (1 << 12) * (1 << 12) + sum(range(1 << 12))
    assert loop.phase == total % (1 << 31)
    assert loop.integ == 1 << 12


def test_open_loop_latency():
    cdr = CdrOpenLoop()
    errors = np.tile([-5, 5, 5, -5], 40)
    decisions = np.tile([3, 3, 0, 0], 40)
    codes = [cdr.step(errors, decisions, kp=23, ki=0) for _ in range(6)]
    assert codes == [0, 0, 0, 1, 2, 3]


def test_lock_after_two_good_windows():
    detector = LockDetector(win=0)
    for _ in range(16):
        detector.update(0, 0, 0)
    assert not detector.locked
    for _ in range(16):
        detector.update(0, 0, 0)
    assert detector.locked
    lost = False
    for _ in range(16):
        lost |= detector.update(127, 0, 0)
    assert lost and not detector.locked


def test_lock_movement_spans_the_window():
    # I_start before the first update, I_end after the last
    detector = LockDetector(win=0, mov_lock=1, mov_unlock=2)
    integ = 0
    for _ in range(32):
        detector.update(0, integ, integ + 200)
        integ += 200
    assert detector.locked

    # 16 x 800 moves 3 units of 2^12, 15 x 800 only 2
    lost = False
    for _ in range(16):
        lost |= detector.update(0, integ, integ + 800)
        integ += 800
    assert lost and not detector.locked

    detector.disable()
    assert not detector.locked and detector.count == 0
