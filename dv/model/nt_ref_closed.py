# =============================================================================
# nt_ref_closed.py : lane model with every loop and the sequencer closed
# =============================================================================

from dataclasses import dataclass, replace
from functools import lru_cache

import numpy as np

from nt_ref import (DFE_DEPTH, LAT_DFE_ERR, LAT_FFE, LAT_RXFE, MLSE_DEPTH,
                    MODE_DFE, MODE_MLSE, N_SLICE, N_SYM, N_TAPS,
                    PRESET_LADDERS, PRESET_TARGET_LADDERS, RATE_R106,
                    RESET_SETS, SYMBOL_VALUE, Banks, CoefSet, Ctrl,
                    DetectorWord, Lane, LaneOutput, WordRecord, rate_shift,
                    rnd)
from nt_ref_cdr import (EYE_SYMS, LOCK_BLOCK, LOCK_SHIFT, VOTE_LIMIT,
                        LoopFilter, SlipDetector, balance_scale)
from nt_ref_mlse import block_tree, branch_metrics, decide_word
from nt_ref_mon import (MSE_CLAMP, MSE_DELAY, MSE_SYMBOLS, eye_symbols,
                        mse_symbols)
from nt_ref_seq import (CAPTURE, FALLBACK, PROMOTE, RESTORE, SeqInputs,
                        Sequencer)
from nt_ref_slice import SliceControl, SliceWrite, slice_window
from nt_regmap import CONTROL_RESET, PROFILE_RESET, RegMap

# =============================================================================
# Pipeline positions, in cycles after the ADC word is presented
# =============================================================================
# Every position behind the DFE follows the detector depths of the model, so
# a change of the DFE stage count moves them all together.
TERM_STAGES = 3         # error stage output to the term in the window sums
VGA_TERM_STAGES = 2     # corrected word to its VGA term in the window sums
AT_WORD = LAT_RXFE                          # corrected word on o_word
AT_ERROR = LAT_RXFE + LAT_FFE + LAT_DFE_ERR  # error word at the error stage
AT_TERMS = AT_ERROR + TERM_STAGES           # terms of the error word added
AT_VGA_TERM = AT_WORD + VGA_TERM_STAGES     # VGA term of the word added
RESTART_DISCARD = AT_TERMS + 1              # bank change in c to first term kept
SIGDET_DELAY = 3        # last word of a window on o_word to the flag
LOCK_DELAY = 3          # last counted cycle of a window to the flags
KEEP_RECORDS = 24

# coefficient index of the adaptation sums and step masks
H1 = N_TAPS
A = N_TAPS + 1
LEVEL = N_TAPS + 2
VGA_INDEX = N_TAPS + 6
H2 = N_TAPS + 7
N_COEF = N_TAPS + 8
GROUPS = 8
DECIMATION = 8
LEVEL_WEIGHT = 4
VGA_WEIGHT = 16
WIN_MAX = 15
TAP_RANGE = (-512, 511)
A_RANGE = (0, 255)
VGA_RANGE = (0, 63)

GROUP_MEMBERS = [list(range(4 * group, 4 * group + 4)) for group in range(6)]
GROUP_MEMBERS += [[H1, A, LEVEL, LEVEL + 1],
                  [LEVEL + 2, LEVEL + 3, VGA_INDEX, H2]]

REGS = RegMap()


# =============================================================================
# Register mirror
# =============================================================================
def merge(old, data, strobe):
    lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
    return (old & ~lanes) | (data & lanes)


@dataclass(frozen=True)
class Config:
    """Register fields in force in one cycle, the active profile resolved."""
    ctrl: Ctrl
    seq_en: int
    cdr_en: int
    cdr_track: int
    adapt_en: int
    slice_en: int
    kp_acq: int
    ki_acq: int
    kp_trk: int
    ki_trk: int
    fd_step: int
    fd_thr: int
    adapt_win: int
    dead_zone: int
    slice_win: int
    trk_win: int
    trk_dz: int
    trk_slice: int
    to_sd: int
    to_vga: int
    to_cdr: int
    to_adapt: int
    snap_interval: int
    snap_clean: int
    sd_win: int
    sd_on: int
    sd_off: int
    offset_freeze: int
    gain_freeze: int
    bal_lock: int
    bal_unlock: int
    mov_lock: int
    mov_unlock: int
    lock_win: int
    eye_thr: int
    eye_lock: int
    eye_unlock: int
    freeze_taps: int
    freeze_h1: int
    freeze_a: int
    freeze_levels: int
    freeze_vga: int
    freeze_h2: int
    main_en: int
    vga_target: int
    mse_limit: int
    min_spacing: int
    max_rollback: int
    search_en: int
    search_tries: int
    mse_win: int
    rate: int = RATE_R106


class Registers:
    """Written words by address, decoded once per write, with the loop gains
    of the rate in force."""

    def __init__(self, rate=RATE_R106):
        self.rate = rate
        self.words = {}
        for name, word in CONTROL_RESET.items():
            self.words[REGS.addr(name)] = word
        for profile, values in PROFILE_RESET.items():
            for name, word in values.items():
                self.words[REGS.addr(name, profile)] = word
        self.config = self.decode()

    def set_rate(self, rate):
        self.rate = rate
        self.config = self.decode()

    def write(self, addr, data, strobe):
        if addr not in self.words:
            return False
        self.words[addr] = merge(self.words[addr], data, strobe)
        self.config = self.decode()
        return True

    def field(self, reg, name, *index):
        return REGS.get(reg, name, self.words[REGS.addr(reg, *index)])

    def decode(self):
        get = self.field
        profile = get("CTRL", "PROFILE")

        def prof(reg, name):
            return get(reg, name, profile)

        def cdr(name):
            return cdr_field(self.words, name, profile, self.rate)

        return Config(
            ctrl=Ctrl.from_words(self.words[REGS.addr("CTRL")],
                                 self.words[REGS.addr("TX_FIR")]),
            seq_en=get("CTRL", "SEQ_EN"), cdr_en=get("CTRL", "CDR_EN"),
            cdr_track=get("CTRL", "CDR_TRACK"),
            adapt_en=get("CTRL", "ADAPT_EN"),
            slice_en=get("CTRL", "SLICE_ADAPT_EN"),
            kp_acq=cdr("KP_ACQ"), ki_acq=cdr("KI_ACQ"),
            kp_trk=cdr("KP_TRK"), ki_trk=cdr("KI_TRK"),
            fd_step=cdr("FD_STEP"), fd_thr=cdr("FD_THR"),
            adapt_win=prof("PROF_ADAPT", "WIN"),
            dead_zone=prof("PROF_ADAPT", "DEAD_ZONE"),
            slice_win=prof("PROF_ADAPT", "SLICE_WIN"),
            trk_win=prof("PROF_ADAPT", "TRK_WIN"),
            trk_dz=prof("PROF_ADAPT", "TRK_DZ"),
            trk_slice=prof("PROF_ADAPT", "TRK_SLICE"),
            to_sd=prof("PROF_TIMEOUT", "SD"), to_vga=prof("PROF_TIMEOUT", "VGA"),
            to_cdr=prof("PROF_TIMEOUT", "CDR"),
            to_adapt=prof("PROF_TIMEOUT", "ADAPT"),
            snap_interval=prof("PROF_SNAP", "INTERVAL"),
            snap_clean=prof("PROF_SNAP", "CLEAN"),
            sd_win=get("SIGDET", "WIN"), sd_on=get("SIGDET", "ON"),
            sd_off=get("SIGDET", "OFF"),
            offset_freeze=get("SLICE_CTRL", "OFFSET_FREEZE"),
            gain_freeze=get("SLICE_CTRL", "GAIN_FREEZE"),
            bal_lock=get("CDR_LOCK0", "BAL_LOCK"),
            bal_unlock=get("CDR_LOCK0", "BAL_UNLOCK"),
            mov_lock=get("CDR_LOCK0", "MOV_LOCK"),
            mov_unlock=get("CDR_LOCK0", "MOV_UNLOCK"),
            lock_win=get("CDR_LOCK1", "WIN"),
            eye_thr=get("CDR_EYE", "THR"), eye_lock=get("CDR_EYE", "LOCK"),
            eye_unlock=get("CDR_EYE", "UNLOCK"),
            freeze_taps=get("ADAPT_FREEZE", "TAP"),
            freeze_h1=get("ADAPT_FREEZE", "H1"),
            freeze_a=get("ADAPT_FREEZE", "A"),
            freeze_levels=get("ADAPT_FREEZE", "LEVELS"),
            freeze_vga=get("ADAPT_FREEZE", "VGA"),
            freeze_h2=get("ADAPT_FREEZE", "H2"),
            main_en=get("ADAPT_CTRL", "MAIN_EN"),
            vga_target=get("ADAPT_CTRL", "VGA_TARGET"),
            mse_limit=get("GUARD", "MSE_LIMIT"),
            min_spacing=get("GUARD", "MIN_SPACING"),
            max_rollback=get("SEQ_CTRL", "MAX_ROLLBACK"),
            search_en=get("SEQ_CTRL", "SEARCH_EN"),
            search_tries=get("SEQ_CTRL", "SEARCH_TRIES"),
            mse_win=get("MON_CTRL", "MSE_WIN"),
            rate=self.rate)


def cdr_field(words, name, profile, rate):
    """CDR field of a profile in the rate in force.

    In R212 the fields come from PROF_CDR212 of the profile. A header
    without that register gives the R106 fields with each gain two less.
    """
    if rate == RATE_R106:
        return REGS.get("PROF_CDR", name, words[REGS.addr("PROF_CDR", profile)])
    if "PROF_CDR212" in REGS.functions:
        return REGS.get("PROF_CDR", name,
                        words[REGS.addr("PROF_CDR212", profile)])
    value = REGS.get("PROF_CDR", name, words[REGS.addr("PROF_CDR", profile)])
    if name in ("KP_ACQ", "KI_ACQ", "KP_TRK", "KI_TRK"):
        return max(value - 2, 0)
    return value


def gear(config, stage):
    """Window exponent and dead zone of the gear of an adaptation stage."""
    if stage == 2:
        return (min(config.adapt_win + config.trk_win, WIN_MAX),
                config.dead_zone >> config.trk_dz)
    return config.adapt_win, config.dead_zone


# =============================================================================
# Clock recovery loop, slip detector and lock detector
# =============================================================================
@dataclass
class CdrWord:
    valid: int
    vote: int
    eye: int
    kp: int = 0
    ki: int = 0
    track: int = 0


class CdrLoop:
    """nt_cdr from the vote stage to the lock flags, cycle by cycle.

    eye_syms is the number of symbols of each word that the eye count takes,
    min(32, N_SYM / 2) for a port word of N_SYM.
    """

    def __init__(self, eye_syms=EYE_SYMS):
        self.eye_syms = eye_syms
        self.eye_shift = eye_syms.bit_length() - 1 - LOCK_SHIFT
        self.reset()

    def reset(self):
        self.carry = (1, -1)
        self.loop = LoopFilter()
        self.slip = SlipDetector()
        self.candidate = 0
        self.lastgood = 0
        self.entered = None
        self.selected = None
        self.loop_flag = 0
        self.eye_flag = 0
        self.loop_good = 0
        self.eye_good = 0
        self.judgements = []
        self.clear_window()

    def clear_window(self):
        self.position = 0
        self.balance = 0
        self.wide = 0
        self.peak_balance = 0
        self.peak_wide = 0
        self.integ_start = 0

    @property
    def code(self):
        return self.loop.code

    @property
    def lock(self):
        return int(self.loop_flag and self.eye_flag)

    def flags_due(self, cycle):
        while self.judgements and self.judgements[0][0] <= cycle:
            _, self.loop_flag, self.eye_flag = self.judgements.pop(0)

    def step(self, cycle, record, config, controls, snap, zero=False):
        """record is the word at the error stage in this cycle, or None.

        zero is a preset load applied in this cycle.
        """
        loop = self.loop
        updating = self.selected

        # update stage
        enable, hold = controls.cdr_en, controls.hold
        integ_before = loop.integ
        if updating is not None:
            acquiring = (updating.valid and enable and not hold
                         and not updating.track and not self.loop_flag)
            step = (self.slip.step(updating.vote, config.fd_step,
                                   config.fd_thr, rate_shift(config.rate))
                    if acquiring else 0)
            if not enable or self.loop_flag or updating.track:
                self.slip.clear()
            if updating.valid and enable and not hold:
                loop.update(updating.vote, updating.kp, updating.ki, step)
        elif not enable or self.loop_flag:
            self.slip.clear()

        # snapshot copies of the integrator
        candidate, lastgood = self.candidate, self.lastgood
        if snap == CAPTURE:
            self.candidate = integ_before
        elif snap == PROMOTE:
            self.lastgood = candidate
        elif snap == FALLBACK:
            loop.integ = 0
        elif snap == RESTORE:
            loop.integ = lastgood
        if zero:
            loop.integ = 0

        # lock detector
        if not enable:
            self.clear_window()
            self.judgements = []
            self.loop_flag = self.eye_flag = 0
            self.loop_good = self.eye_good = 0
        elif updating is not None and updating.valid:
            self.count(cycle, updating, integ_before, loop.integ, config)

        # sum stage takes the gains in force now
        if self.entered is not None:
            word = self.entered
            if controls.track:
                word.kp, word.ki, word.track = config.kp_trk, config.ki_trk, 1
            else:
                word.kp, word.ki, word.track = config.kp_acq, config.ki_acq, 0
        self.selected = self.entered

        # vote stage
        if record is None:
            self.entered = CdrWord(0, 0, 0)
        else:
            vote, self.carry = word_vote(record, self.carry,
                                         rate_shift(config.rate))
            eye = int(np.count_nonzero(
                np.abs(record.errors[:self.eye_syms]) > config.eye_thr))
            self.entered = CdrWord(1, vote, eye)

    def count(self, cycle, word, integ_before, integ_after, config):
        if self.position == 0:
            self.integ_start = integ_before
        self.balance += word.vote
        self.wide += word.eye
        if self.position % LOCK_BLOCK == LOCK_BLOCK - 1:
            self.peak_balance = max(self.peak_balance,
                                    abs(self.balance) >> LOCK_SHIFT)
            self.peak_wide = max(self.peak_wide,
                                 min(self.wide >> self.eye_shift, 255))
            self.balance = 0
            self.wide = 0
        mask = (1 << (config.lock_win + 4)) - 1
        if self.position & mask != mask:
            self.position += 1
            return
        balance, share = self.peak_balance, self.peak_wide
        movement = min(abs(integ_after - self.integ_start) >> 12, 255)
        self.clear_window()

        # window judgement
        scale = balance_scale(rate_shift(config.rate))
        loop_bad = (balance > scale * config.bal_unlock
                    or movement > config.mov_unlock)
        loop_good = (not loop_bad and balance <= scale * config.bal_lock
                     and movement <= config.mov_lock)
        eye_on = config.eye_thr > 0
        eye_bad = eye_on and share > config.eye_unlock
        eye_good = not eye_bad and (not eye_on or share <= config.eye_lock)
        loop_flag, eye_flag = self.loop_flag, self.eye_flag
        for judged in self.judgements:
            loop_flag, eye_flag = judged[1], judged[2]
        if loop_bad:
            loop_flag = 0
        elif loop_good and self.loop_good:
            loop_flag = 1
        if eye_bad:
            eye_flag = 0
        elif eye_good and self.eye_good:
            eye_flag = 1
        self.loop_good = int(loop_good)
        self.eye_good = int(eye_good)
        self.judgements.append((cycle + LOCK_DELAY, loop_flag, eye_flag))


# =============================================================================
# Signal detect and MSE estimator
# =============================================================================
class SignalDetect:
    def __init__(self):
        self.flag = 0
        self.count = 0
        self.total = 0
        self.due = []

    def outputs(self, cycle):
        while self.due and self.due[0][0] <= cycle:
            self.flag = self.due.pop(0)[1]

    def step(self, cycle, corrected, config):
        if corrected is None:
            return
        n_act = len(corrected)
        self.total += int(np.abs(corrected).sum())
        self.count += 1
        exponent = config.sd_win + 4
        if self.count < (1 << exponent):
            return
        level = self.total >> exponent
        flag = self.due[-1][1] if self.due else self.flag
        if level >= n_act * config.sd_on:
            flag = 1
        elif level < n_act * config.sd_off:
            flag = 0
        self.due.append((cycle + SIGDET_DELAY, flag))
        self.count = 0
        self.total = 0


class MseWindow:
    """symbols is Q, the number of symbols of each word that are squared."""

    def __init__(self, symbols=MSE_SYMBOLS):
        self.symbols = symbols
        self.mse = 0
        self.valid = 0
        self.started = False
        self.position = 0
        self.exponent = 0
        self.total = 0
        self.due = []

    def outputs(self, cycle):
        self.valid = 0
        while self.due and self.due[0][0] <= cycle:
            _, self.mse = self.due.pop(0)
            self.valid = 1

    def step(self, cycle, errors, config):
        if not self.started:
            if errors is None:
                return
            self.started = True
        if self.position == 0:
            self.exponent = config.mse_win + 4
            self.total = 0
        if errors is not None:
            clamped = np.minimum(np.abs(errors[:self.symbols]), MSE_CLAMP)
            self.total += int(np.dot(clamped, clamped))
        self.position += 1
        if self.position == 1 << self.exponent:
            shift = self.exponent + int(self.symbols).bit_length() - 1
            self.due.append((cycle + MSE_DELAY, self.total >> shift))
            self.position = 0


# =============================================================================
# Adaptation terms of one word
# =============================================================================
@lru_cache(maxsize=4096)
def tap_array(coef):
    return np.array(coef.ffe, dtype=np.int64)


@lru_cache(maxsize=4096)
def reversed_taps(coef):
    """FFE taps last first, for a correlation in place of the convolution."""
    return tap_array(coef)[::-1].copy()


@lru_cache(maxsize=4096)
def feedback_table(coef):
    """F(p1, p2) of the mode of the set, as a 4 x 4 array."""
    if coef.mode == MODE_DFE:
        return (coef.h1 * SYMBOL_VALUE[:, None]
                + coef.h2 * SYMBOL_VALUE[None, :])
    target = rnd(coef.a * np.array(coef.level, dtype=np.int64), 8)
    return np.repeat(target[:, None], 4, axis=1)


@lru_cache(maxsize=4096)
def level_tables(coef):
    """Levels, and the feedback of the taps not in force.

    The second table is F2(p1, p2) of the inactive-mode error: the target
    term in DFE mode and both DFE taps in MLSE mode.
    """
    level = np.array(coef.level, dtype=np.int64)
    if coef.mode == MODE_DFE:
        target = rnd(coef.a * level, 8)
        return level, np.repeat(target[:, None], 4, axis=1)
    return level, (coef.h1 * SYMBOL_VALUE[:, None]
                   + coef.h2 * SYMBOL_VALUE[None, :])


def dfe_word(y, coef, seed):
    """Serial two-tap DFE of one word from the seed pair (d(-1), d(-2)).

    Every symbol is compared for all 16 states at once, so the chain is a
    table lookup per symbol. Returns the decisions and the error samples.
    """
    y = np.asarray(y, dtype=np.int64)
    fb = feedback_table(coef).reshape(16)
    level = np.array(coef.level, dtype=np.int64)
    thresholds = (level[:-1] + level[1:])[:, None, None]
    offsets = y[:, None] - fb[None, :]
    table = (2 * offsets[None] >= thresholds).sum(axis=0, dtype=np.uint8)
    table = table.tobytes()

    chain = bytearray(len(y))
    last, before = seed
    for index in range(len(y)):
        decision = table[16 * index + 4 * last + before]
        chain[index] = decision
        last, before = decision, last
    decisions = np.frombuffer(chain, dtype=np.uint8).astype(np.int64)

    first = np.concatenate(([seed[0]], decisions[:-1]))
    second = np.concatenate((seed[::-1], decisions[:-2]))
    picked = offsets[np.arange(len(y)), 4 * first + second]
    errors = np.minimum(np.maximum(picked - level[decisions], -2048), 2047)
    return decisions, errors


def rounded(values, shift):
    """rnd() of an integer array, half away from zero."""
    return (values + ((1 << (shift - 1)) - 1) + (values >= 0)) >> shift


def sign(values):
    return np.where(values >= 0, 1, -1)


def word_signs(record):
    """Error and decision signs of a word, kept with its record.

    first and second hold d(n-1) and d(n-2) of every symbol, the seed pair
    of the word in front.
    """
    record.error_sign = sign(record.errors)
    record.decision_sign = np.where(record.dfe >= 2, 1, -1)
    record.corrected_sign = sign(record.corrected)
    seed = np.array(record.seed, dtype=np.int64)
    record.first = np.concatenate((seed[:1], record.dfe[:-1]))
    record.second = np.concatenate((seed[::-1], record.dfe[:-2]))


def word_vote(record, carry, shift=0):
    """Saturated Mueller-Muller vote of a word and the carry to the next.

    The sum is one bit wider in R212 (shift 1)."""
    error_sign = record.error_sign
    decision_sign = record.decision_sign
    total = (int(np.dot(error_sign[1:], decision_sign[:-1]))
             + int(error_sign[0]) * carry[1]
             - int(np.dot(error_sign[:-1], decision_sign[1:]))
             - carry[0] * int(decision_sign[0])) // 2
    limit = VOTE_LIMIT << shift
    return (min(max(total, -limit), limit - 1),
            (int(error_sign[-1]), int(decision_sign[-1])))


def word_terms(record, tail_sign):
    """Correlation terms of an error word, VGA term left at zero."""
    coef = record.coef
    error_sign = record.error_sign
    extended = np.concatenate((tail_sign, record.corrected_sign))
    terms = np.zeros(N_COEF, dtype=np.int64)
    terms[:N_TAPS] = -np.correlate(extended, error_sign, "valid")[::-1]

    decisions = record.dfe
    first_sign = np.where(record.first >= 2, 1, -1)
    second_sign = np.where(record.second >= 2, 1, -1)
    active = int(np.dot(error_sign, first_sign))

    # inactive taps on every DECIMATION-th symbol with their own error
    level, other_feedback = level_tables(coef)
    picked = slice(DECIMATION - 1, len(decisions), DECIMATION)
    other_error = (record.y[picked]
                   - other_feedback[record.first[picked], record.second[picked]]
                   - level[decisions[picked]])
    other_sign = sign(other_error)
    inactive = DECIMATION * int(np.dot(other_sign, first_sign[picked]))
    if coef.mode == MODE_DFE:
        terms[H1], terms[A] = active, inactive
        terms[H2] = int(np.dot(error_sign, second_sign))
    else:
        terms[H1], terms[A] = inactive, active
        terms[H2] = DECIMATION * int(np.dot(other_sign, second_sign[picked]))
    terms[LEVEL:LEVEL + 4] = LEVEL_WEIGHT * np.bincount(
        decisions, weights=error_sign, minlength=4).astype(np.int64)
    return terms


def vga_term(corrected, target, shift=0):
    """VGA term of a word, counted once per word, so doubled in R212."""
    total = int(np.abs(corrected).sum())
    n_act = len(corrected)
    if total < n_act * target:
        return VGA_WEIGHT << shift
    if total > n_act * target:
        return -VGA_WEIGHT << shift
    return 0


# =============================================================================
# Banks, update engine and divergence guard
# =============================================================================
def restore_merge(committed, lastgood, config):
    main = committed.main_pos
    taps = tuple(
        committed.ffe[k] if (config.freeze_taps >> k & 1
                             or (main > 0 and k == main - 1))
        else lastgood.ffe[k] for k in range(N_TAPS))
    return replace(
        lastgood, mode=committed.mode, main_pos=main, ffe=taps,
        h1=committed.h1 if config.freeze_h1 else lastgood.h1,
        h2=committed.h2 if config.freeze_h2 else lastgood.h2,
        a=committed.a if config.freeze_a else lastgood.a,
        level=committed.level if config.freeze_levels else lastgood.level,
        vga=committed.vga if config.freeze_vga else lastgood.vga,
        ctle=committed.ctle)


def frozen(config, index):
    if index < N_TAPS:
        return config.freeze_taps >> index & 1
    if index == H1:
        return config.freeze_h1
    if index == H2:
        return config.freeze_h2
    if index == A:
        return config.freeze_a
    if index < VGA_INDEX:
        return config.freeze_levels
    return config.freeze_vga


def apply_steps(live, up, down, config, pending=False):
    """Live set stepped by the masks, and whether a non-VGA field moved.

    The core rules alone apply, so a forced request takes the same ones:
    frozen coefficients hold, every field stops at the end of its range, and
    while the MLSE switch is pending h2 steps only toward zero.
    """
    taps = list(live.ffe)
    h1, h2, a = live.h1, live.h2, live.a
    level, vga = list(live.level), live.vga
    for index in sorted(up | down):
        if frozen(config, index):
            continue
        delta = 1 if index in up else -1
        if index == H2 and pending and delta * live.h2 >= 0:
            continue
        if index < N_TAPS:
            taps[index] = min(max(taps[index] + delta, TAP_RANGE[0]),
                              TAP_RANGE[1])
        elif index == H1:
            h1 = min(max(h1 + delta, TAP_RANGE[0]), TAP_RANGE[1])
        elif index == H2:
            h2 = min(max(h2 + delta, TAP_RANGE[0]), TAP_RANGE[1])
        elif index == A:
            a = min(max(a + delta, A_RANGE[0]), A_RANGE[1])
        elif index < VGA_INDEX:
            q = index - LEVEL
            level[q] = min(max(level[q] + delta, TAP_RANGE[0]), TAP_RANGE[1])
        else:
            vga = min(max(vga + delta, VGA_RANGE[0]), VGA_RANGE[1])
    stepped = replace(live, ffe=tuple(taps), h1=h1, h2=h2, a=a,
                      level=tuple(level), vga=vga)
    moved = (stepped.ffe != live.ffe or h1 != live.h1 or h2 != live.h2
             or a != live.a or stepped.level != live.level)
    return stepped, moved


def switch_entry(coef):
    """Live set and pending switch of a set that a bank request loads.

    A set in MLSE mode with h2 not zero is loaded in DFE mode and its MLSE
    mode is held pending until h2 has been stepped to zero.
    """
    if coef.mode == MODE_MLSE and coef.h2 != 0:
        return replace(coef, mode=MODE_DFE), True
    return coef, False


# span taps c(m + 2) and c(m + 3) by offset from m, with their DFE partners
SPAN_PARTNERS = {2: "h1", 3: "h2"}
TRANSFER_OFFSET = 3
TRANSFER_HOLD = 2           # bound multiples where T holds and steps out
TRANSFER_OUT = 4
REVERSAL_BOUND = 4


def due_direction(value, bound):
    """+1 for a sum above the dead zone bound, -1 below minus it, else 0."""
    return 1 if value > bound else (-1 if value < -bound else 0)


def span_partners(main_pos):
    """DFE partner name of each span tap, by tap index.

    Offsets that run past the last tap have no tap.
    """
    return {main_pos + offset: name for offset, name in SPAN_PARTNERS.items()
            if main_pos + offset < N_TAPS}


def transfer_tap(main_pos):
    """Index of T = c(m + 3), or None past the last tap."""
    tap = main_pos + TRANSFER_OFFSET
    return tap if tap < N_TAPS else None


def span_request(direction, total, bound, link_up, transfer=None,
                 partner_due=0, recorded=0):
    """Request of one coefficient with the DFE span rule active.

    direction is the request of the coefficient's own sum total against
    bound. transfer is the value of T when the coefficient is T and h2 is
    allowed, else None. partner_due is the due direction of an allowed DFE
    partner of a span tap (0 when none is due), and recorded the direction
    of the coefficient's last request (0 when none is recorded). The
    transfer, pair and reversal parts apply in that order, before the
    allowed mask, the last two only with link_up.
    """
    if transfer is not None:
        outer = TRANSFER_OUT * bound
        if transfer == 0:
            direction = 1 if total > outer else (-1 if total < -outer else 0)
        else:
            toward = -1 if transfer > 0 else 1
            pulled = total * toward
            if pulled >= -TRANSFER_HOLD * bound:
                direction = toward
            elif pulled >= -outer:
                direction = 0
            else:
                direction = -toward
    if not link_up:
        return direction
    if partner_due and direction == -partner_due:
        direction = 0
    if (recorded and direction == -recorded
            and abs(total) <= REVERSAL_BOUND * bound):
        direction = 0
    return direction


class Adaptation:
    """nt_adapt: bank core, correlator windows, engine visits and guard."""

    def __init__(self, rate=RATE_R106):
        self.rate = rate
        self.reset()

    def reset(self):
        reset_set = RESET_SETS[self.rate]
        self.committed = reset_set
        self.live = reset_set
        self.previous_live = reset_set
        self.candidate = reset_set
        self.candidate_valid = 0
        self.lastgood = reset_set
        self.held_commit = None
        self.sums = np.zeros(N_COEF, dtype=np.int64)
        self.count = 0
        self.discard_until = 0
        self.visits = {}
        self.request = None
        self.armed = 0
        self.seen_window = 0
        self.diverged = 0
        self.vga_settled = 0
        self.commit_applied = False
        self.switching = False
        self.directions = {}
        self.drain_wait = False
        self.drain_waits = 0

    def step(self, cycle, config, controls, snap, commit, forced, terms,
             mse, mse_valid, load=None):
        """commit is a committed set meeting the core in this cycle, and
        load a preset that nt_regs loads in this cycle."""
        fallback = snap == FALLBACK
        restore = snap == RESTORE
        pending = self.held_commit if self.held_commit is not None else commit
        commit_now = pending is not None and not (fallback or restore)
        self.held_commit = pending if (fallback or restore) else None
        self.commit_applied = commit_now
        if load is not None:
            self.committed = load
            if not fallback:
                pending, commit_now = load, True
        bank_change = fallback or restore or commit_now

        # bank core request, a forced one in place of the engine's
        request = self.request if forced is None else forced
        self.request = None
        live = self.live
        committed = self.committed
        moved = False
        switching = self.switching
        if fallback:
            new_live, switching = switch_entry(committed)
        elif restore:
            new_live, switching = switch_entry(
                restore_merge(committed, self.lastgood, config))
        elif commit_now:
            committed = pending
            new_live, switching = switch_entry(pending)
        elif request is not None and (request[0] or request[1]):
            new_live, moved = apply_steps(live, request[0], request[1], config,
                                          switching)
            if switching and new_live.h2 == 0:
                new_live = replace(new_live, mode=MODE_MLSE)
                switching = False
        else:
            new_live = live

        # candidate and last-good
        lastgood, candidate = self.lastgood, self.candidate
        valid = self.candidate_valid
        if commit_now or fallback:
            lastgood = committed
            valid = 0
        else:
            if snap == PROMOTE and valid:
                lastgood = self.candidate
            if snap == CAPTURE:
                candidate = live
                valid = 1

        # engine visit of this cycle, a bank request ends the round
        visit = self.visits.pop(cycle, None)
        settled = self.vga_settled
        if bank_change:
            self.visits.clear()
        elif visit is not None:
            group, sums = visit
            up, down, due = self.decide(group, sums, live, config, controls)
            self.request = (up, down)
            if group == GROUPS - 1:
                settled = due
        if not controls.vga_en or controls.hold or bank_change:
            settled = 0
        if (bank_change or not controls.link_up
                or not self.span_active(live)):
            self.directions = {}
        if bank_change or not self.switching:
            self.drain_wait = False

        # window
        running = (controls.adapt_en or controls.vga_en) and not controls.hold
        if not running or bank_change:
            self.sums[:] = 0
            self.count = 0
            if bank_change:
                self.discard_until = cycle + RESTART_DISCARD
        elif terms is not None and cycle >= self.discard_until:
            self.sums += terms
            self.count += 1
            exponent, _ = gear(config, controls.stage)
            if self.count >= 1 << (exponent + 4):
                for group in range(GROUPS):
                    self.visits[cycle + 1 + group] = (group, self.sums.copy())
                self.sums[:] = 0
                self.count = 0
        if moved:
            self.sums[:] = 0
            self.count = 0
            self.discard_until = cycle + RESTART_DISCARD

        # divergence guard
        adapting = controls.adapt_en and not controls.hold
        if self.armed and adapting and not bank_change:
            if self.divergence(config, controls, mse, mse_valid):
                self.diverged = 1
        if bank_change:
            self.diverged = 0
        if not controls.adapt_en or bank_change:
            self.armed = 0
            self.seen_window = 0
        else:
            if (adapting and mse_valid and mse <= config.mse_limit
                    and self.seen_window):
                self.armed = 1
            if mse_valid:
                self.seen_window = 1

        self.vga_settled = settled
        self.previous_live = live
        self.live = new_live
        self.switching = switching
        self.committed = committed
        self.lastgood, self.candidate = lastgood, candidate
        self.candidate_valid = valid
        return bank_change

    def allowed(self, index, live, config, controls):
        loops_on = controls.adapt_en and not controls.hold
        if index == VGA_INDEX:
            return (controls.vga_en and not controls.hold
                    and not config.freeze_vga)
        if LEVEL <= index < VGA_INDEX:
            if not loops_on or config.freeze_levels:
                return False
            return index != LEVEL + 3 or not config.main_en
        if not loops_on or frozen(config, index):
            return False
        main = live.main_pos
        if index == main:
            return bool(config.main_en)
        if controls.stage == 0:
            return False
        if main > 0 and index == main - 1:
            return not controls.cdr_en
        return True

    def span_active(self, live):
        """DFE span rule in force: live bank in DFE mode, no switch pending."""
        return live.mode == MODE_DFE and not self.switching

    def decide(self, group, sums, live, config, controls):
        """Masks of one visit, and the VGA settled flag.

        With the DFE span rule active and the link up the dead zone is
        DEAD_ZONE in both gears, and the visit records the direction of
        every request but those of the VGA code and T.
        """
        active = self.span_active(live)
        holding = active and controls.link_up
        exponent, zone = gear(config, controls.stage)
        if holding:
            zone = config.dead_zone
        shift = rate_shift(config.rate)
        bound = zone << (exponent + 4 + shift)
        partners = span_partners(live.main_pos)
        transfer = transfer_tap(live.main_pos)
        up, down = set(), set()
        due = 1
        for index in GROUP_MEMBERS[group]:
            dead = (config.dead_zone << (exponent + 4 + shift)
                    if index == VGA_INDEX
                    else bound)
            direction = due_direction(int(sums[index]), dead)
            if index == VGA_INDEX:
                due = int(direction == 0 or config.freeze_vga
                          or (direction > 0 and live.vga >= VGA_RANGE[1])
                          or (direction < 0 and live.vga <= VGA_RANGE[0]))
            if index == H2 and self.switching:
                direction = self.drain_direction(sums, bound, live, config,
                                                 controls)
            if active and index != VGA_INDEX:
                direction = self.span_direction(
                    index, direction, sums, bound, live, config, controls,
                    partners, transfer)
            if direction and self.allowed(index, live, config, controls):
                (up if direction > 0 else down).add(index)
                if holding and index != VGA_INDEX and index != transfer:
                    self.directions[index] = direction
        return up, down, due

    def drain_direction(self, sums, bound, live, config, controls):
        """Request of h2 while the switch is pending.

        One LSB toward zero, except on a window on which T is allowed in the
        visit cycle and due against the plain bound while the wait flag is
        clear. The visit sets the flag if h2 waits and clears it otherwise.
        drain_waits counts the waits of visits that would have stepped h2.
        """
        transfer = transfer_tap(live.main_pos)
        wait = (not self.drain_wait and transfer is not None
                and self.allowed(transfer, live, config, controls)
                and bool(due_direction(int(sums[transfer]), bound)))
        self.drain_wait = wait
        if wait:
            self.drain_waits += int(self.allowed(H2, live, config, controls))
            return 0
        return -1 if live.h2 > 0 else (1 if live.h2 < 0 else 0)

    def span_direction(self, index, direction, sums, bound, live, config,
                       controls, partners, transfer):
        partner_due = 0
        partner = {"h1": H1, "h2": H2}.get(partners.get(index))
        if partner is not None and self.allowed(partner, live, config,
                                                controls):
            partner_due = due_direction(int(sums[partner]), bound)
        is_transfer = index == transfer
        shifting = is_transfer and self.allowed(H2, live, config, controls)
        return span_request(
            direction, int(sums[index]), bound, controls.link_up,
            transfer=live.ffe[index] if shifting else None,
            partner_due=partner_due,
            recorded=0 if is_transfer else self.directions.get(index, 0))

    def may_step(self, index, live, config, controls):
        if frozen(config, index):
            return False
        main = live.main_pos
        if index == main and not config.main_en:
            return False
        return not (main > 0 and index == main - 1 and controls.cdr_en)

    def divergence(self, config, controls, mse, mse_valid):
        live = self.previous_live
        level = live.level
        if not config.freeze_levels:
            for q in range(3):
                gap = level[q + 1] - level[q]
                if gap <= 0 or gap < config.min_spacing:
                    return True
        if mse_valid and mse > config.mse_limit:
            return True
        if mse_valid and mse > config.mse_limit // 2:
            for k, tap in enumerate(live.ffe):
                if tap in TAP_RANGE and self.may_step(k, live, config,
                                                      controls):
                    return True
            if not config.freeze_h1 and live.h1 in TAP_RANGE:
                return True
            if not config.freeze_h2 and live.h2 in TAP_RANGE:
                return True
            if not config.freeze_a and live.a == A_RANGE[1]:
                return True
        return False


# =============================================================================
# Sequence detector words, computed only for words in MLSE mode
# =============================================================================
class LazyMlse:
    """Block trees are built only around a word that is in MLSE mode."""

    def __init__(self, block=16):
        self.block = block
        self.words = []

    def tree(self, item):
        if item[2] is None:
            item[2] = block_tree(branch_metrics(item[0], item[1]), self.block)
        return item[2]

    def push(self, y, coef):
        current = [y, coef, None]
        out = None
        if self.words:
            previous = self.words[-1]
            if previous[1].mode == MODE_MLSE:
                before = (self.tree(self.words[-2]).matrices[-1]
                          if len(self.words) > 1
                          else np.zeros((4, 4), dtype=np.int64))
                out = decide_word(self.tree(previous), before,
                                  self.tree(current).matrices[0], self.block)
            else:
                out = np.zeros(0, dtype=np.int64)
        self.words = self.words[-1:] + [current]
        return out


# =============================================================================
# Closed lane
# =============================================================================
@dataclass
class ClosedOutput:
    cycle: int
    rx_valid: int
    rx_bits: np.ndarray
    rx_index: int
    pi_code: int
    vga_code: int
    ctle_code: int
    link_up: int
    state: int


class ClosedLane(Lane):
    """The lane with its loops closed, fed with the ADC word of each cycle.

    step_closed() takes the ADC word presented in a cycle, the APB transfer
    whose access phase is in that cycle and any step request forced on the
    live bank, and returns the outputs of the cycle. The transmit path is
    not modelled, so the lane must not be in loopback.

    A lane made in R212 is the lane after a reset and a rate change to R212
    with every register at its reset value.
    """

    def __init__(self, rate=RATE_R106, n_sym=N_SYM):
        super().__init__(keep_records=True, rate=rate, n_sym=n_sym)

    def reset(self):
        super().reset()
        self.registers = Registers(self.rate)
        self.shadow = Banks(self.rate)
        self.restart_units()
        self.lane_reset_phase = 0

    def restart(self, rate, held_commit=None):
        """Rate change: every unit but the registers restarts in the new rate.

        The configuration registers and the shadow bank are kept, and so is
        the CDR phase that the last step_closed(), the lane reset cycle,
        showed on o_pi_code: the loop makes no update in that cycle. The
        next step_closed() is the cycle of the first receive word of the new
        rate, and a commit held during the change (held_commit, a set) is
        applied in the cycle after it.
        """
        registers, shadow = self.registers, self.shadow
        phase = self.lane_reset_phase
        self.set_rate(rate)
        Lane.reset(self)
        registers.set_rate(rate)
        shadow.restart(rate, 0)
        self.registers, self.shadow = registers, shadow
        self.restart_units()
        self.cdr.loop.phase = phase
        self.lane_reset_phase = phase
        self.held_restart_commit = held_commit

    def restart_units(self):
        self.mlse = LazyMlse()
        self.seq = Sequencer(rate=self.rate)
        self.cdr = CdrLoop(eye_symbols(self.n_sym))
        self.sigdet = SignalDetect()
        self.mse = MseWindow(mse_symbols(self.rate, self.n_sym))
        self.adapt = Adaptation(self.rate)
        self.held_restart_commit = None
        self.commit_next = None
        self.bank_changes = []
        self.preset_flag = 1
        self.preset_index = 0
        self.seed = (0, 0)

    # -------------------------------------------------------------------------
    # Datapath of one word
    # -------------------------------------------------------------------------
    def receive(self, index, samples, coef):
        corrected = self.correct(samples)
        self.front[index] = corrected
        extended = np.concatenate((self.tail, corrected))
        total = np.correlate(extended, reversed_taps(coef), "valid")
        y = np.minimum(np.maximum(rounded(total, 5), -512), 511)
        self.tail = extended[-(N_TAPS - 1):].copy()
        seed = self.seed
        decisions, errors = dfe_word(y, coef, seed)
        self.seed = (int(decisions[-1]), int(decisions[-2]))
        self.dfe_line[index + DFE_DEPTH] = DetectorWord(index, coef.mode,
                                                        decisions)
        late = self.mlse.push(y, coef)
        if late is not None and self.previous_index is not None:
            previous = self.previous_index
            self.mlse_line[previous + MLSE_DEPTH] = DetectorWord(
                previous, self.previous_mode, late)
        self.previous_index = index
        self.previous_mode = coef.mode
        record = WordRecord(index, coef, samples, corrected, y, decisions,
                            errors, seed)
        word_signs(record)
        self.records[index] = record
        self.records.pop(index - KEEP_RECORDS, None)

    def correct(self, samples):
        slices = self.slices
        product = ((4 * samples - slices.offset[slices.member])
                   * slices.gain[slices.member])
        return np.minimum(np.maximum(rounded(product, 11), -128), 127)

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def step_closed(self, adc, transfer=None, forced=None):
        cycle = self.cycle
        config = self.registers.config
        if config.ctrl.loopback:
            raise ValueError("the closed lane has no transmit path for "
                             "CTRL.LOOPBACK")
        commands = self.commands(transfer)

        # outputs of the units in this cycle
        self.cdr.flags_due(cycle)
        self.mse.outputs(cycle)
        self.sigdet.outputs(cycle)
        adapt = self.adapt
        self.lane_reset_phase = self.cdr.loop.phase
        seq_inputs = SeqInputs(
            enable=config.seq_en, restart=commands["restart"],
            clear=commands["clear"], to_sd=config.to_sd,
            to_vga=config.to_vga, to_cdr=config.to_cdr,
            to_adapt=config.to_adapt, snap_interval=config.snap_interval,
            snap_clean=config.snap_clean, adapt_win=config.adapt_win,
            max_rollback=config.max_rollback,
            search_en=config.search_en, search_tries=config.search_tries,
            preset=self.preset_flag, vga_code=adapt.live.vga,
            committed_vga=adapt.committed.vga, manual_cdr_en=config.cdr_en, manual_track=config.cdr_track,
            manual_adapt=config.adapt_en, manual_slice=config.slice_en,
            sig_det=self.sigdet.flag, loop_lock=self.cdr.loop_flag,
            cdr_lock=self.cdr.lock, diverged=adapt.diverged,
            vga_settled=adapt.vga_settled, mse=self.mse.mse,
            mse_valid=self.mse.valid, mse_limit=config.mse_limit,
            mse_win=config.mse_win, lock_win=config.lock_win,
            sd_win=config.sd_win)
        controls = self.seq.controls(seq_inputs)
        snap = self.seq.snap
        live = adapt.live
        pi_code = self.cdr.code
        link_up = self.seq.link_up
        state = self.seq.state

        # datapath, slices in the gear of the stage
        slice_control = SliceControl(
            enable=controls.slice_en, hold=controls.hold,
            win=slice_window(config.slice_win, config.trk_slice,
                             controls.stage == 2),
            offset_freeze=config.offset_freeze,
            gain_freeze=config.gain_freeze,
            capture=int(snap == CAPTURE), promote=int(snap == PROMOTE),
            restore=int(snap == RESTORE), fallback=int(snap == FALLBACK))
        out = self.datapath(adc, config.ctrl, live, slice_control,
                            commands["slice"])

        # loops on the words at their pipeline positions
        # preset load of nt_regs, dropped beside a commit or restore
        load = None
        if (self.seq.preset_load and self.preset_flag and snap != RESTORE
                and self.commit_next is None and adapt.held_commit is None):
            ladder = PRESET_LADDERS[self.rate]
            load = ladder[(self.preset_index + 1) % len(ladder)]

        records = self.records
        at_error = records.get(cycle - AT_ERROR)
        self.cdr.step(cycle, at_error, config, controls, snap,
                      zero=load is not None)
        self.mse.step(cycle, None if at_error is None else at_error.errors,
                      config)
        at_word = records.get(cycle - AT_WORD)
        self.sigdet.step(cycle, None if at_word is None else at_word.corrected,
                         config)
        terms = None
        at_terms = records.get(cycle - AT_TERMS)
        if at_terms is not None:
            tail = records.get(cycle - AT_TERMS - 1)
            tail = (tail.corrected_sign[-(N_TAPS - 1):] if tail is not None
                    else np.ones(N_TAPS - 1, dtype=np.int64))
            terms = word_terms(at_terms, tail)
            at_vga = records.get(cycle - AT_VGA_TERM)
            target = (PRESET_TARGET_LADDERS[self.rate][self.preset_index]
                      if self.preset_flag else config.vga_target)
            terms[VGA_INDEX] = vga_term(at_vga.corrected, target, self.shift)
        commit = self.commit_next
        self.commit_next = None
        if cycle == 1 and self.held_restart_commit is not None:
            commit, self.held_restart_commit = self.held_restart_commit, None
        if adapt.step(cycle, config, controls, snap, commit, forced, terms,
                      self.mse.mse, self.mse.valid, load):
            self.bank_changes.append((cycle, snap or ("load" if load
                                                      else "commit")))
        if adapt.commit_applied:
            self.preset_flag = 0
        elif load is not None:
            self.preset_index = ((self.preset_index + 1)
                                 % len(PRESET_LADDERS[self.rate]))

        # sequencer decision, then the writes of this access phase
        self.seq.step(seq_inputs, cycle)
        if commands["commit"]:
            self.commit_next = CoefSet.from_bank_words(self.shadow.shadow)
        if transfer is not None and transfer.write and not transfer.error:
            self.write(transfer)
        return ClosedOutput(cycle, out.rx_valid, out.rx_bits, out.rx_index,
                            pi_code, live.vga, live.ctle, link_up, state)

    def datapath(self, adc, ctrl, live, slice_control, slice_write):
        cycle = self.cycle
        samples = self.active(np.asarray(adc, dtype=np.int64))
        front = self.front.pop(cycle - AT_WORD, None)
        self.slices.cycle(cycle, front, front is not None, slice_control,
                          slice_write)
        self.receive(cycle, samples, live)
        rx_valid, rx_bits, rx_index = self.pending_out
        self.pending_out = self.decode(cycle, ctrl)
        self.cycle += 1
        return LaneOutput(cycle=cycle, tx_ready=int(cycle >= 1), dac=None,
                          rx_valid=rx_valid, rx_bits=rx_bits,
                          rx_index=rx_index)

    # -------------------------------------------------------------------------
    # APB transfers
    # -------------------------------------------------------------------------
    def commands(self, transfer):
        out = {"restart": 0, "clear": 0, "commit": 0, "slice": None}
        if transfer is None or not transfer.write or transfer.error:
            return out
        addr = transfer.addr
        if addr == REGS.addr("CMD") and transfer.strobe & 1:
            data = transfer.data
            out["commit"] = int(bool(data & REGS.const("CMD_COMMIT_MASK")))
            out["restart"] = int(bool(data & REGS.const("CMD_SEQ_RESTART_MASK")))
            out["clear"] = int(bool(data & REGS.const("CMD_CLR_CNT_MASK")))
        index = (addr - REGS.addr("SLICE", 0)) >> 2
        if 0 <= index < N_SLICE and addr == REGS.addr("SLICE", index):
            out["slice"] = SliceWrite(index, transfer.data, transfer.strobe)
        return out

    def write(self, transfer):
        addr = transfer.addr
        shadow = REGS.bank("SHADOW")
        if shadow <= addr < shadow + 0x80:
            self.shadow.write_shadow((addr - shadow) // 4, transfer.data,
                                     transfer.strobe)
            return
        self.registers.write(addr, transfer.data, transfer.strobe)
