# =============================================================================
# nt_tb_echo.py : lane on a channel with a strong second post-cursor
# =============================================================================

from dataclasses import replace

import numpy as np
from scipy.linalg import solve, toeplitz

from nt_adc import Adc
from nt_channel import Channel
from nt_floatrx import (CTLE_CODE, SYMBOL_POWER, TAPS, VGA_CODE, best_setting,
                        noise_lags, quantize, round_half_away, symbol_response)
from nt_ref import MODE_DFE, MODE_MLSE, CoefSet
from nt_tb import N_SYM, adc_size
from nt_regmap import CONTROL_RESET, PROFILE_RESET
from nt_tb_channel import (ALIGN_CENTRE, ALIGN_SPAN, CDR_NOISE, LOST_WORDS,
                           PI_STEPS, SEARCH_EVERY, WORD_ERROR_LIMIT,
                           RecoveryStream, SequencerBench, coef_set,
                           sequencer_start)
from nt_tb_link import LINK_ALLOWANCE, vga_target
from nt_tb_loops import STATE_CODE

# =============================================================================
# Channel
# =============================================================================
# A reflection 2 UI behind the direct path on the 20 dB class channel. The
# two-tap MMSE set leaves about 18 FFE output LSB of second post-cursor to h2
# against a first post-cursor of about 47 and levels of about 82 and 245.
ECHO_LOSS_DB = 20.0
ECHO_UI = 2.0
ECHO_GAIN = 0.15
ECHO_NOISE = CDR_NOISE
START_ERROR = 16                # PI steps from the solved phase at start

# Adaptation window of the tracking gear of the fast-acquire profile at reset
FAST = 1
ADAPT_WIN = PROFILE_RESET[FAST]["PROF_ADAPT"] & 0xF
TRK_WIN = PROFILE_RESET[FAST]["PROF_ADAPT"] >> 20 & 0x7
TRACK_WINDOW = 2 ** (min(ADAPT_WIN + TRK_WIN, 15) + 4)
MSE_LIMIT_RESET = CONTROL_RESET["GUARD"] & 0xFFFF

TRACK = STATE_CODE["TRACK"]
DFE_REG = 24                    # bank register index of DFE
SEAM_SEARCH = 16 * N_SYM        # a seam moves the time-indexed offset by D words


def echo_channel(noise=ECHO_NOISE):
    return Channel(loss_db=ECHO_LOSS_DB, noise_rms=noise, echo_ui=ECHO_UI,
                   echo_gain=ECHO_GAIN)


# =============================================================================
# Two-tap MMSE set
# =============================================================================
def solve_two_tap(response, noise, main, pre, taps=TAPS):
    """Joint MMSE of the FFE taps and the first two post-cursors.

    Row k of the matrix is output n + main seeing x(n + main - k), column r
    symbol n - r, as in the one-tap solution of the receiver model.
    """
    span = len(response)
    reach = np.arange(-taps - pre, span)
    index = main - np.arange(taps)[:, None] + reach[None, :] + pre
    inside = (index >= 0) & (index < span)
    matrix = np.where(inside, response[np.clip(index, 0, span - 1)], 0.0)
    cursor = int(np.nonzero(reach == 0)[0][0])

    size = taps + 2
    gram = np.zeros((size, size))
    gram[:taps, :taps] = SYMBOL_POWER * matrix @ matrix.T + toeplitz(noise[:taps])
    for post in (1, 2):
        column = SYMBOL_POWER * matrix[:, cursor + post]
        gram[:taps, taps + post - 1] = column
        gram[taps + post - 1, :taps] = column
        gram[taps + post - 1, taps + post - 1] = SYMBOL_POWER
    cross = np.zeros(size)
    cross[:taps] = SYMBOL_POWER * matrix[:, cursor]
    weights = solve(gram, cross, assume_a="pos")
    equalized = weights[:taps] @ matrix
    return {"taps": weights[:taps], "main_gain": equalized[cursor],
            "post": equalized[cursor + 1], "post2": equalized[cursor + 2],
            "matrix": matrix, "cursor": cursor}


def two_tap_set(channel, one_tap, vga=VGA_CODE, ctle=CTLE_CODE):
    """Two-tap set at the phase and m of the one-tap solution, DFE mode.

    Scaled and rounded as the reset set is, with h1 and h2 from the response
    of the rounded taps.
    """
    noise = noise_lags(channel, ctle, vga)
    response = symbol_response(channel, ctle, vga, one_tap["phase"])
    setting = solve_two_tap(response, noise, one_tap["main"], channel.PRE)
    two = quantize(dict(setting, main=one_tap["main"]))
    equalized = two["ffe"] / 32 @ setting["matrix"]
    h2 = int(round_half_away(equalized[setting["cursor"] + 2]))
    return replace(coef_set("dfe", two, vga=vga, ctle=ctle), h2=h2)


# =============================================================================
# Host words against the far-end stream across seams
# =============================================================================
class SeamStream(RecoveryStream):
    """RecoveryStream that follows a seam without losing the alignment.

    Words are indexed by time, so a mode change moves the offset by D words
    in one step. A lost word is searched within SEAM_SEARCH symbols of the
    last offset before the wide search, and every aligned word is recorded
    as (time, far-end symbol index, errors).
    """

    def __init__(self, tx, centre):
        super().__init__(tx, centre)
        self.words = []

    def check(self, cycle, index, symbols):
        self.pull()
        count = None
        if self.offset is not None:
            count = self.count(symbols, index + self.offset)
            if count is None or count > WORD_ERROR_LIMIT:
                offset, found = self.search(symbols, index, self.offset, SEAM_SEARCH)
                if offset is not None and found <= WORD_ERROR_LIMIT:
                    if offset != self.offset:
                        self.slips.append((cycle, self.offset, offset))
                    self.offset = offset
                    count = found
            self.bad_run = self.bad_run + 1 if (count is None
                                                or count > WORD_ERROR_LIMIT) else 0
            if self.bad_run >= LOST_WORDS:
                self.centre = self.offset
                self.offset = None
                count = None
        else:
            self.since_search += 1
            if self.since_search >= SEARCH_EVERY:
                self.since_search = 0
                offset, found = self.search(symbols, index, self.centre, ALIGN_SPAN)
                if offset is not None and found <= WORD_ERROR_LIMIT:
                    self.offset = offset
                    self.bad_run = 0
                    count = found
        if count is not None and count <= WORD_ERROR_LIMIT:
            self.words.append((cycle, index + self.offset, count))
        reach = self.offset if self.offset is not None else self.centre
        self.trim(index + reach - 2 * ALIGN_SPAN)
        return count


# =============================================================================
# Bench
# =============================================================================
class EchoBench(SequencerBench):
    """Sequencer bench on the echo channel, in lockstep with the closed lane.

    Per cycle after reset it keeps o_link_up, o_rx_valid and the symbol
    errors of the host word (None for a word that could not be aligned).
    """

    def __init__(self, dut, test, seed, max_cycles, two_tap):
        super().__init__(dut, test, seed, max_cycles, start_error=START_ERROR,
                         noise=ECHO_NOISE, follow=True)
        self.channel = echo_channel()
        self.setting = best_setting(self.channel, CTLE_CODE, VGA_CODE)
        self.pi_optimum = int(round(self.setting["phase"] * PI_STEPS))
        self.quantized = quantize(self.setting)
        self.one_tap = coef_set("dfe", self.quantized, vga=VGA_CODE, ctle=CTLE_CODE)
        self.two_tap = two_tap_set(self.channel, self.setting)
        self.start_set = self.two_tap if two_tap else self.one_tap
        phase = ((self.pi_optimum + START_ERROR) % PI_STEPS) / PI_STEPS
        self.adc = Adc(self.channel, self.tx, ppm=0.0, phase=phase, pi_code=0,
                       vga_code=32, ctle_code=0, seed=seed + 1,
                       **adc_size())
        self.adc_step = self.adc.step
        self.adc.step = self.step_with_faults
        self.stream = SeamStream(self.tx, ALIGN_CENTRE)
        self.links = []
        self.ages = []
        self.valids = []
        self.counts = []
        self.model_live = []        # (mode, h2, drain waits) of the model
        self._count = None
        check = self.stream.check

        def recording(cycle, index, symbols):
            self._count = check(cycle, index, symbols)
            return self._count

        self.stream.check = recording

    def committed_set(self):
        return self.start_set

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        self._count = None
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if reset:
            return
        self.links.append(self.link_up)
        self.ages.append(self.ages[-1] + 1 if self.link_up and self.ages else
                         int(self.link_up))
        self.valids.append(self.rx_valid)
        self.counts.append(self._count if self.rx_valid else None)
        adapt = self.lane.adapt
        self.model_live.append((adapt.live.mode, adapt.live.h2,
                                adapt.drain_waits))

    # -------------------------------------------------------------------------
    # Queries by cycle after reset
    # -------------------------------------------------------------------------
    def wrong_words(self, since=0, allowance=LINK_ALLOWANCE):
        """Cycles with o_link_up high past the allowance and a word not clean."""
        return [cycle for cycle in range(since, len(self.links))
                if self.ages[cycle] > allowance and self.valids[cycle]
                and self.counts[cycle] != 0]

    async def run_cycles(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_link(self, held, limit):
        """Run until o_link_up has been high for held cycles; returns its rise."""
        end = self.cycle + limit
        while self.cycle < end:
            await self.step()
            if self.ages and self.ages[-1] >= held:
                return self.cycle - self.ages[-1] + 1
        return None

    def valid_low_while_up(self, since=0):
        return [cycle for cycle in range(since, len(self.links))
                if self.links[cycle] and not self.valids[cycle]]

    def far_word_steps(self, first, last):
        """(cycle, far-end step in words) between aligned valid words.

        The stream counts in bench time, which runs on through the reset
        cycles, so its times are moved to cycles after the reset.
        """
        shift = self.time - self.cycle
        words = [(when - shift, far) for when, far, _ in self.stream.words
                 if first <= when - shift <= last]
        return [(later[0], (later[1] - earlier[1]) / N_SYM)
                for earlier, later in zip(words, words[1:])]

    async def read_state(self):
        word = await self.read(self.regs.addr("SEQ_STATUS"))
        return self.regs.get("SEQ_STATUS", "STATE", word)

    async def bank_mode_h2(self, bank):
        """(MODE, h2) of a bank from its CFG and DFE registers."""
        cfg = await self.read(self.regs.bank(bank, "CFG"))
        dfe = await self.read(self.regs.bank(bank, "DFE"))
        coef = CoefSet.from_bank_words([0] * DFE_REG + [dfe] + [0] * 6 + [cfg])
        return coef.mode, coef.h2

    async def live(self):
        return CoefSet.from_bank_words(await self.read_bank("LIVE"))

    async def commit_mode(self, mode, h2_away=0):
        """Commit the live set back with a detector mode; returns cycle c.

        c is the cycle in which the commit is applied, the cycle after the
        access phase of CMD.COMMIT. h2_away moves h2 that many codes away
        from zero.
        """
        live = await self.live()
        h2 = live.h2 + (h2_away if live.h2 >= 0 else -h2_away)
        coef = replace(live, mode=mode, h2=h2)
        transfer = await self.commit_set(coef)
        return transfer.access_cycle + 1, coef


async def echo_start(bench, freeze_h2=False):
    """Commit the start set with its VGA target, then the sequencer on.

    Returns the cycle after the CTRL write. The guard keeps its reset MSE
    limit, so that the MSE of MLSE mode before the FFE has taken over the
    second post-cursor is no divergence. ADAPT_FREEZE is written either
    way, so that h2 is free or frozen as the case asks whatever the reset
    value of its bit.
    """
    regs = bench.regs
    await bench.start(3)
    adapt_ctrl = regs.put("ADAPT_CTRL", "VGA_TARGET",
                          vga_target(bench, bench.start_set),
                          CONTROL_RESET["ADAPT_CTRL"])
    freeze = regs.put("ADAPT_FREEZE", "H2", int(freeze_h2))
    extra = [(regs.addr("ADAPT_CTRL"), adapt_ctrl),
             (regs.addr("ADAPT_FREEZE"), freeze)]
    return await sequencer_start(bench, MSE_LIMIT_RESET, extra=extra, reset=False)


def describe(coef):
    return (f"mode {coef.mode}, m {coef.main_pos}, h1 {coef.h1}, h2 {coef.h2}, "
            f"a {coef.a}, levels {coef.level}")


MODES = {MODE_DFE: "DFE", MODE_MLSE: "MLSE"}
