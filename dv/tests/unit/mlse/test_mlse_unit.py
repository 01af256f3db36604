# =============================================================================
# test_mlse_unit.py : nt_mlse against the model and a serial Viterbi
# =============================================================================

import os
from dataclasses import dataclass, replace

import cocotb
import numpy as np

from nt_ref import MODE_DFE, MODE_MLSE, pack, unpack
from nt_ref_mlse import MlseDetector
from nt_unit_bench import Y_MAX, Y_MIN, WordBench, WordEntry, random_set

# =============================================================================
# Constants
# =============================================================================
# A reduced build names its block length in NT_MLSE_BLK
BLOCK = int(os.environ.get("NT_MLSE_BLK", "16"))
LATENCY = BLOCK.bit_length() - 1 + 6
TIMEOUT_MS = 900

# rate_e of the package
R106 = 0
R212 = 1
RATE_NAME = {R106: "R106", R212: "R212"}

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


def word_metrics(values, coef):
    """BM(n, p, q) of a run of symbols of one set, shape (n, 4, 4)."""
    target = np.array([half_away(coef.a * level, 8) for level in coef.level])
    expected = target[:, None] + np.array(coef.level)[None, :]
    distance = np.abs(np.asarray(values)[:, None, None] - expected[None, :, :])
    return np.minimum(((distance + METRIC_ROUND) >> METRIC_SHIFT) ** 2,
                      METRIC_MAX)


def serial_window(metrics, first, count):
    """Decisions of symbols first..first+count-1 of a window, or None on a tie.

    Forward and backward metrics from equal start and end values give, for
    every symbol, the cost of the best path through each state. The window
    is decided only where that best state is unique.
    """
    length = len(metrics)
    forward = np.zeros((length + 1, 4), dtype=np.int64)
    backward = np.zeros((length + 1, 4), dtype=np.int64)
    for index in range(length):
        forward[index + 1] = (forward[index][:, None] + metrics[index]).min(axis=0)
    for index in range(length - 1, -1, -1):
        backward[index] = (metrics[index] + backward[index + 1][None, :]).min(axis=1)
    total = forward[first + 1:first + count + 1] + backward[first + 1:first + count + 1]
    best = total.min(axis=1)
    if np.any((total == best[:, None]).sum(axis=1) > 1):
        return None
    return total.argmin(axis=1).tolist()


# =============================================================================
# Stimulus
# =============================================================================
class Channel:
    """Symbols through the 1+aD target of each word's set, with uniform noise.

    The symbol stream runs on across words, so that the warm-up and tail
    blocks see the same channel as the lane.
    """

    def __init__(self, rng):
        self.rng = rng
        self.last = 0

    def word(self, coef, noise, count):
        symbols = np.concatenate(([self.last], self.rng.integers(0, 4, count)))
        self.last = int(symbols[-1])
        target = np.array([half_away(coef.a * level, 8) for level in coef.level])
        clean = np.array(coef.level)[symbols[1:]] + target[symbols[:-1]]
        noisy = clean + self.rng.integers(-noise, noise + 1, count)
        return np.clip(noisy, Y_MIN, Y_MAX)


@dataclass
class MlseEntry(WordEntry):
    rate: int = R106
    active: int = 0


# =============================================================================
# Bench
# =============================================================================
class Bench(WordBench):
    """Drives nt_mlse one word a cycle and scores every output word.

    The set of a word is chosen one step ahead, because the design takes it
    on i_coef_next in the cycle before the word. A y function gives the
    active symbols of a word only. In R106 the upper half is drawn uniform
    over the FFE range, and no decision may depend on it.
    """

    def __init__(self, dut, test, seed, max_cycles, rate):
        super().__init__(dut, test, seed, max_cycles)
        self.n_sym = len(dut.o_dec) // 2
        self.blocks = self.n_sym // BLOCK
        self.rate = rate
        self.channel = Channel(self.rng)
        self.detector = MlseDetector(BLOCK)
        self.stream = []
        self.pending = None
        self.words = 0
        self.windows = 0
        self.compared = 0
        self.tied = 0
        self.last_windows = 0
        self.tail_decided = 0

    @property
    def active(self):
        return self.n_sym if self.rate == R212 else self.n_sym // 2

    def word_text(self, entry):
        return (f" ({RATE_NAME[entry.rate]} word of cycle {entry.cycle}, "
                f"set {describe_set(entry.coef)})")

    def channel_y(self, noise):
        return lambda coef: self.channel.word(coef, noise, self.active)

    def uniform_y(self):
        return lambda coef: self.rng.integers(Y_MIN, Y_MAX + 1, self.active)

    # -------------------------------------------------------------------------
    # Model side
    # -------------------------------------------------------------------------
    def model_reset(self):
        self.detector = MlseDetector(BLOCK)
        self.stream = []
        self.pending = None

    def model_word(self, entry):
        late = self.detector.push(entry.y[:entry.active], entry.coef)
        if self.pending is not None:
            self.pending.dec = late
            self.viterbi_check(self.pending, entry)
        self.stream.append(entry)
        self.stream = self.stream[-2:]
        self.pending = entry

    def viterbi_check(self, entry, following):
        """Every untied window of a word against the serial Viterbi."""
        previous = self.stream[-2] if len(self.stream) == 2 else None
        parts = []
        if previous is not None:
            parts.append(word_metrics(previous.y[previous.active - BLOCK:previous.active],
                                      previous.coef))
        parts.append(word_metrics(entry.y[:entry.active], entry.coef))
        parts.append(word_metrics(following.y[:BLOCK], following.coef))
        metrics = np.concatenate(parts)
        offset = BLOCK if previous is not None else 0
        last = entry.active // BLOCK - 1
        for block in range(last + 1):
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
            if block == last:
                # Decided without the next word, for the tail count
                self.last_windows += 1
                alone = serial_window(window[:-BLOCK], start - warm, BLOCK)
                if alone != decided:
                    self.tail_decided += 1

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, y=None, valid=True, reset=False, next_coef=None,
                   rate=None):
        await self.next_cycle()

        if rate is not None:
            if not reset:
                self.fail("bench: rate change outside reset", "reset", "traffic")
            self.rate = rate
        coef = self.coef
        if y is None:
            y = self.uniform_y()
        values = np.asarray(y(coef), dtype=np.int64)
        idle = self.rng.integers(Y_MIN, Y_MAX + 1, self.n_sym - values.size)
        word = np.concatenate((values, idle))
        entry = MlseEntry(self.cycle, reset, bool(valid) and not reset, word,
                          coef, rate=self.rate, active=self.active)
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
        self.drive_word(word, valid, reset)
        self.dut.i_rate.value = self.rate

    def drive_idle(self):
        super().drive_idle()
        self.dut.i_rate.value = self.rate

    async def run(self, count, y=None, sets=None):
        for _ in range(count):
            next_coef = sets(self.rng) if sets is not None else None
            await self.step(y=y, next_coef=next_coef)

    async def flush(self):
        """Valid words until every checked word has left.

        A valid word followed by an invalid one is never driven, because the
        model decides a word only with the next valid word.
        """
        for _ in range(LATENCY + 1):
            await self.step(y=self.channel_y(30))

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
        # The decisions of the upper half are not defined in R106
        seen_word = dut.o_dec.value.to_unsigned() & ((1 << (2 * word.active)) - 1)
        if seen_word != pack(word.dec, 2):
            seen = unpack(seen_word, 2, word.active)
            symbol = int(np.flatnonzero(seen != word.dec)[0])
            low = max(symbol - 3, 0)
            self.fail(f"o_dec symbol {symbol} (block {symbol // BLOCK}, "
                      f"y[{low}..{symbol}] = {word.y[low:symbol + 1].tolist()},"
                      f" o_mode {mode})",
                      int(word.dec[symbol]), int(seen[symbol]), word)
        if mode != word.coef.mode:
            self.fail("o_mode (o_dec matches)", word.coef.mode, mode, word)

    def finish(self, minimum_words, minimum_windows=0, minimum_tail=0):
        """Minimum windows are given for ten active blocks a word."""
        dut = self.dut
        dut._log.info(f"{self.test} {RATE_NAME[self.rate]}: {self.words} words, "
                      f"{self.windows} windows, {self.compared} against the "
                      f"serial Viterbi, {self.tied} skipped for metric ties, "
                      f"{self.tail_decided} of {self.last_windows} last active "
                      f"blocks decided by the next word")
        if self.words < minimum_words:
            self.fail("valid words driven", f">= {minimum_words}", self.words)
        wanted = minimum_windows * (self.active // BLOCK) // 10
        if self.compared < wanted:
            self.fail("windows checked by the serial Viterbi",
                      f">= {wanted}", self.compared)
        if self.tail_decided < minimum_tail:
            self.fail("last active blocks decided by the next word",
                      f">= {minimum_tail}", self.tail_decided)


async def start_bench(dut, test, seed, max_cycles, rate):
    bench = Bench(dut, f"{test}_{RATE_NAME[rate].lower()}", seed, max_cycles, rate)
    await bench.start()
    return bench


# =============================================================================
# Cases, each run in both rates
# =============================================================================
async def random_sets_every_word(dut, rate):
    """Channel words with a new random set on every word."""
    bench = await start_bench(dut, "test_random_sets_every_word", 2101, 600, rate)
    await bench.run(300, sets=random_set,
                    y=lambda coef: bench.channel.word(
                        coef, int(bench.rng.integers(0, 40)), bench.active))
    await bench.flush()
    bench.finish(290, minimum_windows=1500)


async def held_sets(dut, rate):
    """Sets held for 50 words, a from 0 to 255, noise from none to heavy."""
    bench = await start_bench(dut, "test_held_sets", 2102, 700, rate)
    for a, noise in ((0, 20), (64, 40), (160, 60), (255, 30), (200, 0),
                     (128, 90)):
        coef = replace(random_set(bench.rng, mode=MODE_MLSE), a=a)
        await bench.step(y=bench.channel_y(noise), next_coef=coef)
        await bench.run(50, y=bench.channel_y(noise))
    await bench.flush()
    bench.finish(300, minimum_windows=1500)


async def uniform_words(dut, rate):
    """Uniform words over the FFE range, random and disordered sets."""
    bench = await start_bench(dut, "test_uniform_words", 2103, 500, rate)
    await bench.run(200, sets=lambda rng: random_set(rng, ordered=bool(
        rng.random() < 0.5)))
    await bench.flush()
    bench.finish(190)


async def set_change_under_traffic(dut, rate):
    """Sets changing every word, every second word and after long runs."""
    bench = await start_bench(dut, "test_set_change_under_traffic", 2104, 800, rate)
    first = replace(random_set(bench.rng, mode=MODE_MLSE), a=40)
    second = replace(random_set(bench.rng, mode=MODE_DFE), a=220)
    for period in (1, 2, 3, 20):
        for index in range(60):
            coef = first if (index // period) % 2 == 0 else second
            await bench.step(y=bench.channel_y(25), next_coef=coef)
    await bench.flush()
    bench.finish(230, minimum_windows=1200)


async def reset_mid_traffic(dut, rate):
    """Resets of one to three cycles with words at every pipeline stage."""
    bench = await start_bench(dut, "test_reset_mid_traffic", 2105, 1200, rate)
    for length in (1, 2, 3):
        for distance in range(1, LATENCY + 3):
            await bench.run(6, sets=random_set, y=bench.channel_y(30))
            await bench.run(distance, sets=random_set)
            for _ in range(length):
                await bench.step(reset=True, next_coef=random_set(bench.rng))
            # the first valid word takes its set after reset has ended
            for _ in range(1 + distance % 3):
                await bench.step(valid=False)
            await bench.run(4, sets=random_set, y=bench.channel_y(30))
    await bench.flush()
    bench.finish(300, minimum_windows=1000)


async def set_in_reset_cycle(dut, rate):
    """A word in the first cycle after reset uses the set offered in reset."""
    bench = await start_bench(dut, "test_set_in_reset_cycle", 2106, 400, rate)
    for mode in (MODE_MLSE, MODE_DFE, MODE_MLSE, MODE_DFE):
        await bench.run(12, sets=random_set, y=bench.channel_y(30))
        await bench.step(reset=True, next_coef=random_set(bench.rng, mode=mode))
        await bench.run(12, sets=random_set, y=bench.channel_y(30))
    await bench.flush()
    bench.finish(90)


async def tail_across_words(dut, rate):
    """Noisy channel words whose last active block depends on the next word."""
    bench = await start_bench(dut, "test_tail_across_words", 2107, 500, rate)
    for a, noise in ((96, 100), (180, 110), (250, 90)):
        coef = replace(random_set(bench.rng, mode=MODE_MLSE), a=a)
        await bench.step(y=bench.channel_y(noise), next_coef=coef)
        await bench.run(100, y=bench.channel_y(noise))
    await bench.flush()
    bench.finish(300, minimum_windows=1000, minimum_tail=30)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_sets_every_word_r106(dut):
    await random_sets_every_word(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_sets_every_word_r212(dut):
    await random_sets_every_word(dut, R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_held_sets_r106(dut):
    await held_sets(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_held_sets_r212(dut):
    await held_sets(dut, R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_uniform_words_r106(dut):
    await uniform_words(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_uniform_words_r212(dut):
    await uniform_words(dut, R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_set_change_under_traffic_r106(dut):
    await set_change_under_traffic(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_set_change_under_traffic_r212(dut):
    await set_change_under_traffic(dut, R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic_r106(dut):
    await reset_mid_traffic(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic_r212(dut):
    await reset_mid_traffic(dut, R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_set_in_reset_cycle_r106(dut):
    await set_in_reset_cycle(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_set_in_reset_cycle_r212(dut):
    await set_in_reset_cycle(dut, R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_tail_across_words_r106(dut):
    await tail_across_words(dut, R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_tail_across_words_r212(dut):
    await tail_across_words(dut, R212)


# =============================================================================
# Rate change
# =============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_rate_change_in_reset(dut):
    """Rate changes in reset under traffic, both directions, short and long.

    Words in flight at the reset are dropped, and the first word of the new
    rate starts from a zero warm-up.
    """
    bench = Bench(dut, "test_rate_change_in_reset", 2108, 900, R106)
    await bench.start()
    rate = R106
    lengths = (1, 2, 1, 3, 2, 1)
    distances = (2, LATENCY - 1, LATENCY + 2)
    for length in lengths:
        for distance in distances:
            await bench.run(distance, sets=random_set, y=bench.channel_y(30))
            rate = R212 if rate == R106 else R106
            await bench.step(reset=True, rate=rate,
                             next_coef=random_set(bench.rng))
            for _ in range(length - 1):
                await bench.step(reset=True, next_coef=random_set(bench.rng))
            await bench.run(8, sets=random_set, y=bench.channel_y(30))
    await bench.flush()
    bench.finish(len(lengths) * sum(distance + 8 for distance in distances)
                 + LATENCY + 1)
