# =============================================================================
# test_rate_faults.py : restores and fallback after a rate change
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np
from cocotb.handle import Force, Release

from nt_ref import LOOPBACK_SET, unpack_bits
from nt_tb import RATE_NAMES, RATE_R106, RATE_R212, active_symbols
from nt_tb_adapt import (RECOVERY_BOUND, AdaptBench, bring_up,
                         configure_sequencer, stuck_slice)
from nt_tb_channel import BANK_FFE
from nt_tb_loops import STATE_CODE

SEED = 2671
FIR = {"pre": 0, "main": 21, "post1": 0, "post2": 0}
MSE_LIMIT = 1024
SNAP_INTERVAL = 4           # 1024 cycles
SNAP_CLEAN = 1              # 256 cycles
MSE_WIN = 2
MAX_ROLLBACK = 2
FAULT_CYCLES = 2000
INJECTIONS = 6
RECUR_DELAY = 64            # fault start after TRACK is seen
LINK_WORDS = 500            # host words checked with o_link_up high per change
LINK_BOUND = 6000
# In the external loopback the ADC phase does not follow the PI code, and a
# stuck slice alone takes neither lock nor the signal, so it forces no
# restore. While the slice is stuck, one FFE tap is walked to a diverged
# value through the forced step request, as in the fault campaign, and the
# guard's restores follow.
TAP_VALUES = (-361, 382)
LIVE_FFE_LSB = BANK_FFE     # FFE taps in the live bank, 10 bits each
TAP_BITS = 10

# A host set of the old rate: its VGA and CTLE codes are those of no reset
# set, preset or loopback set, and the VGA is frozen by the sequencer set-up
OLD_SET = replace(LOOPBACK_SET, vga=44, ctle=13)


class RateFaultBench(AdaptBench):
    """External loopback that fails on the old host set in force once the
    change has reached its last RESTART cycle."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.watch_from = None
        self.prbs_watch = False
        self.link_words = {RATE_R106: 0, RATE_R212: 0}
        self.tap_target = None
        self.tap_steps = 0

    def before_drive(self):
        """Step the target tap toward its value through the forced step
        request while it is off that value, and release the nets after."""
        if self.tap_target is None:
            return
        adapt = self.dut.u_adapt
        handles = (adapt.step_valid, adapt.step_up, adapt.step_down)
        if self.tap_target == "release":
            self.tap_target = None
            for handle in handles:
                handle.value = Release()
            return
        tap, value = self.tap_target
        field = (self.port("live_bank") >> (LIVE_FFE_LSB + tap * TAP_BITS)) & 0x3FF
        field -= (field >> (TAP_BITS - 1)) << TAP_BITS
        if field == value:
            for handle in handles:
                handle.value = Release()
            return
        up = 1 << tap if field < value else 0
        down = 1 << tap if field > value else 0
        for handle, word in zip(handles, (1, up, down)):
            handle.value = Force(word)
        self.tap_steps += 1

    def compare(self, out, live):
        super().compare(out, live)
        if self.prbs_watch:
            self.check_link_word()
        if self.watch_from is None or self.cycle < self.watch_from:
            return
        codes = (self.port("o_vga_code"), self.port("o_ctle_code"))
        self.expect(codes != (OLD_SET.vga, OLD_SET.ctle),
                    f"VGA and CTLE codes in {RATE_NAMES[self.line_rate]}",
                    "no set committed in the old rate", codes)


    def check_link_word(self):
        """A host word while o_link_up is high holds PRBS-31,
        s(n) = s(n-31) xor s(n-28), over its active bits."""
        if not (self.port("o_link_up") and self.port("o_rx_valid")):
            return
        count = 2 * active_symbols(self.line_rate)
        bits = unpack_bits(self.port("o_rx_data") & ((1 << count) - 1), count)
        wrong = np.flatnonzero(bits[31:] ^ bits[:-31] ^ bits[3:-28])
        self.expect(not len(wrong), f"host word in {RATE_NAMES[self.line_rate]} with "
                    f"o_link_up high, bit {31 + int(wrong[0]) if len(wrong) else 0}",
                    "PRBS-31", f"{len(wrong)} bits off the recurrence")
        self.link_words[self.line_rate] += 1


async def change_and_faults(dut, name, seed, old_rate, new_rate):
    bench = RateFaultBench(dut, name, seed, max_cycles=150000)
    await bench.start()
    if old_rate != RATE_R106:
        await bench.set_rate(old_rate)
    await bench.commit(OLD_SET)
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT, max_rollback=MAX_ROLLBACK)
    await bench.run(200)

    # the change under traffic, then the host's own set of the new rate
    change = await bench.set_rate(new_rate)
    bench.watch_from = change.first
    for bank in ("COMMITTED", "LASTGOOD", "LIVE"):
        words = await bench.read_bank(bank)
        bench.expect(words != list(OLD_SET.bank_words()),
                     f"{bank} bank after the change to {RATE_NAMES[new_rate]}",
                     "the reset set of the new rate", "the set committed before")
    await bench.commit_loopback_set()
    await bring_up(bench, 6000, f"start-up in {RATE_NAMES[new_rate]}")

    # A stuck slice and a diverged tap soon after TRACK, until the fallback.
    # The recovery time is the fault campaign's figure, so an injection does
    # not wait for a clean window, only for TRACK or the bound.
    history = []
    start_status = await bench.seq_status()
    for number in range(INJECTIONS):
        await bench.run(RECUR_DELAY)
        slice_index = int(bench.rng.integers(0, 32))
        code = int(bench.rng.integers(-128, 128))
        start = bench.cycle + 1
        tap = int(bench.rng.integers(0, 24))
        value = int(bench.rng.choice(TAP_VALUES))
        bench.fault = stuck_slice(slice_index, code)
        bench.tap_target = (tap, value)
        await bench.watch(FAULT_CYCLES)
        bench.fault = None
        bench.tap_target = "release"
        await bench.watch(RECOVERY_BOUND,
                          stop=lambda sample: sample[1] == STATE_CODE["TRACK"])
        status = await bench.seq_status()
        history.append((slice_index, code, tap, value, start,
                        status["ROLLBACKS"] - start_status["ROLLBACKS"],
                        status["FALLBACKS"] - start_status["FALLBACKS"]))
        if history[-1][-1]:
            break

    stimulus = (f"stuck slices and diverged taps after the change to {RATE_NAMES[new_rate]}, "
                f"SEQ_CTRL.MAX_ROLLBACK {MAX_ROLLBACK}, (slice, code, tap, value, "
                f"start, rollbacks, fallbacks) {history}")
    dut._log.info(f"{stimulus}, forced tap steps {bench.tap_steps}")
    bench.expect(history[-1][-2] >= 1 and history[-1][-1] >= 1,
                 f"{stimulus}: restores and a fallback", "both", history[-1][-2:])
    committed = await bench.read_bank("COMMITTED")
    bench.expect(committed == list(LOOPBACK_SET.bank_words()),
                 f"{stimulus}: COMMITTED after the fallback",
                 "the set committed in the new rate", "another set")
    for bank in ("LASTGOOD", "LIVE"):
        words = await bench.read_bank(bank)
        bench.expect(words != list(OLD_SET.bank_words()),
                     f"{stimulus}: {bank} after the fallback",
                     "a set of the new rate", "the set committed before the change")
    bench.finish()


@cocotb.test()
async def test_rate_stuck_slice_up(dut):
    """R106 to R212 after a host commit, then stuck slices to a fallback."""
    await change_and_faults(dut, "test_rate_stuck_slice_up", SEED, RATE_R106,
                            RATE_R212)


@cocotb.test()
async def test_rate_stuck_slice_down(dut):
    """R212 to R106 after a host commit, then stuck slices to a fallback."""
    await change_and_faults(dut, "test_rate_stuck_slice_down", SEED + 1,
                            RATE_R212, RATE_R106)


@cocotb.test()
async def test_rate_link_changes(dut):
    """Link-up in R106, a change to R212 under traffic with the sequencer
    running, link-up in R212, and back: every host word while o_link_up is
    high is PRBS-31, and the sequencer starts again from RESET."""
    bench = RateFaultBench(dut, "test_rate_link_changes", SEED + 2,
                           max_cycles=40000)
    await bench.start()
    await bench.commit_loopback_set()
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN, MSE_LIMIT)
    bench.prbs_watch = True
    await bring_up(bench, 6000, "start-up in R106")
    await bench.run(500)
    for rate in (RATE_R212, RATE_R106, RATE_R212):
        change = await bench.set_rate(rate)
        state = await bench.seq_state()
        bench.expect(state != STATE_CODE["TRACK"], f"sequencer state after the "
                     f"change to {RATE_NAMES[rate]} (last RESTART cycle "
                     f"{change.first})", "a state of the start-up", "TRACK")
        await bench.commit_loopback_set()
        await bench.wait_state({STATE_CODE["TRACK"]}, 8000,
                               f"link-up in {RATE_NAMES[rate]}")
        before = bench.link_words[rate]
        start = bench.cycle
        while bench.link_words[rate] - before < LINK_WORDS and bench.cycle - start < LINK_BOUND:
            await bench.step()
        bench.expect(bench.link_words[rate] - before >= LINK_WORDS,
                     f"host words checked with o_link_up high in {RATE_NAMES[rate]} "
                     f"within {LINK_BOUND} cycles of TRACK", f"at least {LINK_WORDS}",
                     bench.link_words[rate] - before)
    bench.finish()
