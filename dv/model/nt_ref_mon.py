# =============================================================================
# nt_ref_mon.py : lane monitor and bank reference models
# =============================================================================

from dataclasses import dataclass, field, replace

import numpy as np

from nt_ref import (MODE_DFE, MODE_MLSE, N_SYM, PRESET_LADDERS,
                    PRESET_TARGET_LADDERS, RATE_R106, RESET_SETS, next_preset,
                    rate_shift)
from nt_regmap import CONTROL_RESET, RegMap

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
    symbol_errors: np.ndarray = None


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
        differs = expected != bits
        mismatches = int(np.count_nonzero(differs))
        symbol_errors = differs[0::2] | differs[1::2]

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
            return CheckerStep(0, 1, True, mismatches, symbol_errors)
        self.state = expected[-STATE_BITS:].copy()
        self.bad = bad
        self.position += 1
        if self.position == WINDOW:
            self.position = 0
            self.bad = 0
        return CheckerStep(1, 0, True, mismatches, symbol_errors)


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
    symbol_errors: dict = field(default_factory=dict)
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
            trace.symbol_errors[cycle] = result.symbol_errors
        if clear:
            trace.clears.append(cycle)
        if lol_clear:
            trace.lol_clears.append(cycle)
    return trace


# =============================================================================
# Error-burst histogram
# =============================================================================
BURST_BINS = 16
BURST_DELAY = 4         # bursts of a word presented in t count from t + 4
BURST_CLEAR_KEEP = 2    # a clear in c keeps the words from c - 2 on


def burst_class(length):
    return min(length, BURST_BINS) - 1


@dataclass
class BurstHistogram:
    """Runs of symbol errors over the valid words, one word at a time."""

    run: int = 0

    def word(self, symbol_errors):
        """Lengths of the bursts that this word ends. None is a clean word."""
        if symbol_errors is None:
            ended = [self.run] if self.run else []
            self.run = 0
            return ended
        ended = []
        run = self.run
        for error in np.asarray(symbol_errors, dtype=bool).tolist():
            if error:
                run += 1
            elif run:
                ended.append(run)
                run = 0
        self.run = run
        return ended


@dataclass
class BurstTrace:
    """Recorded bursts by the cycle of their word, as a read sees them."""

    recorded: list = field(default_factory=list)
    clears: list = field(default_factory=list)

    def counts_at(self, setup):
        cleared = [c for c in self.clears if c <= setup - 1]
        start = max(cleared) - BURST_CLEAR_KEEP if cleared else None
        counts = [0] * BURST_BINS
        for cycle, lengths in self.recorded:
            if cycle > setup - BURST_DELAY:
                continue
            if start is not None and cycle < start:
                continue
            for length in lengths:
                counts[burst_class(length)] += 1
        return [min(count, COUNT_MAX) for count in counts]


def burst_replay(words, checker_trace, clears):
    """Bursts of every valid host word, counted words with their errors.

    words maps cycle to host bits or None, checker_trace is the replay of
    the same words, and clears holds the cycles of CMD.CLR_CNT.
    """
    histogram = BurstHistogram()
    trace = BurstTrace(clears=sorted(clears))
    for cycle in sorted(words):
        if words[cycle] is None:
            continue
        errors = checker_trace.symbol_errors.get(cycle)
        lengths = histogram.word(errors)
        if lengths:
            trace.recorded.append((cycle, lengths))
    return trace


# =============================================================================
# Eye scanner
# =============================================================================
EYE_BINS = 64
EYE_STORE_DELAY = 3     # a window ending in t is stored from t + 3


def eye_bins(y):
    """Bin of every FFE output, floor((y + 512) / 16)."""
    return (np.asarray(y, dtype=np.int64) + 512) >> 4


@dataclass
class EyeScanner:
    """Dwell windows over cycles at the scanner input.

    stores holds (visible cycle, bin, count, last cycle) and clears the
    first cycles that see a cleared table.
    """

    next_bin: int = 0
    running: bool = False
    bin: int = 0
    length: int = 0
    position: int = 0
    count: int = 0
    stores: list = field(default_factory=list)
    clears: list = field(default_factory=list)

    def step(self, cycle, enable, clear, dwell, y):
        if not enable or clear:
            self.running = False
            self.next_bin = 0
            if clear:
                self.stores = [store for store in self.stores
                               if store[0] <= cycle]
                self.clears.append(cycle + 1)
            return

        if not self.running:
            self.running = True
            self.bin = self.next_bin
            self.length = 1 << (dwell + 4)
            self.position = 0
            self.count = 0
        if y is not None:
            self.count += int(np.count_nonzero(eye_bins(y) == self.bin))
        self.position += 1
        if self.position == self.length:
            self.stores.append((cycle + EYE_STORE_DELAY, self.bin,
                                self.count, cycle))
            self.running = False
            self.next_bin = (self.bin + 1) % EYE_BINS

    def table_at(self, setup):
        events = [(visible, 1, store) for store in self.stores
                  for visible in (store[0],) if visible <= setup]
        events += [(visible, 0, None) for visible in self.clears
                   if visible <= setup]
        table = [0] * EYE_BINS
        for _, kind, store in sorted(events, key=lambda e: (e[0], e[1])):
            if kind == 0:
                table = [0] * EYE_BINS
            else:
                table[store[1]] = store[2]
        return table


# =============================================================================
# MSE estimator and SNR estimate
# =============================================================================
MSE_SYMBOLS = 128
MSE_CLAMP = 255
MSE_DELAY = 5           # window ending at i_err in c shows from c + 5
SNR_DELAY = 6           # estimate from the cycle of the MSE pulse + 6
SNR_AT_ZERO = 65535
SNR_SCALE = 12330

LOG_TABLE = tuple(int(np.floor(256 * np.log2(1 + m / 128) + 0.5))
                  for m in range(128))


def fixed_log(value):
    """LOG(x) = 256 p + T(m), with LOG(0) = 0."""
    if value <= 0:
        return 0
    position = value.bit_length() - 1
    if position >= 7:
        mantissa = (value >> (position - 7)) - 128
    else:
        mantissa = (value << (7 - position)) - 128
    return 256 * position + LOG_TABLE[mantissa]


def snr_estimate(levels, mse):
    if mse == 0:
        return SNR_AT_ZERO
    power = sum(int(level) ** 2 for level in levels)
    difference = fixed_log(power) - fixed_log(mse) - 512
    if difference <= 0:
        return 0
    return (SNR_SCALE * difference + (1 << 15)) >> 16


def mse_symbols(rate=RATE_R106, n_sym=N_SYM):
    """Q, the symbols of each word that the MSE estimator squares.

    P = min(128, N_SYM / 2), and Q = P in R106 and 2 P in R212, so the R212
    sum takes one more right shift.
    """
    return min(MSE_SYMBOLS, n_sym // 2) << rate_shift(rate)


def eye_symbols(n_sym=N_SYM):
    """Symbols of each word that the CDR eye count takes, active in both
    rates."""
    return min(32, n_sym // 2)


def word_square_sum(errors, symbols=MSE_SYMBOLS):
    clamped = np.minimum(np.abs(np.asarray(errors[:symbols],
                                           dtype=np.int64)), MSE_CLAMP)
    return int(np.sum(clamped * clamped))


@dataclass
class MseEstimator:
    """Windows of cycles at the error stage output.

    results holds (cycle of o_mse_valid, MSE, window exponent, last cycle).
    """

    started: bool = False
    position: int = 0
    exponent: int = 0
    total: int = 0
    results: list = field(default_factory=list)
    symbols: int = MSE_SYMBOLS

    def step(self, cycle, valid, errors, win):
        if not self.started:
            if not valid:
                return
            self.started = True
        if self.position == 0:
            self.exponent = win + 4
            self.total = 0
        if valid:
            self.total += word_square_sum(errors, self.symbols)
        self.position += 1
        if self.position == 1 << self.exponent:
            shift = self.exponent + int(self.symbols).bit_length() - 1
            self.results.append((cycle + MSE_DELAY, self.total >> shift,
                                 self.exponent, cycle))
            self.position = 0

    def mse_at(self, setup):
        shown = [result[1] for result in self.results if result[0] <= setup]
        return shown[-1] if shown else 0


def snr_trace(results, levels_at):
    """(first cycle, SNR) of every window; levels_at(cycle) gives levels."""
    return [(pulse + SNR_DELAY, snr_estimate(levels_at(pulse), mse))
            for pulse, mse, _, _ in results]


def value_at(changes, setup, default=0):
    shown = [value for cycle, value in changes if cycle <= setup]
    return shown[-1] if shown else default


# =============================================================================
# Coefficient banks
# =============================================================================
@dataclass
class BankState:
    """Committed, live, candidate and last-good banks as CoefSet values."""

    committed: object
    live: object
    candidate: object
    lastgood: object
    candidate_valid: bool = False
    held_commit: object = None
    preset_flag: bool = True
    preset_index: int = 0
    switching: bool = False
    rate: int = RATE_R106


def reset_banks(rate=RATE_R106):
    """Banks after a reset, or after a rate change to rate."""
    reset_set = RESET_SETS[rate]
    return BankState(reset_set, reset_set, reset_set, reset_set, rate=rate)


def switch_entry(coef):
    """Live set and pending switch of a set loaded into the live bank.

    A set in MLSE mode with h2 not zero is loaded in DFE mode, and the MLSE
    mode is held pending until adaptation has stepped h2 to zero.
    """
    if coef.mode == MODE_MLSE and coef.h2 != 0:
        return replace(coef, mode=MODE_DFE), True
    return coef, False


REGS = RegMap()
FREEZE_FIELDS = ("H1", "A", "LEVELS", "VGA", "H2")


def freeze_fields(word):
    """Freeze bits of an ADAPT_FREEZE word by field name, taps apart."""
    return {name: REGS.get("ADAPT_FREEZE", name, word)
            for name in FREEZE_FIELDS}


RESET_FREEZE_TAPS = REGS.get("ADAPT_FREEZE", "TAP",
                             CONTROL_RESET["ADAPT_FREEZE"])
RESET_FREEZE = freeze_fields(CONTROL_RESET["ADAPT_FREEZE"])


def restore_merge(committed, lastgood, freeze_taps, freeze):
    """Live set after a restore: fixed fields committed, others last-good.

    freeze_taps is the 24-bit tap freeze mask and freeze a dict of the
    H1, A, LEVELS, VGA and H2 freeze bits.
    """
    main = committed.main_pos
    taps = []
    for k in range(len(committed.ffe)):
        fixed = freeze_taps >> k & 1 or (main > 0 and k == main - 1)
        taps.append(committed.ffe[k] if fixed else lastgood.ffe[k])
    return replace(
        lastgood, mode=committed.mode, main_pos=main, ffe=tuple(taps),
        h1=committed.h1 if freeze.get("H1") else lastgood.h1,
        h2=committed.h2 if freeze.get("H2") else lastgood.h2,
        a=committed.a if freeze.get("A") else lastgood.a,
        level=committed.level if freeze.get("LEVELS") else lastgood.level,
        vga=committed.vga if freeze.get("VGA") else lastgood.vga,
        ctle=committed.ctle)


def bank_cycle(state, commit=None, restore=False, fallback=False,
               capture=False, promote=False, step=None,
               freeze_taps=RESET_FREEZE_TAPS, freeze=None, load=False,
               changing=False, restart=None):
    """One cycle of bank requests by the live-bank arbitration.

    commit is the shadow set of a CMD.COMMIT in this cycle or None, step the
    live set that an adaptation step would give and load a preset load
    request. freeze_taps and freeze default to the reset value of
    ADAPT_FREEZE. changing is high in every cycle of a rate change, in which
    a commit is held, and restart is the new rate in the first RESTART
    cycle, whose row wins over every other. Returns the new state and a dict
    of what was applied.
    """
    freeze = RESET_FREEZE if freeze is None else freeze
    applied = {"commit": False, "step": False, "held": False, "load": False,
               "restart": False}
    pending = state.held_commit
    if commit is not None and pending is None:
        pending = commit
    if restart is not None:
        banks = replace(reset_banks(restart), held_commit=pending)
        applied["restart"] = True
        applied["held"] = pending is not None
        return banks, applied
    if changing:
        state, applied = bank_cycle(replace(state, held_commit=None), None,
                                    restore, fallback, capture, promote,
                                    step, freeze_taps, freeze,
                                    load and pending is None)
        applied["restart"] = False
        if pending is not None:
            state = replace(state, held_commit=pending)
            applied["held"] = True
        return state, applied
    committed = state.committed
    live = state.live
    candidate = state.candidate
    lastgood = state.lastgood
    valid = state.candidate_valid
    flag = state.preset_flag
    index = state.preset_index
    switching = state.switching
    held = None

    # a host commit, applied or held, and a restore both drop the load
    loading = load and flag and pending is None and not restore

    if fallback:
        live, switching = switch_entry(committed)
        lastgood = committed
        valid = False
        held = pending
    elif restore:
        live, switching = switch_entry(
            restore_merge(committed, lastgood, freeze_taps, freeze))
        held = pending
    elif pending is not None:
        committed = pending
        live, switching = switch_entry(pending)
        lastgood = pending
        valid = False
        flag = False
        applied["commit"] = True
    elif loading:
        pass
    elif step is not None:
        live = step
        if switching and step.h2 == 0:
            live = replace(step, mode=MODE_MLSE)
            switching = False
        applied["step"] = True

    # the load takes every coefficient bank, also beside a fallback
    if loading:
        index = next_preset(index)
        committed = PRESET_LADDERS[state.rate][index]
        live, switching = switch_entry(committed)
        lastgood = committed
        valid = False
        applied["load"] = True

    if (pending is None or fallback or restore) and not loading:
        # a commit in this cycle wins over a capture or promote
        if promote and valid:
            lastgood = state.candidate
        if capture and not fallback:
            candidate = state.live
            valid = True
    applied["held"] = held is not None
    return BankState(committed, live, candidate, lastgood, valid,
                     held, flag, index, switching, state.rate), applied


def vga_target_in_force(state, host_target):
    """VGA target of the preset while the flag is set, else ADAPT_CTRL's."""
    if state.preset_flag:
        return PRESET_TARGET_LADDERS[state.rate][state.preset_index]
    return host_target
