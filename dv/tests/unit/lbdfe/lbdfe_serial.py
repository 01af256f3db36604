# =============================================================================
# lbdfe_serial.py : serial two-tap DFE, one symbol at a time
# =============================================================================

from nt_ref import MODE_DFE

SIGN = (-3, -1, 1, 3)
ERR_MAX = 2047
ERR_MIN = -2048


# =============================================================================
# Feedback
# =============================================================================
def round_half_away(value, shift):
    """value / 2^shift rounded half away from zero."""
    half = 1 << (shift - 1)
    if value < 0:
        return -((-value + half) >> shift)
    return (value + half) >> shift


def feedback_pair(coef, first, second):
    """F(d(n-1), d(n-2)) of a set, exact."""
    if coef.mode == MODE_DFE:
        return coef.h1 * SIGN[first] + coef.h2 * SIGN[second]
    return round_half_away(coef.a * coef.level[first], 8)


def feedback_table(coef):
    """F by state index 4 p1 + p2."""
    return [feedback_pair(coef, state >> 2, state & 3) for state in range(16)]


# =============================================================================
# Decisions and errors
# =============================================================================
def decide(sample, coef, first, second):
    """One serial step: the decision and the error of y given (d(n-1), d(n-2))."""
    level = coef.level
    offset = sample - feedback_pair(coef, first, second)
    decision = sum(1 for k in (1, 2, 3) if 2 * offset >= level[k - 1] + level[k])
    error = min(max(offset - level[decision], ERR_MIN), ERR_MAX)
    return decision, error


def serial_dfe(y, coef, seed):
    """Decisions and errors of a word. seed is (d(-1), d(-2))."""
    first, second = seed
    decisions = []
    errors = []
    for sample in y:
        decision, error = decide(int(sample), coef, first, second)
        decisions.append(decision)
        errors.append(error)
        first, second = decision, first
    return decisions, errors


def serial_one_tap(y, coef, seed):
    """Decisions of the one-tap DFE with h1 alone. seed is d(-1)."""
    level = coef.level
    previous = seed
    decisions = []
    for sample in y:
        if coef.mode == MODE_DFE:
            offset = int(sample) - coef.h1 * SIGN[previous]
        else:
            offset = int(sample) - round_half_away(coef.a * level[previous], 8)
        decision = sum(1 for k in (1, 2, 3) if 2 * offset >= level[k - 1] + level[k])
        decisions.append(decision)
        previous = decision
    return decisions
