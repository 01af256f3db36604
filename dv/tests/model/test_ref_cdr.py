# =============================================================================
# test_ref_cdr.py : clock recovery model checks
# =============================================================================

import numpy as np

from nt_ref_cdr import (INTEG_MAX, INTEG_MIN, STEP, CdrOpenLoop, LockDetector,
                        LoopFilter, SlipDetector, eye_count, word_vote)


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


def test_eye_share_clears_lock_and_keeps_loop():
    # 32 symbols a cycle over a 16-cycle block, the share in 1/256
    detector = LockDetector(win=0, eye_lock=32, eye_unlock=64)
    for _ in range(32):
        detector.update(0, 0, 0, eye=4)
    assert detector.locked

    # 8 of 32 wide is a share of 64, neither good nor bad
    for _ in range(16):
        assert not detector.update(0, 0, 0, eye=8)
    assert detector.locked

    # 9 of 32 is 72, bad: lock and its pulse go, the loop flag stays
    lost = False
    for _ in range(16):
        lost |= detector.update(0, 0, 0, eye=9)
    assert lost and not detector.locked and detector.loop_locked

    # two open windows bring lock back
    for _ in range(32):
        detector.update(0, 0, 0, eye=0)
    assert detector.locked


def test_eye_block_peak_and_off():
    # one block of 16 in a 64-cycle window is enough to close the eye
    detector = LockDetector(win=2)
    for _ in range(128):
        detector.update(0, 0, 0, eye=1)
    assert detector.locked
    lost = False
    for cycle in range(64):
        lost |= detector.update(0, 0, 0, eye=32 if 16 <= cycle < 32 else 0)
    assert lost and detector.loop_locked and not detector.eye_open

    # with the eye test off a closed eye locks
    detector = LockDetector(win=0, eye_on=False)
    for _ in range(32):
        detector.update(0, 0, 0, eye=32)
    assert detector.locked


def test_eye_count():
    errors = np.zeros(160, dtype=np.int64)
    errors[:4] = [41, -41, 40, -40]
    errors[40] = 2047
    assert eye_count(errors, 40) == 2
    assert eye_count(errors, 0) == 4
    assert eye_count(np.full(160, -2048), 255) == 32


# -----------------------------------------------------------------------------
# Slip detector and integrator range
# -----------------------------------------------------------------------------
def slip_votes(direction, turns, rate=0.5, noise=None):
    """Word votes of a phase slipping `rate` steps a cycle through `turns` UIs.

    The S-curve has a positive lobe from -16 to 0 steps, a negative lobe from
    0 to +20 and a weak region of -10 between them across half a UI.
    """
    votes = []
    theta = -8.0
    for _ in range(int(turns * 64 / rate)):
        wrapped = (theta + 32) % 64 - 32
        if -16 <= wrapped < 0:
            vote = 40
        elif 0 <= wrapped < 20:
            vote = -50
        else:
            vote = -10
        if noise is not None:
            vote += int(noise.integers(-6, 7))
        votes.append(vote)
        theta += direction * rate
    return votes


def test_slip_direction():
    rng = np.random.default_rng(73)
    for direction in (1, -1):
        for rate in (0.1, 0.5, 1.0, 2.0):
            detector = SlipDetector()
            steps = [detector.step(vote, 4, 4)
                     for vote in slip_votes(direction, 6, rate, rng)]
            fired = [step for step in steps if step]
            # a late slip (theta rising) lowers I, an early slip raises it
            assert fired and all(step == -direction * (1 << 21) for step in fired)
            assert len(fired) >= 4


def test_slip_quiet_at_lock():
    rng = np.random.default_rng(74)
    detector = SlipDetector()
    votes = rng.integers(-20, 21, 20000).tolist()
    # isolated strong votes of either sign after long quiet spells
    for index in range(100, 20000, 97):
        votes[index] = int(rng.choice([-40, 40]))
    assert not any(detector.step(vote, 4, 4) for vote in votes)


def test_slip_first_change_records():
    detector = SlipDetector()
    assert detector.step(40, 4, 4) == 0
    for _ in range(30):
        detector.step(0, 4, 4)
    assert detector.step(-40, 4, 4) == 0 and detector.previous == 30
    for _ in range(5):
        detector.step(-40, 4, 4)
    for _ in range(40):
        detector.step(0, 4, 4)
    assert detector.step(40, 4, 4) == -(1 << 21)
    assert detector.step(-40, 1, 4) == 0         # quiet 0, not above 40
    detector.clear()
    assert (detector.sign, detector.lobe, detector.quiet,
            detector.previous) == (0, 0, 0, 4095)


def test_slip_step_off_and_threshold():
    detector = SlipDetector()
    for vote in slip_votes(1, 4):
        assert detector.step(vote, 0, 4) == 0
    # threshold 0 makes every vote strong, 0 counts as positive
    detector.clear()
    assert detector.step(0, 4, 0) == 0 and detector.sign == 1


def test_slip_step_respects_clamp():
    loop = LoopFilter()
    loop.integ = STEP
    loop.update(10, 20, 0, step=1 << 21)      # clamped up: both terms dropped
    assert loop.integ == STEP
    loop.update(10, 20, 0, step=-(1 << 21))   # the step against the clamp is taken
    assert loop.integ == STEP - (1 << 21) + 0
    loop = LoopFilter()
    loop.integ = -STEP
    loop.update(-10, 20, 4, step=1 << 20)     # dI dropped, F taken
    assert loop.integ == -STEP + (1 << 20)


def test_integrator_reaches_200ppm():
    per_ppm = 1e-6 * 160 * 64 * STEP
    target = round(200 * per_ppm)
    assert target == 34_359_738
    for sign in (1, -1):
        loop = LoopFilter()
        for vote, ki in ((98, 13), (77, 5), (26, 0), (64, 19)):
            loop.update(sign * vote, 0, ki)
        assert loop.integ == sign * target
        assert INTEG_MIN <= loop.integ <= INTEG_MAX
