# =============================================================================
# nt_ref.py : bit-accurate transaction model of the lane
# =============================================================================

import os
from dataclasses import dataclass, replace
from functools import lru_cache

import numpy as np

from nt_ref_mlse import MlseDetector
from nt_ref_slice import IDLE_CONTROL, SliceBanks

# =============================================================================
# Sizes, latencies and codes
# =============================================================================
# NT_N_SYM is the port word of the build (N_SYM parameter). A lane model runs
# on the active symbols of its rate, the lower half of the word in R106.
N_SYM = int(os.environ.get("NT_N_SYM", "320"))
N_SLICE = 32
N_TAPS = 24
SEG = 8
BLK = 16
N_BITS = 2 * N_SYM
# active word of a lane in R106, the default rate
N_ACT = N_SYM // 2
N_ACT_BITS = 2 * N_ACT

RATE_R106 = 0
RATE_R212 = 1
RATES = (RATE_R106, RATE_R212)
RATE_NAMES = ("R106", "R212")

MODE_DFE = 0
MODE_MLSE = 1

SRC_HOST = 0
SRC_PRBS15 = 1
SRC_PRBS31 = 2
SRC_ZERO = 3

LAT_RXFE = 3
LAT_FFE = 6
LAT_DFE = 4
LAT_DFE_ERR = LAT_DFE + 1
LAT_MLSE = 10
LAT_DEC = 1
LAT_TX = 3

# ADC word presented in cycle t reaches the decoder input in cycle t + depth
DFE_DEPTH = LAT_RXFE + LAT_FFE + LAT_DFE
MLSE_DEPTH = LAT_RXFE + LAT_FFE + LAT_MLSE
SEAM_D = MLSE_DEPTH - DFE_DEPTH

SYMBOL_VALUE = np.array([-3, -1, 1, 3], dtype=np.int64)

# Gray code b1 b0 = 00, 01, 11, 10 for symbols 0..3 (its own inverse)
GRAY = np.array([0, 1, 3, 2], dtype=np.int64)

RESET_LEVELS = (-504, -168, 168, 504)


# =============================================================================
# Arithmetic
# =============================================================================
def rnd(value, shift):
    """Round half away from zero of value / 2**shift (arrays or ints)."""
    if shift == 0:
        return value
    half = 1 << (shift - 1)
    if isinstance(value, np.ndarray):
        return np.where(value < 0, value + half - 1, value + half) >> shift
    if value < 0:
        return (value + half - 1) >> shift
    return (value + half) >> shift


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if isinstance(value, np.ndarray):
        return np.clip(value, low, high)
    return min(max(value, low), high)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# =============================================================================
# Rates
# =============================================================================
def active_symbols(rate, n_sym=N_SYM):
    """Active symbols of a word of n_sym in a rate."""
    if rate not in RATES:
        raise ValueError(f"unknown rate {rate}")
    return n_sym if rate == RATE_R212 else n_sym // 2


def rate_shift(rate):
    """Left shift of a per-symbol threshold against a sum over a word."""
    return 1 if rate == RATE_R212 else 0


def to_port(values, n_sym=N_SYM):
    """An active word placed in the lower symbols of a port word of zeros."""
    values = np.asarray(values)
    port = np.zeros(n_sym, dtype=values.dtype)
    port[:len(values)] = values
    return port


def active_part(values, count):
    """The lower count elements of a port or active word."""
    values = np.asarray(values)
    if len(values) < count:
        raise ValueError(f"word of {len(values)} shorter than {count}")
    return values[:count]


# =============================================================================
# Word packing (element 0 in the least significant bits)
# =============================================================================
def pack(values, width):
    mask = (1 << width) - 1
    word = 0
    for index, value in enumerate(np.asarray(values).tolist()):
        word |= (int(value) & mask) << (width * index)
    return word


def unpack(word, width, count, signed=False):
    word = int(word)
    mask = (1 << width) - 1
    raw = [(word >> (width * index)) & mask for index in range(count)]
    if signed:
        raw = [to_signed(value, width) for value in raw]
    return np.array(raw, dtype=np.int64)


def pack_bits(bits):
    return int.from_bytes(np.packbits(np.asarray(bits, dtype=np.uint8),
                                      bitorder="little").tobytes(), "little")


def unpack_bits(word, count=N_BITS):
    raw = int(word).to_bytes((count + 7) // 8, "little")
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
    return bits[:count].astype(np.uint8)


# =============================================================================
# Symbols and bits
# =============================================================================
def bits_to_symbols(bits):
    bits = np.asarray(bits, dtype=np.int64)
    return GRAY[2 * bits[1::2] + bits[0::2]]


def symbols_to_bits(symbols):
    value = GRAY[np.asarray(symbols, dtype=np.int64)]
    bits = np.empty(2 * len(value), dtype=np.uint8)
    bits[0::2] = value & 1
    bits[1::2] = value >> 1
    return bits


def precode(gray, carry):
    """p(n) = (g(n) - p(n-1)) mod 4 as a prefix sum. Returns (p, carry)."""
    gray = np.asarray(gray, dtype=np.int64)
    sign = np.where(np.arange(len(gray)) % 2 == 0, 1, -1)
    alternate = -carry + np.cumsum(sign * gray)
    symbols = (sign * alternate) % 4
    return symbols, int(symbols[-1])


def decode_precode(symbols, carry):
    """g(n) = (q(n) + q(n-1)) mod 4. Returns (g, carry)."""
    symbols = np.asarray(symbols, dtype=np.int64)
    previous = np.concatenate(([carry], symbols[:-1]))
    return (symbols + previous) % 4, int(symbols[-1])


# =============================================================================
# PRBS generators
# =============================================================================
class Prbs:
    """s(n) = s(n-LONG) xor s(n-SHORT), started from all ones."""

    TAPS = {15: (15, 14), 31: (31, 28)}

    def __init__(self, order):
        self.long, self.short = self.TAPS[order]
        self.history = np.ones(self.long, dtype=np.uint8)

    def next_bits(self, count=N_ACT_BITS):
        buffer = np.concatenate((self.history,
                                 np.zeros(count, dtype=np.uint8)))
        start = self.long
        end = start + count
        while start < end:
            stop = min(start + self.short, end)
            buffer[start:stop] = (buffer[start - self.long:stop - self.long]
                                  ^ buffer[start - self.short:stop - self.short])
            start = stop
        self.history = buffer[-self.long:].copy()
        return buffer[self.long:].copy()


# =============================================================================
# Coefficient set
# =============================================================================
@dataclass(frozen=True)
class CoefSet:
    mode: int = MODE_DFE
    main_pos: int = 0
    ffe: tuple = (128,) + (0,) * (N_TAPS - 1)
    h1: int = 0
    a: int = 0
    level: tuple = RESET_LEVELS
    vga: int = 32
    ctle: int = 0
    h2: int = 0

    def with_main(self, main_pos, gain=128):
        taps = [0] * N_TAPS
        taps[main_pos] = gain
        return replace(self, main_pos=main_pos, ffe=tuple(taps))

    def bank_words(self):
        """The 32 bank registers in bank order."""
        words = [tap & 0x3FF for tap in self.ffe]
        words.append((self.h1 & 0x3FF) | ((self.h2 & 0x3FF) << 16))
        words.append(self.a & 0xFF)
        words.extend(level & 0x3FF for level in self.level)
        words.append((self.vga & 0x3F) | ((self.ctle & 0xF) << 8))
        words.append((self.main_pos & 0x7) | ((self.mode & 1) << 8))
        return words

    @classmethod
    def from_bank_words(cls, words):
        return cls(mode=(words[31] >> 8) & 1,
                   main_pos=words[31] & 0x7,
                   ffe=tuple(to_signed(word, 10) for word in words[:N_TAPS]),
                   h1=to_signed(words[24], 10),
                   h2=to_signed(words[24] >> 16, 10),
                   a=words[25] & 0xFF,
                   level=tuple(to_signed(word, 10) for word in words[26:30]),
                   vga=words[30] & 0x3F,
                   ctle=(words[30] >> 8) & 0xF)

    @classmethod
    def random(cls, rng, mode=MODE_DFE, main_pos=None, tap_scale=24,
               level_spread=None, with_h2=False):
        """Random legal set: main tap near unity at m, small side taps.

        h2 is drawn last and only with with_h2, so the draws of a seed
        without it stay as they were.
        """
        if main_pos is None:
            main_pos = int(rng.integers(0, 8))
        taps = rng.integers(-tap_scale, tap_scale + 1, N_TAPS)
        taps[main_pos] = rng.integers(96, 160)
        if level_spread is None:
            outer = int(rng.integers(300, 510))
            inner = int(rng.integers(60, outer - 60))
            level = (-outer + int(rng.integers(-8, 9)),
                     -inner + int(rng.integers(-8, 9)),
                     inner + int(rng.integers(-8, 9)),
                     outer + int(rng.integers(-8, 9)))
        else:
            level = tuple(int(v) for v in rng.integers(-512, 512, 4))
        coef = cls(mode=mode, main_pos=main_pos,
                   ffe=tuple(int(t) for t in taps),
                   h1=int(rng.integers(-512, 512)),
                   a=int(rng.integers(0, 256)),
                   level=level,
                   vga=int(rng.integers(0, 64)),
                   ctle=int(rng.integers(0, 16)))
        if with_h2:
            coef = replace(coef, h2=int(rng.integers(-512, 512)))
        return coef


# Reset set: long-reach preset, the rounded MMSE set of the 25 dB channel class
# at CTLE 8 and VGA 32. The dataclass defaults above are the near-end loopback
# set, which a host commits for loopback.
RESET_SET = CoefSet(
    main_pos=1,
    ffe=(2, -25, 215, 47, -57, -2, -11, -5, -4, -3, -3, -2, -2, -1, -1, -1,
         -1, -1, -1, -1, -1, -1, 0, -1),
    h1=51, a=172, level=(-230, -77, 77, 230), vga=32, ctle=8)
LOOPBACK_SET = CoefSet()

# Channel-class presets of the bring-up ladder, in ladder order. P1 and P2 are
# the rounded MMSE sets of the 20 and 15 dB classes at VGA 32 and the CTLE code
# of highest unbiased SNR, each with the VGA target of its class.
PRESET_20DB = CoefSet(
    main_pos=1,
    ffe=(1, -13, 162, 46, -25, -5, -7, -5, -3, -3, -2, -2, -1, -1, -1, -1,
         -1, -1, -1, -1, -1, 0, 0, -1),
    h1=46, a=146, level=(-243, -81, 81, 243), vga=32, ctle=8)
PRESET_15DB = CoefSet(
    main_pos=0,
    ffe=(-5, 121, 36, -9, -4, -4, -3, -2, -2, -1, -1, -1, -1, -1, -1, 0,
         0, 0, 0, 0, 0, 0, 0, 0),
    h1=39, a=114, level=(-265, -88, 88, 265), vga=32, ctle=7)
PRESETS = (RESET_SET, PRESET_20DB, PRESET_15DB)
PRESET_TARGETS = (26, 33, 47)
PRESET_LOSS_DB = (25.0, 20.0, 15.0)

# R212 reset set and ladder, solved in the same way for the same classes at
# 53.125 GHz, with the noise of the R212 DFE operating point
RESET_SET_R212 = CoefSet(
    main_pos=1,
    ffe=(3, -27, 206, 46, -54, 0, -10, -5, -4, -3, -2, -2, -1, -1, -1, -1,
         -1, -1, -1, -1, -1, -1, 0, -1),
    h1=52, a=174, level=(-229, -76, 76, 229), vga=32, ctle=8)
PRESET_20DB_R212 = CoefSet(
    main_pos=1,
    ffe=(1, -13, 161, 54, -20, -2, -6, -4, -3, -3, -2, -2, -1, -1, -1, -1,
         -1, -1, -1, -1, -1, 0, 0, -1),
    h1=48, a=151, level=(-242, -81, 81, 242), vga=32, ctle=9)
PRESET_15DB_R212 = CoefSet(
    main_pos=1,
    ffe=(0, -6, 117, 36, -9, -3, -4, -3, -2, -2, -1, -1, -1, -1, -1, 0,
         0, 0, 0, 0, 0, 0, 0, 0),
    h1=40, a=118, level=(-262, -87, 87, 262), vga=32, ctle=7)
PRESETS_R212 = (RESET_SET_R212, PRESET_20DB_R212, PRESET_15DB_R212)
PRESET_TARGETS_R212 = (27, 32, 48)

# indexed by rate
RESET_SETS = (RESET_SET, RESET_SET_R212)
PRESET_LADDERS = (PRESETS, PRESETS_R212)
PRESET_TARGET_LADDERS = (PRESET_TARGETS, PRESET_TARGETS_R212)


def next_preset(index):
    """Index of the preset that a load brings after preset index."""
    return (index + 1) % len(PRESETS)

# coef_t bit positions, element 0 of every array in the low bits
COEF_LEVEL_LSB = 0
COEF_A_LSB = 40
COEF_H2_LSB = 48
COEF_H1_LSB = 58
COEF_FFE_LSB = 68
COEF_MAIN_LSB = 308
COEF_MODE_LSB = 311


def pack_coef(coef):
    """A set as the coef_t word of a unit port."""
    word = pack(coef.level, 10) << COEF_LEVEL_LSB
    word |= (coef.a & 0xFF) << COEF_A_LSB
    word |= (coef.h2 & 0x3FF) << COEF_H2_LSB
    word |= (coef.h1 & 0x3FF) << COEF_H1_LSB
    word |= pack(coef.ffe, 10) << COEF_FFE_LSB
    word |= (coef.main_pos & 0x7) << COEF_MAIN_LSB
    word |= (coef.mode & 1) << COEF_MODE_LSB
    return word


@lru_cache(maxsize=4096)
def feedback(coef):
    """F(p1, p2) of the set, indexed [p1][p2], exact (s13)."""
    if coef.mode == MODE_DFE:
        return tuple(tuple(coef.h1 * int(s1) + coef.h2 * int(s2)
                           for s2 in SYMBOL_VALUE) for s1 in SYMBOL_VALUE)
    return tuple((rnd(coef.a * level, 8),) * 4 for level in coef.level)


def seed_pair(seed):
    """(d(-1), d(-2)) of a word. A lone decision is taken as (d, 0)."""
    if isinstance(seed, (tuple, list, np.ndarray)):
        return int(seed[0]), int(seed[1])
    return int(seed), 0


def next_seed(decisions, seed):
    """Seed pair of the next word: the last two decisions of this one."""
    if len(decisions) >= 2:
        return int(decisions[-1]), int(decisions[-2])
    return int(decisions[-1]), seed_pair(seed)[0]


# =============================================================================
# Coefficient banks
# =============================================================================
BANK_MASKS = ([0x3FF] * N_TAPS + [0x3FF03FF, 0xFF] + [0x3FF] * 4
              + [0xF3F, 0x107])

# A commit whose access phase is in cycle t changes the banks at the end of
# cycle t + 1, so the ADC word presented in cycle t + 2 is the first to use it.
COMMIT_DELAY = 2


def live_load(coef):
    """The set a load puts in force: an MLSE set with h2 not zero is held in
    DFE mode with the MLSE mode pending (section Detector mode change). With
    the loops off, h2 never steps, so the set stays in DFE mode."""
    if coef.mode == MODE_MLSE and coef.h2 != 0:
        return replace(coef, mode=MODE_DFE)
    return coef


class Banks:
    """Shadow bank as written over APB, and the live and committed sets by
    cycle. A commit copies the committed set, as committed, to last-good."""

    def __init__(self, rate=RATE_R106):
        self.reset(rate)

    def reset(self, rate=RATE_R106):
        self.rate = rate
        reset_set = RESET_SETS[rate]
        self.shadow = RESET_SET.bank_words()
        self.committed = reset_set
        self.changes = [(0, reset_set)]
        self.commits = [(0, reset_set)]

    def restart(self, rate, cycle):
        """Rate change: from cycle on, committed and live hold the reset set
        of the new rate. The shadow bank is kept."""
        self.rate = rate
        reset_set = RESET_SETS[rate]
        self.committed = reset_set
        self.changes.append((cycle, reset_set))
        self.commits.append((cycle, reset_set))

    def write_shadow(self, index, value, strobe=0xF):
        lanes = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        merged = (self.shadow[index] & ~lanes) | (value & lanes)
        self.shadow[index] = merged & BANK_MASKS[index]

    def write_set(self, coef):
        self.shadow = list(coef.bank_words())

    def commit(self, access_cycle):
        self.committed = CoefSet.from_bank_words(self.shadow)
        self.changes.append((access_cycle + COMMIT_DELAY, live_load(self.committed)))
        self.commits.append((access_cycle + COMMIT_DELAY, self.committed))

    def live_at(self, cycle):
        return in_force(self.changes, cycle)

    def committed_at(self, cycle):
        return in_force(self.commits, cycle)


def in_force(changes, cycle):
    coef = changes[0][1]
    for start, value in changes:
        if cycle >= start:
            coef = value
    return coef


# =============================================================================
# Receive front end and FFE
# =============================================================================
def rxfe_correct(samples, offsets, gains):
    samples = np.asarray(samples, dtype=np.int64)
    member = np.arange(len(samples)) % N_SLICE
    product = (4 * samples - offsets[member]) * gains[member]
    return sat(rnd(product, 11), 8)


def ffe_word(corrected, tail, taps):
    """FFE outputs of one word and the new tail of 23 samples."""
    extended = np.concatenate((tail, np.asarray(corrected, dtype=np.int64)))
    total = np.convolve(extended, np.asarray(taps, dtype=np.int64), "valid")
    return sat(rnd(total, 5), 10), extended[-(N_TAPS - 1):].copy()


# =============================================================================
# DFE (serial reference)
# =============================================================================
def dfe_serial(y, coef, seed):
    """Serial one-symbol-at-a-time DFE. Returns (decisions, errors)."""
    fb = feedback(coef)
    level = coef.level
    t1 = level[0] + level[1]
    t2 = level[1] + level[2]
    t3 = level[2] + level[3]
    decisions = []
    errors = []
    p1, p2 = seed_pair(seed)
    for sample in np.asarray(y).tolist():
        offset = sample - fb[p1][p2]
        doubled = 2 * offset
        decision = (doubled >= t1) + (doubled >= t2) + (doubled >= t3)
        errors.append(min(max(offset - level[decision], -2048), 2047))
        decisions.append(decision)
        p1, p2 = decision, p1
    return (np.array(decisions, dtype=np.int64),
            np.array(errors, dtype=np.int64))


# =============================================================================
# DFE (word at a time)
# =============================================================================
# state s = 4 d(n-1) + d(n-2); a decision d moves it to 4 d + s // 4
STATE_P1 = np.arange(16) // 4
Y_MIN = -512
Y_MAX = 511


# a table holds 16 KB, and an adapting lane makes a new set at every step
@lru_cache(maxsize=1024)
def dfe_tables(coef):
    """Feedback by state, levels and the next state of every y and state."""
    level = np.array(coef.level, dtype=np.int64)
    fb = np.array(feedback(coef), dtype=np.int64).reshape(16)
    thresholds = (level[:-1] + level[1:])[:, None, None]
    offsets = np.arange(Y_MIN, Y_MAX + 1)[:, None] - fb
    decided = (2 * offsets >= thresholds).sum(axis=0)
    next_state = (4 * decided + STATE_P1).astype(np.uint8)
    return fb, level, next_state


def dfe_word(y, coef, seed):
    """dfe_serial of one word, with the comparisons done once per set.

    The next state of every FFE output value and previous pair is a table
    of the set, so only one lookup per symbol is left in the chain.
    """
    y = np.asarray(y, dtype=np.int64)
    if y.size and (y.min() < Y_MIN or y.max() > Y_MAX):
        return dfe_serial(y, coef, seed)
    fb, level, next_state = dfe_tables(coef)
    table = next_state[y - Y_MIN].tobytes()

    # chain of state lookups, 16 entries a symbol
    p1, p2 = seed_pair(seed)
    state = 4 * p1 + p2
    chain = []
    append = chain.append
    for row in range(0, 16 * len(y), 16):
        state = table[row + state]
        append(state)
    states = np.array(chain, dtype=np.int64)
    decisions = states >> 2

    previous = np.concatenate(([4 * p1 + p2], states[:-1]))
    errors = np.minimum(np.maximum(y - fb[previous] - level[decisions], -2048),
                        2047)
    return decisions, errors


# =============================================================================
# Decoder
# =============================================================================
class Decoder:
    def __init__(self):
        self.carry = 0

    def decode(self, decisions, invert, precode_on):
        symbols = np.asarray(decisions, dtype=np.int64)
        if invert:
            symbols = 3 - symbols
        if precode_on:
            gray, _ = decode_precode(symbols, self.carry)
        else:
            gray = symbols
        self.carry = int(symbols[-1])
        return symbols_to_bits(gray)


# =============================================================================
# Transmitter
# =============================================================================
@dataclass
class Ctrl:
    loopback: int = 0
    rx_precode: int = 0
    rx_invert: int = 0
    tx_precode: int = 0
    tx_src: int = SRC_HOST
    fir_pre: int = 0
    fir_main: int = 21
    fir_post1: int = 0
    fir_post2: int = 0

    def ctrl_word(self):
        return (self.loopback | (self.rx_precode << 1) | (self.rx_invert << 2)
                | (self.tx_precode << 3) | (self.tx_src << 4))

    def fir_word(self):
        return ((self.fir_pre & 0x3F) | ((self.fir_main & 0x3F) << 8)
                | ((self.fir_post1 & 0x3F) << 16)
                | ((self.fir_post2 & 0x3F) << 24))

    @classmethod
    def from_words(cls, ctrl_word, fir_word=0x00001500):
        return cls(loopback=ctrl_word & 1,
                   rx_precode=(ctrl_word >> 1) & 1,
                   rx_invert=(ctrl_word >> 2) & 1,
                   tx_precode=(ctrl_word >> 3) & 1,
                   tx_src=(ctrl_word >> 4) & 3,
                   fir_pre=to_signed(fir_word, 6),
                   fir_main=to_signed(fir_word >> 8, 6),
                   fir_post1=to_signed(fir_word >> 16, 6),
                   fir_post2=to_signed(fir_word >> 24, 6))


class Transmitter:
    """Source, Gray map, precoder and FIR, one word per valid cycle.

    take() returns the DAC word of the previous word, because the FIR
    needs the first symbol of the following word.
    """

    def __init__(self, n_bits=N_ACT_BITS):
        self.n_bits = n_bits
        self.prbs15 = Prbs(15)
        self.prbs31 = Prbs(31)
        self.carry = 0
        self.history = np.array([-3, -3], dtype=np.int64)
        self.pending = None
        self.underruns = 0

    def source_bits(self, host_bits, src):
        pattern15 = self.prbs15.next_bits(self.n_bits)
        pattern31 = self.prbs31.next_bits(self.n_bits)
        if src == SRC_PRBS15:
            return pattern15
        if src == SRC_PRBS31:
            return pattern31
        if src == SRC_ZERO:
            return np.zeros(self.n_bits, dtype=np.uint8)
        if host_bits is None:
            self.underruns += 1
            return np.zeros(self.n_bits, dtype=np.uint8)
        return active_part(np.asarray(host_bits, dtype=np.uint8), self.n_bits)

    def take(self, host_bits, ctrl):
        bits = self.source_bits(host_bits, ctrl.tx_src)
        gray = bits_to_symbols(bits)
        if ctrl.tx_precode:
            symbols, self.carry = precode(gray, self.carry)
        else:
            symbols = gray
            self.carry = int(symbols[-1])
        nominal = 2 * symbols - 3

        dac = None
        if self.pending is not None:
            dac = self.fir(self.pending[0], nominal[0], self.pending[1])
        self.pending = (nominal, ctrl)
        return bits, dac

    def fir(self, nominal, next_first, ctrl):
        extended = np.concatenate((self.history, nominal, [next_first]))
        main = extended[2:-1]
        total = (ctrl.fir_pre * extended[3:] + ctrl.fir_main * main
                 + ctrl.fir_post1 * extended[1:-2]
                 + ctrl.fir_post2 * extended[:-3])
        self.history = nominal[-2:].copy()
        return sat(total, 7)


# =============================================================================
# Lane pipeline
# =============================================================================
@dataclass
class DetectorWord:
    index: int
    mode: int
    decisions: np.ndarray


def word_mode(word):
    """A missing or invalid detector word counts as DFE mode."""
    return MODE_DFE if word is None else word.mode


@dataclass
class LaneOutput:
    cycle: int
    tx_ready: int
    dac: np.ndarray
    rx_valid: int
    rx_bits: np.ndarray = None
    rx_index: int = None
    underrun: int = 0


@dataclass
class WordRecord:
    index: int
    coef: CoefSet
    samples: np.ndarray
    corrected: np.ndarray
    y: np.ndarray
    dfe: np.ndarray
    errors: np.ndarray
    seed: tuple
    mlse: np.ndarray = None


class Lane:
    """Cycle-stepped lane from the ports' point of view.

    Cycle 0 ends at the first rising edge with i_rst_n high. Controls and
    the live set are given per cycle, as they stand in that cycle. The lane
    runs on the active symbols of its rate, n_act of a port word of n_sym.
    Words in may be active words or port words, and words out are active.
    """

    def __init__(self, keep_records=True, rate=RATE_R106, n_sym=N_SYM):
        self.keep_records = keep_records
        self.n_sym = n_sym
        self.set_rate(rate)
        self.reset()

    def set_rate(self, rate):
        self.rate = rate
        self.n_act = active_symbols(rate, self.n_sym)
        self.n_bits = 2 * self.n_act
        self.shift = rate_shift(rate)

    def restart(self, rate):
        """Rate change: the lane as after a reset in the new rate. The next
        step() is the cycle of the first receive word of the new rate."""
        self.set_rate(rate)
        self.reset()

    def active(self, word):
        return active_part(word, self.n_act)

    def port(self, word):
        """An active word in the port word, upper symbols zero."""
        return to_port(word, self.n_sym)

    def port_bits(self, bits):
        return to_port(bits, 2 * self.n_sym)

    @property
    def reset_set(self):
        return RESET_SETS[self.rate]

    def reset(self):
        self.slices = SliceBanks(self.n_act)
        self.front = {}
        self.cycle = 0
        self.tx = Transmitter(self.n_bits)
        self.dac_schedule = {}
        self.tx_words = []

        self.tail = np.zeros(N_TAPS - 1, dtype=np.int64)
        self.seed = 0               # d(-1) of the next word
        self.seed_older = 0         # d(-2) of the next word
        self.mlse = MlseDetector()
        self.previous_index = None
        self.dfe_line = {}
        self.mlse_line = {}
        self.decoder = Decoder()
        self.last_path = None
        self.dfe_decoded = None
        self.decoded_any = False
        self.pending_out = (0, None, None)
        self.records = {}
        self.adc_saturated = 0

    @property
    def offsets(self):
        return self.slices.offset

    @property
    def gains(self):
        return self.slices.gain

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def step(self, adc=None, tx_bits=None, ctrl=None, live=None,
             slice_control=IDLE_CONTROL, slice_write=None):
        """slice_write is a SLICE write whose access phase is this cycle."""
        ctrl = ctrl or Ctrl()
        live = live or self.reset_set
        cycle = self.cycle

        # Transmit
        tx_ready = int(cycle >= 1)
        underrun = 0
        if tx_ready:
            before = self.tx.underruns
            bits, dac = self.tx.take(tx_bits, ctrl)
            underrun = self.tx.underruns - before
            self.tx_words.append(bits)
            if dac is not None:
                self.dac_schedule[cycle + LAT_TX - 1] = dac
        dac_out = self.dac_schedule.pop(cycle, None)
        if dac_out is None:
            dac_out = np.zeros(self.n_act, dtype=np.int64)

        # Receive word of this cycle
        if ctrl.loopback:
            samples = 2 * dac_out
        elif adc is None:
            samples = np.zeros(self.n_act, dtype=np.int64)
        else:
            samples = self.active(np.asarray(adc, dtype=np.int64))

        # slice updates at the end of this cycle correct this cycle's word
        front = self.front.pop(cycle - LAT_RXFE, None)
        self.slices.cycle(cycle, front, front is not None, slice_control,
                          slice_write)
        self.receive(cycle, samples, live)

        # Decoder output registered from the previous cycle
        rx_valid, rx_bits, rx_index = self.pending_out
        self.pending_out = self.decode(cycle, ctrl)

        self.cycle += 1
        return LaneOutput(cycle=cycle, tx_ready=tx_ready, dac=dac_out,
                          rx_valid=rx_valid, rx_bits=rx_bits,
                          rx_index=rx_index, underrun=underrun)

    def receive(self, index, samples, coef):
        self.adc_saturated += int(np.count_nonzero((samples == -128)
                                                   | (samples == 127)))
        corrected = rxfe_correct(samples, self.offsets, self.gains)
        self.front[index] = corrected
        y, self.tail = ffe_word(corrected, self.tail, coef.ffe)
        seed = (self.seed, self.seed_older)
        decisions, errors = dfe_word(y, coef, seed)
        self.seed, self.seed_older = next_seed(decisions, seed)
        self.dfe_line[index + DFE_DEPTH] = DetectorWord(index, coef.mode,
                                                        decisions)
        # a DFE-mode word is never taken from the MLSE line, so it is not decided
        decide = self.previous_index is not None and self.previous_mode == MODE_MLSE
        late = self.mlse.push(y, coef, decide)
        if self.previous_index is not None:
            previous = self.previous_index
            self.mlse_line[previous + MLSE_DEPTH] = DetectorWord(
                previous, self.previous_mode, late)
            if previous in self.records:
                self.records[previous].mlse = late
        self.previous_index = index
        self.previous_mode = coef.mode
        if self.keep_records:
            self.records[index] = WordRecord(index, coef, samples, corrected,
                                             y, decisions, errors, seed)

    def decode(self, cycle, ctrl):
        dfe = self.dfe_line.pop(cycle, None)
        mlse = self.mlse_line.pop(cycle, None)
        dfe_mode = word_mode(dfe)
        mlse_mode = word_mode(mlse)
        previous, self.last_path = self.last_path, None

        # seam cycle or no word
        if dfe_mode != mlse_mode:
            return (0, None, None)
        chosen = dfe if dfe_mode == MODE_DFE else mlse
        if chosen is None:
            return (0, None, None)
        bits = self.decoder.decode(chosen.decisions, ctrl.rx_invert,
                                   ctrl.rx_precode)

        # carry from the same path, no DFE word within D cycles
        valid = previous == dfe_mode or not self.decoded_any
        if (dfe_mode == MODE_MLSE and self.dfe_decoded is not None
                and cycle - self.dfe_decoded <= SEAM_D):
            valid = False
        self.decoded_any = True
        self.last_path = dfe_mode
        if dfe_mode == MODE_DFE:
            self.dfe_decoded = cycle
        if not valid:
            return (0, None, None)
        return (1, bits, chosen.index)


# =============================================================================
# Latency
# =============================================================================
def symbol_latency(mode, main_pos, sample_index, n_act=N_ACT):
    """Cycles from a main-cursor sample at i_adc_data to its bits."""
    base = DFE_DEPTH + LAT_DEC if mode == MODE_DFE else MLSE_DEPTH + LAT_DEC
    return base + (1 if sample_index + main_pos >= n_act else 0)

