# =============================================================================
# nt_tb_adapt.py : adaptation and fault-recovery testbench helpers
# =============================================================================

import numpy as np

from nt_adapt_loops import (MSE_MARGIN_DB, TAP_TOLERANCE, fir_response,  # noqa: F401
                            level_unit, mmse_reference, mse_limit)
from nt_ref import N_SLICE, N_SYM, N_TAPS, SRC_PRBS31, CoefSet
from nt_tb_loops import STATE_CODE, LoopBench

# =============================================================================
# Constants
# =============================================================================
NORMAL = 0
FAST = 1
CLEAN_WINDOW = 256
RECOVERY_BOUND = 30000
STATE_NAME = {code: name for name, code in STATE_CODE.items()}


# =============================================================================
# Register words
# =============================================================================
def adapt_word(regs, win, dead_zone, slice_win=0):
    word = regs.put("PROF_ADAPT", "WIN", win)
    word = regs.put("PROF_ADAPT", "DEAD_ZONE", dead_zone, word)
    return regs.put("PROF_ADAPT", "SLICE_WIN", slice_win, word)


def freeze_word(regs, taps=(), h1=False, a=False, levels=False, vga=False):
    word = sum(1 << tap for tap in taps)
    for name, on in (("H1", h1), ("A", a), ("LEVELS", levels), ("VGA", vga)):
        if on:
            word = regs.put("ADAPT_FREEZE", name, 1, word)
    return word


def guard_word(regs, mse_limit, min_spacing=32):
    word = regs.put("GUARD", "MSE_LIMIT", mse_limit)
    return regs.put("GUARD", "MIN_SPACING", min_spacing, word)


def start_set(mode, main_pos, gain, level, h1=0, a=0):
    taps = [0] * N_TAPS
    taps[main_pos] = gain
    return CoefSet(mode=mode, main_pos=main_pos, ffe=tuple(taps), h1=h1, a=a,
                   level=tuple(level))


# =============================================================================
# Bench
# =============================================================================
class AdaptBench(LoopBench):
    """External loopback through the ADC port, with noise and faults.

    The ADC word is the model's DAC word times two, plus Gaussian noise,
    rounded and clipped to the ADC range. A fault function, when set,
    rewrites the word.
    """

    def __init__(self, dut, test, seed, max_cycles, sigma=0.0):
        super().__init__(dut, test, seed, max_cycles)
        self.sigma = sigma
        self.scale = 1.0
        self.noise_rng = np.random.default_rng(seed + 0x0DD)
        self.fault = None
        self.adc_source = self.channel_word
        self.tx_source = lambda cycle: self.random_host()
        # adaptation moves the live set, which the lane model does not follow
        self.check_rx = False
        self.check_loops = False

    def channel_word(self, cycle):
        samples = self.scale * self.loop_word(cycle).astype(float)
        if self.sigma:
            samples += self.noise_rng.normal(0.0, self.sigma, N_SYM)
        samples = np.clip(np.rint(samples), -128, 127).astype(np.int64)
        if self.fault is not None:
            samples = self.fault(samples)
        return samples

    # -------------------------------------------------------------------------
    # Register shorthands
    # -------------------------------------------------------------------------
    async def live(self):
        return CoefSet.from_bank_words(await self.read_bank("LIVE"))

    async def mse_windows(self, count, window):
        """MSE register once per window, starting one window from now."""
        values = []
        for _ in range(count):
            await self.run(window)
            values.append(await self.read(self.regs.addr("MSE")))
        return values

    async def clean_window(self, cycles=CLEAN_WINDOW):
        """Clear the counters, run, and return (lock, bit errors)."""
        regs = self.regs
        await self.command("CLR_CNT")
        await self.run(cycles)
        lock = regs.get("CHK_STATUS", "LOCK",
                        await self.read(regs.addr("CHK_STATUS")))
        errors = await self.read(regs.addr("CHK_ERR_BITS"))
        return lock, errors

    async def events(self):
        regs = self.regs
        word = await self.read(regs.addr("INT_STATUS"))
        return {name: regs.get("INT_STATUS", name, word)
                for name in ("DIVERGE", "ROLLBACK", "FALLBACK", "LOS", "LOL",
                             "TIMEOUT", "LINK_UP")}

    async def seq_status(self):
        regs = self.regs
        word = await self.read(regs.addr("SEQ_STATUS"))
        return {name: regs.get("SEQ_STATUS", name, word)
                for name in ("STATE", "ROLLBACKS", "FALLBACKS", "TIMEOUTS")}


# =============================================================================
# Sequencer set-up
# =============================================================================
async def configure_sequencer(bench, snap_interval, snap_clean, mse_win,
                              mse_limit_value, adapt_win=0, dead_zone=8,
                              timeouts=(8, 8, 16, 32), max_rollback=4):
    """Fast-acquire profile with short windows, external loopback, PRBS-31."""
    regs = bench.regs
    await bench.write(regs.addr("PROF_ADAPT", FAST),
                      adapt_word(regs, adapt_win, dead_zone))
    sd, vga, cdr, adapt = timeouts
    await bench.write(regs.addr("PROF_TIMEOUT", FAST),
                      sd | vga << 8 | cdr << 16 | adapt << 24)
    await bench.write(regs.addr("PROF_SNAP", FAST),
                      snap_interval | snap_clean << 8)
    await bench.write(regs.addr("SIGDET"), 0 | 16 << 8 | 8 << 16)
    await bench.write(regs.addr("CDR_LOCK1"), 0)
    await bench.write(regs.addr("MON_CTRL"), mse_win | 4 << 8)
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_word(regs, vga=True))
    await bench.write(regs.addr("GUARD"), guard_word(regs, mse_limit_value))
    await bench.write(regs.addr("SEQ_CTRL"), max_rollback)
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    await bench.set_ctrl(loopback=0, tx_src=SRC_PRBS31, chk_pat=1, chk_en=1,
                         profile=FAST)


async def bring_up(bench, limit, label):
    """Enable the sequencer and wait for TRACK; returns the first TRACK poll."""
    await bench.set_ctrl(seq_en=1)
    sample = await bench.watch(
        limit, stop=lambda sample: sample[1] == STATE_CODE["TRACK"])
    if sample is None or sample[1] != STATE_CODE["TRACK"]:
        bench.fail(f"{label}: TRACK within {limit} cycles of SEQ_EN "
                   f"(state changes as (cycle, state): {state_trace(bench)})",
                   "TRACK", STATE_NAME.get(sample[1]) if sample else None)
    return sample


def state_trace(bench, since=None):
    """(cycle, state name) at every change of the polled state."""
    trace = []
    last = None
    for sample in bench.samples:
        if since is not None and sample[0] < since:
            continue
        if sample[1] != last:
            trace.append((sample[0], STATE_NAME.get(sample[1], sample[1])))
            last = sample[1]
    return trace[-30:]


# =============================================================================
# Faults
# =============================================================================
def signal_loss(samples):
    return np.zeros_like(samples)


def stuck_slice(slice_index, code):
    def fault(samples):
        samples = samples.copy()
        samples[np.arange(N_SYM) % N_SLICE == slice_index] = code
        return samples
    return fault


def amplitude_drop(samples):
    """A quarter of the signal, so every error and the window MSE explode."""
    return samples // 4


async def recover(bench, start, label, bound=RECOVERY_BOUND):
    """Wait for TRACK and then a clean checker window.

    Returns (TRACK poll cycle, cycle of the clean window's start). Fails if
    either does not come within bound cycles of start.
    """
    track = None
    while bench.cycle - start < bound:
        if track is None:
            left = bound - (bench.cycle - start)
            sample = await bench.watch(
                min(left, 2000),
                stop=lambda sample: sample[1] == STATE_CODE["TRACK"])
            if sample is not None and sample[1] == STATE_CODE["TRACK"]:
                track = sample[0]
            continue
        window_start = bench.cycle
        lock, errors = await bench.clean_window()
        state = (await bench.seq_status())["STATE"]
        if lock and errors == 0 and state == STATE_CODE["TRACK"]:
            return track, window_start
        if state != STATE_CODE["TRACK"]:
            track = None
    bench.fail(f"{label}: TRACK and a {CLEAN_WINDOW}-cycle error-free PRBS "
               f"window within {bound} cycles of cycle {start} (state "
               f"changes: {state_trace(bench, since=start)})",
               "recovery", f"TRACK at {track}, none clean")
