# =============================================================================
# test_lbdfe.py : nt_lbdfe against a serial two-tap DFE
# =============================================================================

from dataclasses import dataclass, replace

import cocotb
import numpy as np

from lbdfe_serial import decide, feedback_table, serial_dfe, serial_one_tap
from nt_ref import (LAT_DFE, LAT_DFE_ERR, MODE_DFE, MODE_MLSE, CoefSet, pack,
                    pack_coef, unpack)
from nt_unit_bench import Y_MAX, Y_MIN, WordBench, WordEntry, random_set

# =============================================================================
# Constants
# =============================================================================
DEC_LATENCY = LAT_DFE
ERR_LATENCY = LAT_DFE_ERR
TIMEOUT_MS = 900
PAIRS = [(first, second) for first in range(4) for second in range(4)]
# Levels of the reset set
PRESET_LEVELS = (-230, -77, 77, 230)
Y_BITS = 10
# rate_e
RATE_R106 = 0
RATE_R212 = 1
RATE_NAMES = {RATE_R106: "R106", RATE_R212: "R212"}


# =============================================================================
# Set reports
# =============================================================================
def describe_set(coef):
    mode = "MLSE" if coef.mode == MODE_MLSE else "DFE"
    return (f"{mode} h1 {coef.h1} h2 {coef.h2} a {coef.a} levels {list(coef.level)} "
            f"F {feedback_table(coef)}")


def thresholds(coef):
    """Doubled thresholds L(k-1) + L(k), k = 1..3."""
    level = coef.level
    return [level[k - 1] + level[k] for k in range(1, 4)]


# =============================================================================
# Stimulus
# =============================================================================
def with_h2(rng, coef):
    """A second tap: zero, small or anywhere in its range."""
    draw = rng.random()
    if draw < 0.25:
        h2 = 0
    elif draw < 0.6:
        h2 = int(rng.integers(-100, 101))
    else:
        h2 = int(rng.integers(-512, 512))
    return replace(coef, h2=h2)


def two_tap_set(rng, mode=None, ordered=True):
    return with_h2(rng, random_set(rng, mode=mode, ordered=ordered))


def any_set(rng):
    return two_tap_set(rng, ordered=bool(rng.random() < 0.7))


def reachable_set(rng, mode):
    """Ordered set with small feedback in which every state reaches every level.

    With ordered levels the decision rises with y, so a state reaches every
    level when the rails decide 0 and 3.
    """
    while True:
        coef = random_set(rng, mode=mode)
        coef = replace(coef, h1=int(rng.integers(-60, 61)),
                       h2=int(rng.integers(-40, 41)), a=int(rng.integers(0, 65)))
        if all(decide(Y_MIN, coef, state >> 2, state & 3)[0] == 0
               and decide(Y_MAX, coef, state >> 2, state & 3)[0] == 3
               for state in range(16)):
            return coef


def uniform_y(rng, length):
    return rng.integers(Y_MIN, Y_MAX + 1, length)


def channel_y(rng, coef, seed, length, noise=40):
    """PAM4 symbols through the set's own feedback, with noise."""
    table = feedback_table(coef)
    symbols = rng.integers(0, 4, length)
    first = np.concatenate(([seed[0]], symbols[:-1]))
    second = np.concatenate(([seed[1], seed[0]], symbols[:-2]))
    clean = (np.array(coef.level)[symbols]
             + np.array(table, dtype=np.int64)[4 * first + second])
    noisy = clean + rng.integers(-noise, noise + 1, length)
    return np.clip(noisy, Y_MIN, Y_MAX)


def near_threshold(rng, coef, first, second):
    """A sample within one LSB of a threshold for (d(n-1), d(n-2))."""
    k = int(rng.integers(0, 3))
    # 2 (y - F) >= U meets the threshold at y = F + ceil(U / 2)
    edge = feedback_table(coef)[4 * first + second] + (thresholds(coef)[k] + 1) // 2
    return int(np.clip(edge + int(rng.integers(-1, 2)), Y_MIN, Y_MAX))


def edge_y(rng, coef, seed, length):
    """Every symbol within one LSB of a threshold of its serial state."""
    out = np.zeros(length, dtype=np.int64)
    first, second = seed
    for index in range(length):
        out[index] = near_threshold(rng, coef, first, second)
        decision, _ = decide(int(out[index]), coef, first, second)
        first, second = decision, first
    return out


def seed_sensitive_y(rng, coef, seed, length):
    """Word whose first two symbols sit on thresholds of the carried seed."""
    y = uniform_y(rng, length)
    first, second = seed
    y[0] = near_threshold(rng, coef, first, second)
    decision, _ = decide(int(y[0]), coef, first, second)
    y[1] = near_threshold(rng, coef, decision, first)
    return y


def ending_in(rng, coef, seed, last, length):
    """Channel-like word whose last two decisions are last = (d(N-1), d(N-2))."""
    values = range(Y_MIN, Y_MAX + 1, 3)
    for _ in range(200):
        y = channel_y(rng, coef, seed, length, noise=20)
        decisions, _ = serial_dfe(y[:-2], coef, seed)
        first, second = decisions[-1], decisions[-2]
        ahead = [value for value in values
                 if decide(value, coef, first, second)[0] == last[1]]
        if not ahead:
            continue
        y[-2] = ahead[int(rng.integers(0, len(ahead)))]
        final = [value for value in values
                 if decide(value, coef, last[1], first)[0] == last[0]]
        if final:
            y[-1] = final[int(rng.integers(0, len(final)))]
            return y
    return None


# =============================================================================
# Bench
# =============================================================================
@dataclass
class Entry(WordEntry):
    seed: tuple = (0, 0)
    err: np.ndarray = None
    rate: int = RATE_R106


class Bench(WordBench):
    """Drives nt_lbdfe_tb one cycle at a time and scores every output.

    The set of a word is chosen one step ahead, because the design takes it
    on i_coef_next in the cycle before the word. The rate is held through a
    case and changes only in a reset cycle. The expected word is the serial
    DFE over the whole word from the seed, which in R106 continues over the
    upper half as the unit document gives, and the seed of the next word is
    the last active pair.
    """

    def __init__(self, dut, test, seed, max_cycles, rate):
        super().__init__(dut, test, seed, max_cycles)
        self.n_sym = len(dut.i_y) // Y_BITS
        self.rate = rate
        self.model_seed = (0, 0)
        self.words = 0
        self.seeds_seen = set()
        self.half_pairs_seen = set()
        self.rate_changes = 0
        # With one_tap set, the expected decisions of a word whose set has
        # h2 = 0 come from the one-tap DFE
        self.one_tap = False
        self.one_tap_words = 0

    @property
    def active(self):
        return self.n_sym if self.rate == RATE_R212 else self.n_sym // 2

    def word_text(self, entry):
        return (f" (word of cycle {entry.cycle}, {RATE_NAMES[entry.rate]},"
                f" set {describe_set(entry.coef)}, seed {entry.seed})")

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def drive_idle(self):
        super().drive_idle()
        self.dut.i_rate.value = self.rate

    def inactive_y(self):
        """Upper half of an R106 word: uniform, or at one rail."""
        length = self.n_sym - self.active
        if self.rng.random() < 0.2:
            return np.full(length, int(self.rng.choice([Y_MIN, Y_MAX])))
        return uniform_y(self.rng, length)

    async def step(self, y=None, valid=True, reset=False, next_coef=None, rate=None):
        """Drive one word.

        y may be a function of (seed, set, length) that gives the active
        symbols. A word of the active length in R106 gets an upper half from
        inactive_y. rate changes the rate and needs reset.
        """
        await self.next_cycle()
        if self.cycle > 0:
            self.check_outputs()
        if rate is not None and rate != self.rate:
            if not reset:
                self.fail("rate change", "in a reset cycle", "outside reset")
            self.rate = rate
            self.rate_changes += 1

        coef = self.coef
        if callable(y):
            y = y(self.model_seed, coef, self.active)
        if y is None:
            y = uniform_y(self.rng, self.active)
        y = np.asarray(y, dtype=np.int64)
        if len(y) < self.n_sym:
            y = np.concatenate((y, self.inactive_y()))
        entry = Entry(self.cycle, reset, bool(valid) and not reset, y, coef, rate=self.rate)
        if reset:
            self.model_seed = (0, 0)
        elif valid:
            entry.seed = self.model_seed
            decisions, errors = serial_dfe(y, coef, self.model_seed)
            if self.one_tap and coef.h2 == 0:
                decisions = serial_one_tap(y, coef, self.model_seed[0])
                self.one_tap_words += 1
            entry.dec = np.array(decisions, dtype=np.int64)
            entry.err = np.array(errors, dtype=np.int64)
            self.seeds_seen.add(self.model_seed)
            half = self.n_sym // 2
            self.half_pairs_seen.add((int(entry.dec[half - 1]), int(entry.dec[half - 2])))
            last = self.active
            self.model_seed = (int(entry.dec[last - 1]), int(entry.dec[last - 2]))
            self.words += 1
        self.remember(entry)

        if next_coef is not None:
            self.coef = next_coef
        self.drive_word(y, valid, reset)
        self.dut.i_rate.value = self.rate

    async def run(self, count, y=None, valid_prob=1.0, sets=None):
        """count words; sets is a function giving the next set, or None."""
        for _ in range(count):
            valid = self.rng.random() < valid_prob
            next_coef = sets(self.rng) if sets is not None else None
            await self.step(y=y, valid=valid, next_coef=next_coef)

    async def flush(self):
        for _ in range(ERR_LATENCY + 1):
            await self.step(valid=False)

    # -------------------------------------------------------------------------
    # Stimulus of the bench's generator
    # -------------------------------------------------------------------------
    def channel(self, noise=40):
        return lambda seed, coef, length: channel_y(self.rng, coef, seed, length, noise)

    def edges(self):
        return lambda seed, coef, length: edge_y(self.rng, coef, seed, length)

    def seed_sensitive(self):
        return lambda seed, coef, length: seed_sensitive_y(self.rng, coef, seed, length)

    # -------------------------------------------------------------------------
    # Scoreboard
    # -------------------------------------------------------------------------
    def compare_word(self, name, seen_word, expected, width, entry,
                     signed=False):
        wanted = pack(expected, width)
        if seen_word == wanted:
            return
        seen = unpack(seen_word, width, self.n_sym, signed=signed)
        symbol = int(np.flatnonzero(seen != np.asarray(expected))[0])
        part = "active" if entry.rate == RATE_R212 or symbol < self.n_sym // 2 else "upper half"
        low = max(symbol - 3, 0)
        self.fail(f"{name} symbol {symbol}, {part} (y[{low}..{symbol}] = "
                  f"{entry.y[low:symbol + 1].tolist()})",
                  int(expected[symbol]), int(seen[symbol]), entry)

    def check_outputs(self):
        dut = self.dut
        dec_word = self.word_out(DEC_LATENCY)
        err_word = self.word_out(ERR_LATENCY)

        dec_valid = int(dut.o_dec_valid.value)
        if dec_valid != int(dec_word is not None):
            self.fail("o_dec_valid", int(dec_word is not None), dec_valid)
        mode = int(dut.o_dec_mode.value)
        wanted_mode = dec_word.coef.mode if dec_word is not None else MODE_DFE
        if mode != wanted_mode:
            self.fail("o_dec_mode", wanted_mode, mode, dec_word)
        if dec_word is not None:
            self.compare_word("o_dec", dut.o_dec.value.to_unsigned(),
                              dec_word.dec, 2, dec_word)

        err_valid = int(dut.o_err_valid.value)
        if err_valid != int(err_word is not None):
            self.fail("o_err_valid", int(err_word is not None), err_valid)
        if err_word is not None:
            self.compare_word("o_err", dut.o_err.value.to_unsigned(),
                              err_word.err, 12, err_word, signed=True)
            self.compare_word("o_err_dec", dut.o_err_dec.value.to_unsigned(),
                              err_word.dec, 2, err_word)
            self.compare_word("o_err_y", dut.o_err_y.value.to_unsigned(),
                              err_word.y, 10, err_word, signed=True)
            seen_coef = dut.o_err_coef.value.to_unsigned()
            if seen_coef != pack_coef(err_word.coef):
                self.fail("o_err_coef", hex(pack_coef(err_word.coef)),
                          hex(seen_coef), err_word)

        failures = dut.o_sva_failures.value.to_unsigned()
        if failures:
            self.fail("concurrent assertions in nt_lbdfe_tb", 0, failures)

    def finish(self, minimum_words):
        if self.words < minimum_words:
            self.fail("valid words driven", f">= {minimum_words}", self.words)

    def finish_pairs(self):
        missing = [pair for pair in PAIRS if pair not in self.seeds_seen]
        if missing:
            self.fail("seed pairs carried into a word", "all 16", f"missing {missing}")

    def finish_half_pairs(self):
        missing = [pair for pair in PAIRS if pair not in self.half_pairs_seen]
        if missing:
            self.fail("pairs at the end of the lower half", "all 16", f"missing {missing}")


async def started(dut, test, seed, max_cycles, rate):
    """A bench out of reset in the rate of the case."""
    bench = Bench(dut, f"{test}_{RATE_NAMES[rate].lower()}", seed + 100 * rate,
                  max_cycles, rate)
    await bench.start()
    return bench


# =============================================================================
# Cases, each run in both rates
# =============================================================================
async def random_sets_every_word(dut, rate):
    bench = await started(dut, "test_random_sets_every_word", 1101, 1000, rate)
    await bench.run(300, sets=any_set)
    await bench.run(300, sets=any_set, y=bench.channel())
    await bench.flush()
    bench.finish(590)
    bench.finish_pairs()


async def held_sets(dut, rate):
    bench = await started(dut, "test_held_sets", 1102, 1200, rate)
    for index in range(8):
        coef = two_tap_set(bench.rng, mode=index % 2)
        await bench.step(next_coef=coef)
        await bench.run(25, y=bench.channel())
        await bench.run(15, y=bench.edges())
    await bench.flush()
    bench.finish(320)


async def seed_every_pair(dut, rate):
    bench = await started(dut, "test_seed_every_pair", 1103, 3000, rate)
    cases = 0
    for mode in (MODE_DFE, MODE_MLSE):
        for last in PAIRS:
            for gap in (0, 1, 3):
                first = reachable_set(bench.rng, mode)
                second = two_tap_set(bench.rng, mode=mode)
                await bench.step(valid=False, next_coef=first)

                def ending(seed, coef, length, last=last):
                    y = ending_in(bench.rng, coef, seed, last, length)
                    if y is None:
                        bench.fail(f"word ending in pair {last}",
                                   "a reachable pair", describe_set(coef))
                    return y

                await bench.step(y=ending, next_coef=first if gap else second)
                for index in range(gap):
                    await bench.step(valid=False, next_coef=(
                        second if index == gap - 1 else first))
                await bench.step(y=bench.seed_sensitive())
                cases += 1
    await bench.flush()
    if cases != 96:
        bench.fail("seed cases", 96, cases)
    bench.finish_pairs()

    # random words whose first two symbols always depend on the seed
    def both_modes(rng):
        return two_tap_set(rng, ordered=bool(rng.random() < 0.8))

    await bench.run(200, sets=both_modes, valid_prob=0.8, y=bench.seed_sensitive())
    await bench.flush()
    bench.finish(350)


async def max_tap(dut, rate):
    bench = await started(dut, "test_max_tap", 1104, 2400, rate)
    for h1 in (511, -512):
        for h2 in (511, -512, 0):
            for ordered in (True, False):
                coef = replace(random_set(bench.rng, mode=MODE_DFE, ordered=ordered),
                               h1=h1, h2=h2)
                await bench.step(next_coef=coef)
                await bench.run(12)
                await bench.run(12, y=bench.channel())
                await bench.run(12, y=bench.edges())
    for a in (255, 254, 192):
        for outer in (511, -512, 480):
            level = (-abs(outer), -170, 170, min(abs(outer), 511))
            if outer < 0:
                level = (-512, -511, 511, 510)
            coef = CoefSet(mode=MODE_MLSE, a=a, h1=int(bench.rng.integers(-512, 512)),
                           h2=int(bench.rng.choice([-512, 511])), level=level)
            await bench.step(next_coef=coef)
            await bench.run(12)
            await bench.run(12, y=bench.channel())
            await bench.run(12, y=bench.edges())
    await bench.flush()
    bench.finish(500)


async def feedback_past_12_bits(dut, rate):
    bench = await started(dut, "test_feedback_past_12_bits", 1109, 400, rate)
    plain = CoefSet(level=PRESET_LEVELS)
    large = CoefSet(h1=511, h2=200, level=PRESET_LEVELS)
    if feedback_table(large)[15] != 2133:
        bench.fail("serial F(3, 3)", 2133, feedback_table(large)[15])
    word = np.full(bench.active, 200)
    decision, error = decide(200, large, 3, 3)
    if (decision, error) != (0, -1703):
        bench.fail("serial decision and error of y = 200 after (3, 3)", (0, -1703),
                   (decision, error))
    for gap in (0, 2):
        await bench.step(next_coef=plain)
        await bench.step(y=np.full(bench.active, Y_MAX), next_coef=plain if gap else large)
        for index in range(gap):
            await bench.step(valid=False, next_coef=large if index == gap - 1 else plain)
        entry_cycle = bench.cycle + 1
        await bench.step(y=word)
        entry = bench.history[entry_cycle]
        if entry.seed != (3, 3) or int(entry.dec[0]) != 0 or int(entry.err[0]) != -1703:
            bench.fail("expected first symbol after seed (3, 3)", "(3, 3), 0, -1703",
                       (entry.seed, int(entry.dec[0]), int(entry.err[0])))
    for h1, h2 in ((511, 511), (-512, -512), (511, -512), (-512, 511), (511, 200)):
        coef = replace(large, h1=h1, h2=h2)
        await bench.step(next_coef=plain)
        await bench.step(y=np.full(bench.active, Y_MAX), next_coef=coef)
        await bench.run(6)
        await bench.step(next_coef=plain)
        await bench.step(y=np.full(bench.active, Y_MIN), next_coef=coef)
        await bench.run(6)
    await bench.flush()
    bench.finish(80)


async def h2_zero_one_tap(dut, rate):
    bench = await started(dut, "test_h2_zero_one_tap", 1110, 800, rate)
    bench.one_tap = True

    def one_tap_set(rng):
        return random_set(rng, ordered=bool(rng.random() < 0.8))

    await bench.run(220, sets=one_tap_set, valid_prob=0.9)
    await bench.run(220, sets=one_tap_set, valid_prob=0.9, y=bench.channel())
    await bench.run(100, sets=one_tap_set, y=bench.edges())
    await bench.flush()
    if bench.one_tap_words < 450:
        bench.fail("words scored against the one-tap DFE", ">= 450", bench.one_tap_words)
    bench.finish(450)


async def levels_out_of_order(dut, rate):
    bench = await started(dut, "test_levels_out_of_order", 1105, 1200, rate)
    directed = [(504, 168, -168, -504), (0, 0, 0, 0), (100, 100, -100, -100),
                (-168, -504, 504, 168), (511, -512, 511, -512),
                (-512, -512, 511, 511)]
    for level in directed:
        for mode in (MODE_DFE, MODE_MLSE):
            coef = CoefSet(mode=mode, h1=int(bench.rng.integers(-512, 512)),
                           h2=int(bench.rng.integers(-512, 512)),
                           a=int(bench.rng.integers(0, 256)), level=level)
            await bench.step(next_coef=coef)
            await bench.run(8)
            await bench.run(8, y=bench.edges())
    await bench.run(300, sets=lambda rng: two_tap_set(rng, ordered=False))
    await bench.flush()
    bench.finish(480)


async def rail_case(dut, rate):
    bench = await started(dut, "test_rail_case", 1106, 400, rate)
    rail = CoefSet(h1=150, level=(-300, -100, 100, 300))
    await bench.step(next_coef=rail)

    # +511 after a +3 decision slices as +1, -512 after a 0 slices as -1
    active = bench.active
    await bench.step(y=np.full(active, Y_MAX))
    await bench.step(y=np.full(active, Y_MIN))
    await bench.step(y=np.resize([Y_MAX, Y_MAX, Y_MIN, Y_MIN], active))
    seen = set()
    for _ in range(60):
        choice = bench.rng.choice([Y_MIN, Y_MAX, -450, 450, 0], active)
        await bench.step(y=choice)
        entry = bench.history[bench.cycle]
        seen |= {(int(entry.dec[index - 1]), int(entry.y[index]),
                  int(entry.dec[index])) for index in range(1, active)}
    await bench.flush()

    for case in ((3, Y_MAX, 2), (0, Y_MIN, 1)):
        if case not in seen:
            bench.fail("rail case in the last words", case, "not driven")
    bench.finish(60)


async def valid_gaps(dut, rate):
    bench = await started(dut, "test_valid_gaps", 1107, 1400, rate)
    for idle in range(6):
        await bench.run(idle, valid_prob=0.0)
        await bench.step(y=bench.seed_sensitive(), next_coef=two_tap_set(bench.rng))
        await bench.run(20, valid_prob=0.5, sets=two_tap_set, y=bench.seed_sensitive())
        await bench.step(reset=True)
    await bench.run(400, valid_prob=0.7, sets=two_tap_set, y=bench.channel())
    for gap in (7, 13, 31):
        await bench.run(gap, valid_prob=0.0)
        await bench.run(10, y=bench.seed_sensitive())
    await bench.flush()
    bench.finish(330)


async def reset_mid_traffic(dut, rate):
    bench = await started(dut, "test_reset_mid_traffic", 1108, 1600, rate)
    for length in (1, 2, 3):
        for distance in range(1, ERR_LATENCY + 2):
            await bench.run(8, sets=two_tap_set, y=bench.channel())
            await bench.run(distance, sets=two_tap_set)
            for _ in range(length):
                await bench.step(reset=True, next_coef=two_tap_set(bench.rng))
            # first word after reset must use the seed pair (0, 0)
            await bench.step(y=bench.seed_sensitive(), next_coef=two_tap_set(bench.rng))
            await bench.run(4, sets=two_tap_set)
    await bench.flush()
    bench.finish(280)


async def half_seam(dut, rate):
    """Every pair at the end of the lower half, carried into the upper half."""
    bench = await started(dut, "test_half_seam", 1111, 1000, rate)
    half = bench.n_sym // 2
    for mode in (MODE_DFE, MODE_MLSE):
        for last in PAIRS:
            coef = reachable_set(bench.rng, mode)
            await bench.step(valid=False, next_coef=coef)

            # lower half ends in the pair, the upper half starts on thresholds of it
            def seam(seed, coef, length, last=last):
                lower = ending_in(bench.rng, coef, seed, last, half)
                if lower is None:
                    bench.fail(f"half ending in pair {last}", "a reachable pair",
                               describe_set(coef))
                return np.concatenate((lower, seed_sensitive_y(bench.rng, coef, last, half)))

            await bench.step(y=seam)
            await bench.step(y=bench.seed_sensitive())
    await bench.flush()
    bench.finish_half_pairs()

    # every symbol of the whole word on a threshold, across the seam
    def whole_edges(seed, coef, length):
        return edge_y(bench.rng, coef, seed, bench.n_sym)

    for index in range(4):
        await bench.step(next_coef=two_tap_set(bench.rng, mode=index % 2))
        await bench.run(30, y=whole_edges)
    await bench.flush()
    bench.finish(150)


# =============================================================================
# Test cases
# =============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_sets_every_word_r106(dut):
    """Uniform and channel words with a new set and mode on every word, R106."""
    await random_sets_every_word(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_sets_every_word_r212(dut):
    """Uniform and channel words with a new set and mode on every word, R212."""
    await random_sets_every_word(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_held_sets_r106(dut):
    """Random sets held for 40 words, both modes, channel and edge words, R106."""
    await held_sets(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_held_sets_r212(dut):
    """Random sets held for 40 words, both modes, channel and edge words, R212."""
    await held_sets(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_seed_every_pair_r106(dut):
    """Every seed pair carried into the next word, across gaps, both modes, R106."""
    await seed_every_pair(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_seed_every_pair_r212(dut):
    """Every seed pair carried into the next word, across gaps, both modes, R212."""
    await seed_every_pair(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_max_tap_r106(dut):
    """h1 and h2 at -512 and 511 together, large a in MLSE mode, R106."""
    await max_tap(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_max_tap_r212(dut):
    """h1 and h2 at -512 and 511 together, large a in MLSE mode, R212."""
    await max_tap(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_feedback_past_12_bits_r106(dut):
    """h1 = 511, h2 = 200: F(3, 3) = 2133, and y = 200 after (3, 3) gives e = -1703, R106."""
    await feedback_past_12_bits(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_feedback_past_12_bits_r212(dut):
    """h1 = 511, h2 = 200: F(3, 3) = 2133, and y = 200 after (3, 3) gives e = -1703, R212."""
    await feedback_past_12_bits(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_h2_zero_one_tap_r106(dut):
    """Sets with h2 = 0 decide as the one-tap DFE, in both modes, R106."""
    await h2_zero_one_tap(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_h2_zero_one_tap_r212(dut):
    """Sets with h2 = 0 decide as the one-tap DFE, in both modes, R212."""
    await h2_zero_one_tap(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_levels_out_of_order_r106(dut):
    """Levels reversed, equal, crossed and random, both modes, R106."""
    await levels_out_of_order(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_levels_out_of_order_r212(dut):
    """Levels reversed, equal, crossed and random, both modes, R212."""
    await levels_out_of_order(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_rail_case_r106(dut):
    """Levels +/-100, +/-300 and h1 = 150 with y at both rails, R106."""
    await rail_case(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_rail_case_r212(dut):
    """Levels +/-100, +/-300 and h1 = 150 with y at both rails, R212."""
    await rail_case(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_valid_gaps_r106(dut):
    """Invalid words after reset and between words leave the seed alone, R106."""
    await valid_gaps(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_valid_gaps_r212(dut):
    """Invalid words after reset and between words leave the seed alone, R212."""
    await valid_gaps(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic_r106(dut):
    """Resets of one to three cycles with words at every pipeline stage, R106."""
    await reset_mid_traffic(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic_r212(dut):
    """Resets of one to three cycles with words at every pipeline stage, R212."""
    await reset_mid_traffic(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_half_seam_r106(dut):
    """Every pair at the end of the lower half and edge words across it, R106."""
    await half_seam(dut, RATE_R106)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_half_seam_r212(dut):
    """Every pair at the end of the lower half and edge words across it, R212."""
    await half_seam(dut, RATE_R212)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_rate_change_in_reset(dut):
    """The rate changes in the first or last cycle of resets with words in every stage."""
    bench = await started(dut, "test_rate_change_in_reset", 1112, 1600, RATE_R106)
    for length in (1, 2, 3):
        for distance in range(1, ERR_LATENCY + 2):
            new_rate = RATE_R212 if bench.rate == RATE_R106 else RATE_R106
            await bench.run(8, sets=two_tap_set, y=bench.channel())
            await bench.run(distance, sets=two_tap_set, y=bench.seed_sensitive())
            for cycle in range(length):
                change = cycle == 0 if distance % 2 else cycle == length - 1
                await bench.step(reset=True, next_coef=two_tap_set(bench.rng),
                                 rate=new_rate if change else None)
            # the first word of the new rate starts from the seed pair (0, 0)
            await bench.step(y=bench.seed_sensitive(), next_coef=two_tap_set(bench.rng))
            await bench.run(6, sets=two_tap_set, y=bench.seed_sensitive())
    await bench.flush()
    if bench.rate_changes != 18:
        bench.fail("rate changes in reset", 18, bench.rate_changes)
    bench.finish(300)
