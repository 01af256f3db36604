# =============================================================================
# nt_unit_bench.py : clock, reset and reports of the unit benches
# =============================================================================

from dataclasses import dataclass, replace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from nt_ref import N_SYM, CoefSet, pack, pack_coef

CLOCK_NS = 4
PATTERN_CYCLES = 12
HISTORY_CYCLES = 16
Y_MIN = -512
Y_MAX = 511


class CaseFailure(AssertionError):
    pass


# =============================================================================
# Word stimulus
# =============================================================================
def random_set(rng, mode=None, ordered=True):
    if mode is None:
        mode = int(rng.integers(0, 2))
    spread = None if ordered else "wide"
    coef = CoefSet.random(rng, mode=mode, level_spread=spread)
    # CoefSet.random can place an outer level up to 8 past the s10 range
    level = tuple(int(np.clip(value, Y_MIN, Y_MAX)) for value in coef.level)
    return replace(coef, level=level)


def uniform_y(rng):
    return rng.integers(Y_MIN, Y_MAX + 1, N_SYM)


@dataclass
class WordEntry:
    cycle: int
    reset: bool
    valid: bool
    y: np.ndarray
    coef: CoefSet
    dec: np.ndarray = None


# =============================================================================
# Bench
# =============================================================================
class UnitBench:
    """One unit driven a cycle at a time from the falling edge.

    A subclass drives its idle inputs in drive_idle() and takes reset=True
    in step().
    """

    def __init__(self, dut, test, seed, max_cycles):
        self.dut = dut
        self.test = test
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.max_cycles = max_cycles
        self.cycle = -1

    # -------------------------------------------------------------------------
    # Failure reports
    # -------------------------------------------------------------------------
    def word_text(self, entry):
        return ""

    def recent(self):
        return ""

    def fail(self, what, expected, seen, entry=None):
        text = f"{self.test} seed {self.seed} cycle {self.cycle}: {what}"
        if entry is not None:
            text += self.word_text(entry)
        raise CaseFailure(f"{text}: expected {expected}, seen {seen}"
                          f"{self.recent()}")

    # -------------------------------------------------------------------------
    # Start and cycle
    # -------------------------------------------------------------------------
    async def start(self, reset_cycles=3):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        for _ in range(reset_cycles):
            await self.step(reset=True)

    async def next_cycle(self):
        """Count the cycle against the watchdog and wait for its falling edge."""
        self.cycle += 1
        if self.cycle > self.max_cycles:
            self.fail("cycle watchdog", f"at most {self.max_cycles} cycles",
                      self.cycle)
        await FallingEdge(self.dut.i_clk)


class WordBench(UnitBench):
    """Unit bench that takes one word of y and the next set every cycle."""

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.history = {}
        self.coef = CoefSet()

    # -------------------------------------------------------------------------
    # Failure reports
    # -------------------------------------------------------------------------
    def recent(self):
        return (f"; cycles {self.cycle - PATTERN_CYCLES}..{self.cycle - 1} "
                f"{self.pattern()} (R reset, V valid, - invalid)")

    def pattern(self):
        marks = []
        for cycle in range(self.cycle - PATTERN_CYCLES, self.cycle):
            entry = self.history.get(cycle)
            marks.append("?" if entry is None else
                         "R" if entry.reset else "V" if entry.valid else "-")
        return "".join(marks)

    # -------------------------------------------------------------------------
    # Inputs and history
    # -------------------------------------------------------------------------
    def drive_idle(self):
        dut = self.dut
        dut.i_valid.value = 0
        dut.i_y.value = 0
        dut.i_coef_next.value = pack_coef(CoefSet())

    def drive_word(self, y, valid, reset):
        dut = self.dut
        dut.i_rst_n.value = int(not reset)
        dut.i_valid.value = int(bool(valid))
        dut.i_y.value = pack(y, 10)
        dut.i_coef_next.value = pack_coef(self.coef)

    def remember(self, entry):
        self.history[self.cycle] = entry
        self.history.pop(self.cycle - HISTORY_CYCLES, None)

    def word_out(self, latency):
        """The word expected at the output, or None when none is valid."""
        cycles = range(self.cycle - latency, self.cycle)
        entries = [self.history.get(cycle) for cycle in cycles]
        if any(entry is None or entry.reset for entry in entries):
            return None
        return entries[0] if entries[0].valid else None
