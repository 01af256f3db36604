# =============================================================================
# test_rate_faults.py : restores and fallback after a rate change
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import LOOPBACK_SET, unpack_bits
from nt_tb import RATE_NAMES, RATE_R106, RATE_R212, active_symbols
from nt_tb_adapt import (AdaptBench, bring_up, configure_sequencer, recover,
                         signal_loss, stuck_slice)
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
# In the external loopback the ADC phase does not follow the PI code, so a
# stuck slice alone takes neither lock nor the signal and forces no restore.
# Each injection therefore cuts the signal for LOSS_CYCLES while the slice
# is stuck, from LOSS_START cycles into the fault.
LOSS_START = 500
LOSS_CYCLES = 600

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

    def compare(self, out, live):
        super().compare(out, live)
        if self.prbs_watch:
            self.check_link_word()
        if self.watch_from is None or self.cycle < self.watch_from:
            return
        codes = (self.port("o_vga_code"), self.port("o_ctle_code"))
        self.expect(codes != (OLD_SET.vga, OLD_SET.ctle),
                    f"VGA and CTLE codes in {RATE_NAMES[self.rate]}",
                    "no set committed in the old rate", codes)


    def check_link_word(self):
        """A host word while o_link_up is high holds PRBS-31,
        s(n) = s(n-31) xor s(n-28), over its active bits."""
        if not (self.port("o_link_up") and self.port("o_rx_valid")):
            return
        count = 2 * active_symbols(self.rate)
        bits = unpack_bits(self.port("o_rx_data") & ((1 << count) - 1), count)
        wrong = np.flatnonzero(bits[31:] ^ bits[:-31] ^ bits[3:-28])
        self.expect(not len(wrong), f"host word in {RATE_NAMES[self.rate]} with "
                    f"o_link_up high, bit {31 + int(wrong[0]) if len(wrong) else 0}",
                    "PRBS-31", f"{len(wrong)} bits off the recurrence")
        self.link_words[self.rate] += 1


async def change_and_faults(dut, name, seed, old_rate, new_rate):
    bench = RateFaultBench(dut, name, seed, max_cycles=90000)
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
    await bench.run(600)

    # a stuck slice after every TRACK entry until the fallback
    history = []
    start_status = await bench.seq_status()
    for number in range(INJECTIONS):
        slice_index = int(bench.rng.integers(0, 32))
        code = int(bench.rng.integers(-128, 128))
        start = bench.cycle + 1
        stuck = stuck_slice(slice_index, code)
        bench.fault = stuck
        await bench.watch(LOSS_START)
        bench.fault = lambda samples: signal_loss(stuck(samples))
        await bench.watch(LOSS_CYCLES)
        bench.fault = stuck
        await bench.watch(FAULT_CYCLES - LOSS_START - LOSS_CYCLES)
        bench.fault = None
        label = (f"injection {number} (slice {slice_index} stuck at {code}, "
                 f"cycles {start} to {bench.cycle}, signal cut from "
                 f"{start + LOSS_START} for {LOSS_CYCLES}) in {RATE_NAMES[new_rate]}")
        await recover(bench, start, label)
        status = await bench.seq_status()
        history.append((slice_index, code, start,
                        status["ROLLBACKS"] - start_status["ROLLBACKS"],
                        status["FALLBACKS"] - start_status["FALLBACKS"]))
        if history[-1][4]:
            break
        await bench.run(300)

    stimulus = (f"stuck slices after the change to {RATE_NAMES[new_rate]}, "
                f"SEQ_CTRL.MAX_ROLLBACK {MAX_ROLLBACK}, (slice, code, start, "
                f"rollbacks, fallbacks) {history}")
    bench.expect(history[-1][3] >= 1 and history[-1][4] >= 1,
                 f"{stimulus}: restores and a fallback", "both", history[-1][3:])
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
        await bench.run(500)
    bench.expect(min(bench.link_words.values()) > 500, "host words checked with "
                 "o_link_up high in each rate", "more than 500", bench.link_words)
    bench.finish()
