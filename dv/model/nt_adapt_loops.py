# =============================================================================
# nt_adapt_loops.py : cycle-level model of the sign-sign adaptation loops
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from nt_floatrx import solve_mmse
from nt_ref_closed import (AT_TERMS, due_direction, span_partners,
                           span_request, transfer_tap)
from nt_ref import RATE_R106, rate_shift
from nt_regmap import CONTROL_RESET, RegMap

N_SYM = 160                 # active symbols of a word in R106
N_TAPS = 24
LEVEL_VALUES = np.array([-3, -1, 1, 3], dtype=np.int64)

# word entering nt_rxfe to its terms in the window sums
TERM_DELAY = AT_TERMS
# window close to the bank step of group g
VISIT_DELAY = 3
GROUPS = 8
DECIMATION = 8
TAP_RANGE = (-512, 511)
A_RANGE = (0, 255)
WIN_MAX = 15

FFE_GAIN = 4                # FFE output LSB per ADC LSB at unity gain
TAP_ONE = 128
QUANT_NOISE = 1.0 / 12.0
MSE_MARGIN_DB = 1.5
TAP_TOLERANCE = 0.02        # level units of residual first post-cursor

# sum and step index of each coefficient
H1 = N_TAPS
A = N_TAPS + 1
LEVEL = N_TAPS + 2
H2 = N_TAPS + 6
N_COEF = N_TAPS + 7
REGS = RegMap()


@dataclass
class LoopSet:
    """Adapted part of a coefficient set."""
    taps: np.ndarray
    h1: int = 0
    a: int = 0
    level: np.ndarray = field(
        default_factory=lambda: np.array([-504, -168, 168, 504], dtype=np.int64))
    h2: int = 0
    mode_mlse: bool = False

    def copy(self):
        return LoopSet(self.taps.copy(), self.h1, self.a, self.level.copy(),
                       self.h2, self.mode_mlse)


# =============================================================================
# Double-precision reference
# =============================================================================
def fir_response(pre, main, post1, post2):
    """ADC LSB per level unit of the looped-back DAC word, from 1 UI early."""
    return 2.0 * np.array([pre, main, post1, post2], dtype=float)


def mmse_reference(response, sigma, main_pos, pre=1):
    """Unbiased error and first post-cursor of the MMSE FFE and DFE.

    Both are in level units, so they scale by the level unit of the lane.
    """
    noise = np.zeros(N_TAPS)
    noise[0] = sigma ** 2 + QUANT_NOISE
    result = solve_mmse(response, noise, main_pos, pre)
    return {"error": result["sigma"] / result["main_gain"],
            "post": result["post"] / result["main_gain"],
            "snr_db": result["snr_db"]}


def level_unit(coef):
    """Half the mean spacing of the live levels, in FFE output LSB."""
    return (coef.level[3] - coef.level[0]) / 6.0


def sample_power(response, sigma):
    return 5.0 * float(np.sum(response ** 2)) + sigma ** 2 + QUANT_NOISE


def mse_limit(reference, unit, response, sigma):
    """Largest MSE register value that passes.

    The MMSE error at the lane's level unit is raised by MSE_MARGIN_DB for
    sign-sign misadjustment and the dead zone, then the output rounding and
    the rounding of all 24 taps to their codes are added.
    """
    modelled = (reference["error"] * unit) ** 2
    tap_rounding = N_TAPS * sample_power(response, sigma) \
        * (FFE_GAIN / TAP_ONE) ** 2 * QUANT_NOISE
    return modelled * 10 ** (MSE_MARGIN_DB / 10) + QUANT_NOISE + tap_rounding


def post_cursor(taps, response, main_pos):
    """First post-cursor of the FFE output in FFE output LSB per level unit.

    response[j + 1] is the ADC response j UI after a symbol's main-cursor
    sample, and output n of symbol n sees c(k) x(n + m - k) / 32.
    """
    total = 0.0
    for k, tap in enumerate(taps):
        lag = main_pos - k + 1
        if 0 <= lag + 1 < len(response):
            total += tap * response[lag + 1]
    return total / 32.0


# =============================================================================
# Datapath
# =============================================================================
def rnd(value, shift):
    half = 1 << (shift - 1)
    return np.where(value < 0, value + half - 1, value + half) >> shift


def sign(value):
    return np.where(value >= 0, 1, -1)


def detect(y, level, feedback, seed):
    """Serial DFE with feedback F(p1, p2) from the seed pair (d(-1), d(-2))."""
    thresholds = np.array([level[0] + level[1], level[1] + level[2],
                           level[2] + level[3]])
    flat = np.asarray(feedback).reshape(16)
    candidates = (2 * (y[:, None, None] - flat[None, :, None])
                  >= thresholds[None, None, :]).sum(2)
    out = np.empty(len(y), dtype=np.int64)
    last, before = seed
    for index, row in enumerate(candidates.tolist()):
        last, before = row[4 * last + before], last
        out[index] = last
    return out


def feedback_tables(coef, level):
    """F(p1, p2) of the two DFE taps and of the 1+aD target, 4 x 4 each."""
    taps = (coef.h1 * LEVEL_VALUES[:, None]
            + coef.h2 * LEVEL_VALUES[None, :])
    target = np.repeat(rnd(coef.a * level, 8)[:, None], 4, axis=1)
    return taps, target


def fir_channel(symbols, fir, sigma, rng):
    """Looped-back DAC word times two with noise, as the adaptation bench."""
    values = LEVEL_VALUES[symbols]
    pre, main, post1, post2 = fir
    dac = main * values
    dac[:-1] += pre * values[1:]
    dac[1:] += post1 * values[:-1]
    dac[2:] += post2 * values[:-2]
    dac = np.clip(dac, -64, 63)
    analog = 2 * dac + rng.normal(0.0, sigma, len(dac))
    return np.clip(np.rint(analog), -128, 127).astype(np.int64)


# =============================================================================
# Loops
# =============================================================================
def gear_window(win, track_win):
    """Window exponent of the tracking gear, WIN plus TRK_WIN up to 15."""
    return min(win + track_win, WIN_MAX)


def gear_dead_zone(dead_zone, track_dead_zone):
    """Dead zone of the tracking gear, DEAD_ZONE shifted down by TRK_DZ."""
    return dead_zone >> track_dead_zone


def frozen_of(word):
    """Coefficients that an ADAPT_FREEZE word holds, by sum index."""
    frozen = [k for k in range(N_TAPS)
              if REGS.get("ADAPT_FREEZE", "TAP", word) >> k & 1]
    if REGS.get("ADAPT_FREEZE", "H1", word):
        frozen.append(H1)
    if REGS.get("ADAPT_FREEZE", "A", word):
        frozen.append(A)
    if REGS.get("ADAPT_FREEZE", "LEVELS", word):
        frozen += [LEVEL + q for q in range(4)]
    if REGS.get("ADAPT_FREEZE", "H2", word):
        frozen.append(H2)
    return tuple(frozen)


RESET_FROZEN = frozen_of(CONTROL_RESET["ADAPT_FREEZE"])


def run(samples, start, mode_mlse, main_pos, window, dead_zone,
        restart=True, main_en=False, track=None, closes=None,
        frozen=RESET_FROZEN, commit=None, stage=2, link_up=False,
        span_zone=None, rate=RATE_R106):
    """Adapt from start over the ADC words in samples (one row per cycle).

    Every coefficient but c(m) adapts, with the window, dead zone, term
    weights, group visits and DFE span of the Adaptation rules. main_en
    adapts c(m) as well and holds L(3) as the gain reference. track is
    (cycle, window, dead zone) of the tracking gear, which applies to the
    windows that close from that cycle on, in stage 2. stage is the
    adaptation stage (1 or 2) of the windows before that, and 2 for manual
    adaptation. link_up sets i_link_up high in the windows of stage 2, as
    in the tracking state of the sequencer, and leaves it low otherwise, as
    in manual adaptation. span_zone is DEAD_ZONE, the dead zone of both
    gears while the DFE span rule is active and the link is up, by default
    dead_zone. restart applies the window
    restart after a step. frozen lists coefficients (taps 0 to 23, then h1,
    a, the four levels and h2) that never step, by default those of the
    reset value of ADAPT_FREEZE. closes, if given, collects the cycles in
    which windows close. commit is (cycle, set, mode_mlse) of a host commit
    whose set is live from that cycle. The loops do not run before it, and
    the datapath runs there on start in DFE mode. A set committed in MLSE
    mode with h2 not zero is live in DFE mode with the switch pending: each
    visit of h2 steps it one LSB toward zero unless T = c(m + 3) is allowed
    and due in that window and h2 did not wait at its visit before, and the
    step that reaches zero puts the live set in MLSE mode. The mode of the
    final set is in its mode_mlse field. rate sets the rate in force, in
    which every dead zone bound is doubled in R212, and the words hold the
    active symbols of that rate.
    Returns the final set and the MSE of every word (first 128 errors,
    clipped at 255).
    """
    loops = Loops(start, mode_mlse, main_pos, window, dead_zone,
                  restart=restart, main_en=main_en, track=track,
                  closes=closes, frozen=frozen, commit=commit, stage=stage,
                  link_up=link_up, span_zone=span_zone, rate=rate)
    for word in samples:
        loops.step(word)
    return loops.live, np.array(loops.mse)


class Loops:
    """The loops of run(), one cycle at a time.

    begin() puts the set of the next cycle in force, so that its mode is
    known before the word of that cycle arrives. The steps of a window are
    decided when it closes, with the mode, stage, link and recorded
    directions of that cycle, which hold until its last visit. The
    directions are cleared in every cycle in which the rule is not active
    or the link is down.
    """

    def __init__(self, start, mode_mlse, main_pos, window, dead_zone,
                 restart=True, main_en=False, track=None, closes=None,
                 frozen=RESET_FROZEN, commit=None, stage=2, link_up=False,
                 span_zone=None, rate=RATE_R106):
        self.live = start.copy()
        self.rate = rate
        self.shift = rate_shift(rate)
        self.mode_mlse = mode_mlse
        self.main_pos = main_pos
        self.window = window
        self.dead_zone = dead_zone
        self.restart = restart
        self.main_en = main_en
        self.track = track
        self.closes = closes
        self.frozen = frozen
        self.commit = commit
        self.stage = stage
        self.link_up = link_up
        self.span_zone = dead_zone if span_zone is None else span_zone
        self.directions = {}
        self.tail = np.zeros(N_TAPS - 1, dtype=np.int64)
        self.seed = (0, 0)
        self.pending = []
        self.in_flight = []
        self.sums = np.zeros(N_COEF)
        self.count = 0
        self.discard_until = -1
        self.mse = []
        self.switching = False
        self.drain_wait = False
        self.drain_waits = 0
        self.cycle = 0
        self.begun = False
        if commit is not None:
            self.mode_mlse = False
            self.discard_until = commit[0] + TERM_DELAY

    def begin(self):
        if self.begun:
            return self.live
        self.begun = True
        cycle = self.cycle
        live = self.live
        if self.commit is not None and cycle == self.commit[0]:
            _, committed, committed_mode = self.commit
            live = self.live = committed.copy()
            self.mode_mlse = committed_mode
            self.switching = bool(committed_mode and live.h2)
            self.drain_wait = False
            if self.switching:
                self.mode_mlse = False
            self.pending = []
            self.directions = {}

        # A step that moves the set restarts the window at the end of the
        # cycle before it is live. Clamped and frozen steps leave it running.
        for landing in [item for item in self.pending if item[0] <= cycle]:
            _, group, steps = landing
            if apply_group(live, group, steps) and self.restart:
                self.sums = np.zeros(N_COEF)
                self.count = 0
                self.discard_until = cycle + TERM_DELAY
            if self.switching and live.h2 == 0:
                self.switching = False
                self.drain_wait = False
                self.mode_mlse = True
        self.pending = [item for item in self.pending if item[0] > cycle]
        live.mode_mlse = self.mode_mlse
        if not self.span_active() or not self.link_at(cycle):
            self.directions = {}
        return live

    def step(self, word):
        self.begin()
        cycle = self.cycle
        mode_mlse = self.mode_mlse
        now = self.live.copy()
        extended = np.concatenate((self.tail, word))
        self.tail = extended[-(N_TAPS - 1):]
        y = np.clip(rnd(np.convolve(extended, now.taps, "valid"), 5), -512, 511)
        tap_fb, target_fb = feedback_tables(now, now.level)
        active = target_fb if mode_mlse else tap_fb
        other = tap_fb if mode_mlse else target_fb
        seed = self.seed
        decisions = detect(y, now.level, active, seed)
        previous = np.concatenate(([seed[0]], decisions[:-1]))
        second = np.concatenate((seed[::-1], decisions[:-2]))
        self.seed = (int(decisions[-1]), int(decisions[-2]))
        error = y - active[previous, second] - now.level[decisions]
        self.mse.append(float(np.mean(np.minimum(np.abs(error[:128]), 255)
                                      ** 2)))

        # word terms
        error_sign = sign(error)
        prev_sign = np.where(previous >= 2, 1, -1)
        second_sign = np.where(second >= 2, 1, -1)
        term = np.zeros(N_COEF)
        # row k holds the regressor of tap k, extended[N_TAPS - 1 - k:][:n_act]
        n_act = len(word)
        regressors = np.lib.stride_tricks.sliding_window_view(extended, n_act)[::-1]
        term[:N_TAPS] = -(sign(regressors) @ error_sign)
        picked = np.arange(DECIMATION - 1, n_act, DECIMATION)
        other_error = (y[picked] - other[previous[picked], second[picked]]
                       - now.level[decisions[picked]])
        other_sign = sign(other_error)
        inactive = DECIMATION * np.sum(other_sign * prev_sign[picked])
        active_term = np.sum(error_sign * prev_sign)
        term[H1] = inactive if mode_mlse else active_term
        term[A] = active_term if mode_mlse else inactive
        term[H2] = (DECIMATION * np.sum(other_sign * second_sign[picked])
                    if mode_mlse else np.sum(error_sign * second_sign))
        for q in range(4):
            term[LEVEL + q] = 4 * np.sum(error_sign[decisions == q])
        self.in_flight.append((cycle + TERM_DELAY, term))

        # window sums, close and visits
        while self.in_flight and self.in_flight[0][0] <= cycle:
            arrival, term = self.in_flight.pop(0)
            if arrival < self.discard_until:
                continue
            self.sums += term
            self.count += 1
            length, zone, _ = self.gear_at(arrival)
            if self.count < length:
                continue
            if self.closes is not None:
                self.closes.append(arrival)
            steps = self.decide(self.sums, length, zone,
                                self.link_at(arrival))
            for group in range(GROUPS):
                self.pending.append((arrival + VISIT_DELAY + group, group,
                                     steps))
            self.sums = np.zeros(N_COEF)
            self.count = 0
        self.cycle += 1
        self.begun = False

    def gear_at(self, cycle):
        """Window length, dead zone and stage of the windows of a cycle."""
        if self.track is not None and cycle >= self.track[0]:
            return self.track[1], self.track[2], 2
        return self.window, self.dead_zone, self.stage

    def link_at(self, cycle):
        return self.link_up and self.gear_at(cycle)[2] == 2

    def span_active(self):
        """DFE span rule in force: DFE mode, no switch pending."""
        return not self.mode_mlse and not self.switching

    def allowed(self):
        """Coefficients that may step, by sum index."""
        allowed = np.ones(N_COEF, dtype=bool)
        allowed[LEVEL + 3 if self.main_en else self.main_pos] = False
        allowed[list(self.frozen)] = False
        return allowed

    def decide(self, sums, length, zone, link_up):
        """Steps of a closed window, one direction per sum index.

        With the DFE span rule active the transfer acts while h2 may step.
        With the link up as well the dead zone is span_zone, the pair and
        reversal parts act and the directions of the requests are recorded.
        Every other close clears them.
        """
        active = self.span_active()
        holding = active and link_up
        if holding:
            zone = self.span_zone
        bound = (zone * length) << self.shift
        steps = np.where(sums > bound, 1, np.where(sums < -bound, -1, 0))
        allowed = self.allowed()
        if not holding:
            self.directions = {}
        if active:
            transfer = transfer_tap(self.main_pos)
            partners = span_partners(self.main_pos)
            for index in range(N_COEF):
                partner_due = 0
                partner = {"h1": H1, "h2": H2}.get(partners.get(index))
                if partner is not None and allowed[partner]:
                    partner_due = due_direction(int(sums[partner]), bound)
                is_transfer = index == transfer
                shifting = is_transfer and allowed[H2]
                steps[index] = span_request(
                    int(steps[index]), int(sums[index]), bound, link_up,
                    transfer=int(self.live.taps[index]) if shifting
                    else None,
                    partner_due=partner_due,
                    recorded=0 if is_transfer
                    else self.directions.get(index, 0))
        if self.switching:
            steps[H2] = self.drain_step(sums, bound, allowed)
        steps[~allowed] = 0
        if holding:
            transfer = transfer_tap(self.main_pos)
            for index in np.flatnonzero(steps):
                if index != transfer:
                    self.directions[int(index)] = int(steps[index])
        return steps

    def drain_step(self, sums, bound, allowed):
        """Step of h2 while the switch is pending: one LSB toward zero,
        except on a window on which T is allowed and due while the wait
        flag is clear. The visit sets the flag if h2 waits and clears it
        otherwise. drain_waits counts the waits on which h2 may step."""
        transfer = transfer_tap(self.main_pos)
        wait = (not self.drain_wait and transfer is not None
                and bool(allowed[transfer])
                and bool(due_direction(int(sums[transfer]), bound)))
        self.drain_wait = wait
        if wait:
            self.drain_waits += int(allowed[H2])
            return 0
        return -int(np.sign(self.live.h2))


def apply_group(live, group, steps):
    """Steps of one visit group: four taps, h1, a and levels 0 and 1, or
    levels 2 and 3 and h2 (the VGA code of that group is not modelled).

    Returns whether any coefficient of the set moved.
    """
    taps, level = live.taps.copy(), live.level.copy()
    h1, h2, a = live.h1, live.h2, live.a
    if group < N_TAPS // 4:
        for k in range(4 * group, 4 * group + 4):
            live.taps[k] = np.clip(live.taps[k] + steps[k], *TAP_RANGE)
    elif group == N_TAPS // 4:
        live.h1 = int(np.clip(live.h1 + steps[H1], *TAP_RANGE))
        live.a = int(np.clip(live.a + steps[A], *A_RANGE))
        for q in (0, 1):
            live.level[q] = np.clip(live.level[q] + steps[LEVEL + q],
                                    *TAP_RANGE)
    else:
        for q in (2, 3):
            live.level[q] = np.clip(live.level[q] + steps[LEVEL + q],
                                    *TAP_RANGE)
        live.h2 = int(np.clip(live.h2 + steps[H2], *TAP_RANGE))
    return (h1 != live.h1 or h2 != live.h2 or a != live.a
            or not np.array_equal(taps, live.taps)
            or not np.array_equal(level, live.level))
