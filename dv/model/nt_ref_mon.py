# =============================================================================
# nt_ref_mon.py : receive PRBS checker reference model
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

STATE_BITS = 31
WINDOW = 16
LOCK_CLEAN = 4
COUNT_MAX = 2**32 - 1

# (long, short) delays of s(n) = s(n-long) xor s(n-short)
PATTERN_TAPS = {0: (15, 14), 1: (31, 28)}
PATTERN_USED = {0: 15, 1: 31}


def predict(state, pattern, count):
    """Next count bits of the stream whose last 31 bits are state."""
    long, short = PATTERN_TAPS[pattern]
    stream = np.concatenate((np.asarray(state, dtype=np.uint8),
                             np.zeros(count, dtype=np.uint8)))
    for n in range(STATE_BITS, STATE_BITS + count):
        stream[n] = stream[n - long] ^ stream[n - short]
    return stream[STATE_BITS:]


# =============================================================================
# Checker
# =============================================================================
@dataclass
class CheckerStep:
    lock: int
    lol: int
    counted: bool
    bits: int


@dataclass
class Checker:
    """Checker state after each word, by the PRBS checker rules."""

    state: np.ndarray = field(
        default_factory=lambda: np.zeros(STATE_BITS, dtype=np.uint8))
    seeded: bool = False
    locked: bool = False
    clean: int = 0
    position: int = 0
    bad: int = 0

    def clear(self):
        self.seeded = False
        self.locked = False
        self.clean = 0
        self.position = 0
        self.bad = 0

    def load(self, bits, pattern):
        self.state = np.asarray(bits[-STATE_BITS:], dtype=np.uint8).copy()
        used = self.state[-PATTERN_USED[pattern]:]
        self.seeded = bool(used.any())

    def step(self, enable, reseed, valid, bits, pattern, limit):
        # rule 1: disabled or reseeded
        if not enable or reseed:
            self.clear()
            return CheckerStep(0, 0, False, 0)

        # rule 2: no word
        if not valid:
            return CheckerStep(int(self.locked), 0, False, 0)

        bits = np.asarray(bits, dtype=np.uint8)
        expected = predict(self.state, pattern, bits.size)
        mismatches = int(np.count_nonzero(expected != bits))

        # rule 3: unlocked
        if not self.locked:
            was_seeded = self.seeded
            self.load(bits, pattern)
            if was_seeded and mismatches == 0:
                self.clean += 1
                if self.clean == LOCK_CLEAN:
                    self.locked = True
                    self.clean = 0
                    self.position = 0
                    self.bad = 0
            else:
                self.clean = 0
            return CheckerStep(int(self.locked), 0, False, 0)

        # rule 4: locked
        bad = self.bad + int(mismatches > 0)
        if bad > limit:
            self.locked = False
            self.clean = 0
            self.position = 0
            self.bad = 0
            self.load(bits, pattern)
            return CheckerStep(0, 1, True, mismatches)
        self.state = expected[-STATE_BITS:].copy()
        self.bad = bad
        self.position += 1
        if self.position == WINDOW:
            self.position = 0
            self.bad = 0
        return CheckerStep(1, 0, True, mismatches)


# =============================================================================
# Register view
# =============================================================================
@dataclass
class CheckerTrace:
    """Checker outputs by cycle, as a register read sees them.

    A read whose setup phase is in cycle s sees the lock after the word of
    cycle s - 1 and the counts of the words up to cycle s - 3.
    """

    lock: dict = field(default_factory=dict)
    lol: list = field(default_factory=list)
    counted: list = field(default_factory=list)
    clears: list = field(default_factory=list)
    lol_clears: list = field(default_factory=list)
    first_cycle: int = 0

    def lock_at(self, setup):
        cycles = [c for c in self.lock if c <= setup - 1]
        return self.lock[max(cycles)] if cycles else 0

    def counts_at(self, setup):
        cleared = [c for c in self.clears if c <= setup - 1]
        start = max(cleared) - 1 if cleared else -1
        words = [(c, n) for c, n in self.counted if start <= c <= setup - 3]
        total_bits = min(sum(n for _, n in words), COUNT_MAX)
        total_words = min(sum(1 for _, n in words if n), COUNT_MAX)
        return total_bits, total_words

    def lol_at(self, setup):
        cleared = [c for c in self.lol_clears if c <= setup - 1]
        start = max(cleared) if cleared else -1
        return int(any(start <= c <= setup - 1 for c in self.lol))


def replay(words, controls):
    """Run the checker over a cycle log.

    words maps cycle to the host bits of a valid word (or None), and
    controls(cycle) gives (enable, reseed, pattern, limit, clear, lol_clear).
    """
    checker = Checker()
    trace = CheckerTrace()
    for cycle in sorted(words):
        enable, reseed, pattern, limit, clear, lol_clear = controls(cycle)
        bits = words[cycle]
        result = checker.step(enable, reseed, bits is not None, bits,
                              pattern, limit)
        trace.lock[cycle] = result.lock
        if result.lol:
            trace.lol.append(cycle)
        if result.counted:
            trace.counted.append((cycle, result.bits))
        if clear:
            trace.clears.append(cycle)
        if lol_clear:
            trace.lol_clears.append(cycle)
    return trace
