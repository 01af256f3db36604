# =============================================================================
# test_mlse_unit.py : nt_mlse against the model and a serial Viterbi
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import MODE_DFE, MODE_MLSE, N_SYM, pack, unpack
from nt_ref_mlse import MlseDetector
from nt_unit_bench import Y_MAX, Y_MIN, WordBench, WordEntry, random_set, uniform_y

# =============================================================================
# Constants
# =============================================================================
LATENCY = 10
BLOCK = 16
BLOCKS = N_SYM // BLOCK
TIMEOUT_MS = 900

# Branch metric of the specification
METRIC_SHIFT = 3
METRIC_MAX = 2 ** 8 - 1
METRIC_ROUND = 2 ** (METRIC_SHIFT - 1)


def describe_set(coef):
    mode = "MLSE" if coef.mode == MODE_MLSE else "DFE"
    return f"{mode} a {coef.a} levels {list(coef.level)}"


# =============================================================================
# Serial Viterbi over one window
# =============================================================================
def half_away(value, shift):
    half = 1 << (shift - 1)
    return (value + half - 1) >> shift if value < 0 else (value + half) >> shift


def symbol_metrics(value, coef):
    """BM(p, q) of one symbol as nested lists."""
    target = [half_away(coef.a * level, 8) for level in coef.level]
    rows = []
    for p in range(4):
        row = []
        for q in range(4):
            distance = abs(value - (coef.level[q] + target[p]))
            row.append(min(((distance + METRIC_ROUND) >> METRIC_SHIFT) ** 2,
                           METRIC_MAX))
        rows.append(row)
    return rows


def serial_window(metrics, first, count):
    """Decisions of symbols first..first+count-1 of a window, or None on a tie.

    Forward and backward metrics from equal start and end values give, for
    every symbol, the cost of the best path through each state. The window
    is decided only where that best state is unique.
    """
    length = len(metrics)
    forward = [[0] * 4]
    for matrix in metrics:
        last = forward[-1]
        forward.append([min(last[p] + matrix[p][q] for p in range(4))
                        for q in range(4)])
    backward = [[0] * 4 for _ in range(length + 1)]
    for index in range(length - 1, -1, -1):
        matrix = metrics[index]
        after = backward[index + 1]
        backward[index] = [min(matrix[p][q] + after[q] for q in range(4))
                           for p in range(4)]
    decisions = []
    for index in range(first, first + count):
        total = [forward[index + 1][q] + backward[index + 1][q]
                 for q in range(4)]
        best = min(total)
        if total.count(best) > 1:
            return None
        decisions.append(total.index(best))
    return decisions


# =============================================================================
# Stimulus
# =============================================================================
def channel_y(rng, coef, noise):
    """Symbols through the 1+aD target of the set, with uniform noise."""
    symbols = rng.integers(0, 4, N_SYM + 1)
    target = np.array([half_away(coef.a * level, 8) for level in coef.level])
    clean = np.array(coef.level)[symbols[1:]] + target[symbols[:-1]]
    noisy = clean + rng.integers(-noise, noise + 1, N_SYM)
    return np.clip(noisy, Y_MIN, Y_MAX)


# =============================================================================
# Bench
# =============================================================================
class Bench(WordBench):
    """Drives nt_mlse one word a cycle and scores every output word.

    The set of a word is chosen one step ahead, because the design takes it
    on i_coef_next in the cycle before the word.
    """

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.detector = MlseDetector(BLOCK)
        self.stream = []
        self.pending = None
        self.words = 0
        self.compared = 0
        self.windows = 0
        self.tied = 0

    def word_text(self, entry):
        return f" (word of cycle {entry.cycle}, set {describe_set(entry.coef)})"

    # -------------------------------------------------------------------------
    # Model side
    # -------------------------------------------------------------------------
    def model_reset(self):
        self.detector = MlseDetector(BLOCK)
        self.stream = []
        self.pending = None

    def model_word(self, entry):
        late = self.detector.push(entry.y, entry.coef)
        if self.pending is not None:
            self.pending.dec = late
            self.viterbi_check(self.pending, entry)
        self.stream.append(entry)
        self.stream = self.stream[-2:]
        self.pending = entry

    def viterbi_check(self, entry, following):
        """Every untied window of a word against the serial Viterbi."""
        previous = self.stream[-2] if len(self.stream) == 2 else None
        symbols = []
        if previous is not None:
            symbols += [(int(value), previous.coef)
                        for value in previous.y[-BLOCK:]]
        symbols += [(int(value), entry.coef) for value in entry.y]
        symbols += [(int(value), following.coef)
                    for value in following.y[:BLOCK]]
        metrics = [symbol_metrics(value, coef) for value, coef in symbols]
        offset = BLOCK if previous is not None else 0
        for block in range(BLOCKS):
            start = offset + block * BLOCK
            warm = start - BLOCK if block > 0 or previous is not None else start
            window = metrics[warm:start + 2 * BLOCK]
            decided = serial_window(window, start - warm, BLOCK)
            self.windows += 1
            if decided is None:
                self.tied += 1
                continue
            wanted = entry.dec[block * BLOCK:(block + 1) * BLOCK]
            if list(wanted) != decided:
                self.fail(f"model block {block} against the serial Viterbi",
                          decided, list(wanted), entry)
            self.compared += 1

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, y=None, valid=True, reset=False, next_coef=None):
        await self.next_cycle()

        coef = self.coef
        if callable(y):
            y = y(coef)
        if y is None:
            y = uniform_y(self.rng)
        y = np.asarray(y, dtype=np.int64)
        entry = WordEntry(self.cycle, reset, bool(valid) and not reset, y, coef)
        if reset:
            self.model_reset()
        elif entry.valid:
            self.model_word(entry)
            self.words += 1
        self.remember(entry)

        if self.cycle > 0:
            self.check_outputs()

        if next_coef is not None:
            self.coef = next_coef
        self.drive_word(y, valid, reset)

    async def run(self, count, y=None, sets=None):
        for _ in range(count):
            next_coef = sets(self.rng) if sets is not None else None
            await self.step(y=y, next_coef=next_coef)

    async def flush(self):
        """Valid words until every checked word has left.

        A valid word followed by an invalid one is never driven, because the
        tail block of such a word is not defined.
        """
        for _ in range(LATENCY + 1):
            await self.step(y=lambda coef: channel_y(self.rng, coef, 30))

    # -------------------------------------------------------------------------
    # Scoreboard
    # -------------------------------------------------------------------------
    def check_outputs(self):
        dut = self.dut
        word = self.word_out(LATENCY)
        valid = int(dut.o_valid.value)
        if valid != int(word is not None):
            self.fail(f"o_valid {LATENCY} cycles after the word",
                      int(word is not None), valid)
        if word is None:
            return
        if word.dec is None:
            self.fail("model decisions of the word", "decided", "none", word)
        mode = int(dut.o_mode.value)
        seen_word = dut.o_dec.value.to_unsigned()
        if seen_word != pack(word.dec, 2):
            seen = unpack(seen_word, 2, N_SYM)
            symbol = int(np.flatnonzero(seen != word.dec)[0])
            low = max(symbol - 3, 0)
            self.fail(f"o_dec symbol {symbol} (block {symbol // BLOCK}, "
                      f"y[{low}..{symbol}] = {word.y[low:symbol + 1].tolist()},"
                      f" o_mode {mode})",
                      int(word.dec[symbol]), int(seen[symbol]), word)
        if mode != word.coef.mode:
            self.fail("o_mode (o_dec matches)", word.coef.mode, mode, word)

    def finish(self, minimum_words, minimum_windows=0):
        dut = self.dut
        dut._log.info(f"{self.test}: {self.words} words, {self.windows} "
                      f"windows, {self.compared} against the serial Viterbi, "
                      f"{self.tied} skipped for metric ties")
        if self.words < minimum_words:
            self.fail("valid words driven", f">= {minimum_words}", self.words)
        if self.compared < minimum_windows:
            self.fail("windows checked by the serial Viterbi",
                      f">= {minimum_windows}", self.compared)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_sets_every_word(dut):
    """Channel words with a new random set on every word."""
    bench = Bench(dut, "test_random_sets_every_word", 2101, max_cycles=600)
    await bench.start()
    await bench.run(300, sets=random_set,
                    y=lambda coef: channel_y(bench.rng, coef,
                                             int(bench.rng.integers(0, 40))))
    await bench.flush()
    bench.finish(290, minimum_windows=1500)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_held_sets(dut):
    """Sets held for 50 words, a from 0 to 255, noise from none to heavy."""
    bench = Bench(dut, "test_held_sets", 2102, max_cycles=700)
    await bench.start()
    for a, noise in ((0, 20), (64, 40), (160, 60), (255, 30), (200, 0),
                     (128, 90)):
        coef = replace(random_set(bench.rng, mode=MODE_MLSE), a=a)
        await bench.step(y=lambda coef: channel_y(bench.rng, coef, noise),
                         next_coef=coef)
        await bench.run(50, y=lambda coef: channel_y(bench.rng, coef, noise))
    await bench.flush()
    bench.finish(300, minimum_windows=1500)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_uniform_words(dut):
    """Uniform words over the FFE range, random and disordered sets."""
    bench = Bench(dut, "test_uniform_words", 2103, max_cycles=500)
    await bench.start()
    await bench.run(200, sets=lambda rng: random_set(rng, ordered=bool(
        rng.random() < 0.5)))
    await bench.flush()
    bench.finish(190)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_set_change_under_traffic(dut):
    """Sets changing every word, every second word and after long runs."""
    bench = Bench(dut, "test_set_change_under_traffic", 2104, max_cycles=800)
    await bench.start()
    first = replace(random_set(bench.rng, mode=MODE_MLSE), a=40)
    second = replace(random_set(bench.rng, mode=MODE_DFE), a=220)
    noise = 25
    for period in (1, 2, 3, 20):
        for index in range(60):
            coef = first if (index // period) % 2 == 0 else second
            await bench.step(y=lambda coef: channel_y(bench.rng, coef, noise),
                             next_coef=coef)
    await bench.flush()
    bench.finish(230, minimum_windows=1200)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Resets of one to three cycles with words at every pipeline stage."""
    bench = Bench(dut, "test_reset_mid_traffic", 2105, max_cycles=1200)
    await bench.start()
    noise = 30
    for length in (1, 2, 3):
        for distance in range(1, LATENCY + 3):
            await bench.run(6, sets=random_set,
                            y=lambda coef: channel_y(bench.rng, coef, noise))
            await bench.run(distance, sets=random_set)
            for _ in range(length):
                await bench.step(reset=True, next_coef=random_set(bench.rng))
            # the first valid word takes its set after reset has ended
            idle = 1 + distance % 3
            for _ in range(idle):
                await bench.step(valid=False)
            await bench.run(4, sets=random_set,
                            y=lambda coef: channel_y(bench.rng, coef, noise))
    await bench.flush()
    bench.finish(300, minimum_windows=1000)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_set_in_reset_cycle(dut):
    """A word in the first cycle after reset uses the set offered in reset."""
    bench = Bench(dut, "test_set_in_reset_cycle", 2106, max_cycles=400)
    await bench.start()
    noise = 30
    for mode in (MODE_MLSE, MODE_DFE, MODE_MLSE, MODE_DFE):
        await bench.run(12, sets=random_set,
                        y=lambda coef: channel_y(bench.rng, coef, noise))
        await bench.step(reset=True,
                         next_coef=random_set(bench.rng, mode=mode))
        await bench.run(12, sets=random_set,
                        y=lambda coef: channel_y(bench.rng, coef, noise))
    await bench.flush()
    bench.finish(90)
