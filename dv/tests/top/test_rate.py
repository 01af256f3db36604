# =============================================================================
# test_rate.py : rate changes under traffic, commits, resets and APB
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import LOOPBACK_SET, SRC_HOST, CoefSet
from nt_tb import (PORT_SYM, RATE_NAMES, RATE_R106, RATE_R212, TX_LATENCY,
                   Bench, active_symbols, unpack)

SEED = 2601
FIR_MAIN = 21
LEVELS = np.array([-3, -1, 1, 3], dtype=np.int64)
# Gray b1 b0 of each level index: 00, 01, 11, 10
GRAY_BITS = ((0, 0), (1, 0), (1, 1), (0, 1))

# A set that differs from both reset sets in every field the banks read back
OTHER_SET = replace(CoefSet().with_main(2), h1=12, h2=-4, vga=40, ctle=5)


class RateBench(Bench):
    """Bench that keeps every DAC word with the rate shown beside it."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.dac_words = []

    def compare(self, out, live):
        super().compare(out, live)
        self.dac_words.append((self.cycle, self.rate, self.port("o_dac_data")))


async def open_bench(dut, name, seed, max_cycles, loopback=True):
    bench = RateBench(dut, name, seed, max_cycles)
    await bench.start()
    await bench.set_fir(main=FIR_MAIN)
    if loopback:
        await bench.commit_loopback_set()
        await bench.set_ctrl(loopback=1, tx_src=SRC_HOST)
    return bench


def host_bits_of_dac(word, count):
    """Host bits of a DAC word sent with the main FIR tap alone, no precoding."""
    codes = unpack(word, 7, count, signed=True)
    level = codes // FIR_MAIN
    if np.any(codes != FIR_MAIN * level) or np.any(np.abs(level) > 3) or np.any(level % 2 == 0):
        return None
    index = (level + 3) // 2
    bits = np.zeros(2 * count, dtype=np.uint8)
    for value, (b1, b0) in enumerate(GRAY_BITS):
        bits[0::2][index == value] = b0
        bits[1::2][index == value] = b1
    return bits


def check_words_once(bench):
    """Every host word taken leaves the DAC once, in order, in its own rate,
    TX_LATENCY cycles after it was taken."""
    rate_at = {cycle: rate for cycle, rate, _ in bench.dac_words}
    dac_at = {cycle: word for cycle, _, word in bench.dac_words}
    for cycle, bits in sorted(bench.tx_taken.items()):
        shown = cycle + TX_LATENCY
        if shown not in dac_at:
            continue
        count = active_symbols(rate_at[cycle])
        bench.expect(rate_at[shown] == rate_at[cycle],
                     f"rate of the DAC word of the host word taken in cycle {cycle}",
                     RATE_NAMES[rate_at[cycle]], RATE_NAMES[rate_at[shown]])
        seen = host_bits_of_dac(dac_at[shown], count)
        bench.expect(seen is not None and np.array_equal(seen, bits[:2 * count]),
                     f"DAC word in cycle {shown} of the host word taken in cycle {cycle}",
                     "the host word", "another word")

    # no host word appears a second time on the DAC
    sent = {}
    for cycle, bits in bench.tx_taken.items():
        sent.setdefault(bits.tobytes(), []).append(cycle)
    for cycle, rate, word in bench.dac_words:
        bits = host_bits_of_dac(word, active_symbols(rate))
        if bits is None:
            continue
        taken = [t for t in sent.get(bits.tobytes(), []) if t + TX_LATENCY != cycle]
        bench.expect(not taken, f"DAC word in cycle {cycle}",
                     "no copy of an earlier host word", f"the word taken in {taken}")


# =============================================================================
# Changes under traffic
# =============================================================================
@cocotb.test()
async def test_rate_change_traffic(dut):
    """R106 to R212 and back twice in loopback under host traffic."""
    bench = await open_bench(dut, "test_rate_change_traffic", SEED, 2000)
    await bench.run(40)
    for rate in (RATE_R212, RATE_R106, RATE_R212, RATE_R106):
        change = await bench.set_rate(rate)
        bench.expect(change.old != rate, "rate before the change",
                     RATE_NAMES[1 - rate], RATE_NAMES[change.old])
        await bench.commit_loopback_set()
        await bench.run(int(bench.rng.integers(40, 90)))
    check_words_once(bench)
    bench.finish()


@cocotb.test()
async def test_rate_change_rewritten(dut):
    """CTRL.RATE written back during DRAIN and during RESTART: the rate taken
    in the first RESTART cycle is CTRL.RATE as it then stands, and a value
    written after it starts a change of its own."""
    bench = await open_bench(dut, "test_rate_change_rewritten", SEED + 1, 2000)
    await bench.run(20)

    # written back in DRAIN: a restart in the old rate
    since = len(bench.changes)
    await bench.set_ctrl(rate=RATE_R212)
    await bench.set_ctrl(rate=RATE_R106)
    change = await bench.wait_rate(RATE_R106, since)
    bench.expect(change.old == RATE_R106, "restart in the old rate", "R106",
                 RATE_NAMES[change.old])
    await bench.commit_loopback_set()
    await bench.run(40)

    # written back in RESTART: a second change follows the first
    since = len(bench.changes)
    await bench.set_ctrl(rate=RATE_R212)
    while bench.change is None or bench.cycle < bench.change.restart:
        await bench.step()
    await bench.set_ctrl(rate=RATE_R106)
    await bench.wait_rate(RATE_R106, since + 1, limit=96)
    bench.expect(len(bench.changes) == since + 2, "changes after the rewrite",
                 since + 2, len(bench.changes))
    await bench.commit_loopback_set()
    await bench.run(40)
    check_words_once(bench)
    bench.finish()


# =============================================================================
# Status and APB around a change
# =============================================================================
@cocotb.test()
async def test_rate_status_each_cycle(dut):
    """STATUS.RATE, STATUS.RATE_CHANGE and CTRL.RATE read in every cycle
    from the write to the cycle after the change, both ways."""
    bench = await open_bench(dut, "test_rate_status_each_cycle", SEED + 2, 3000,
                             loopback=False)
    regs = bench.regs
    for rate in (RATE_R212, RATE_R106, RATE_R212, RATE_R106):
        for skew in (0, 1):
            since = len(bench.changes)
            await bench.set_ctrl(rate=rate)
            reads = []
            if skew:
                await bench.step()
            for _ in range(6):
                reads.append(bench.post(regs.addr("STATUS")))
            await bench.idle_apb()
            change = await bench.wait_rate(rate, since)
            for transfer in reads:
                cycle = transfer.access_cycle
                wanted_rate = change.new if cycle >= change.restart else change.old
                changing = int(change.start <= cycle <= change.first)
                seen_rate = regs.get("STATUS", "RATE", transfer.rdata)
                seen_change = regs.get("STATUS", "RATE_CHANGE", transfer.rdata)
                bench.expect(seen_rate == wanted_rate,
                             f"STATUS.RATE in cycle {cycle} (change from {change.start}, "
                             f"RESTART {change.restart})", wanted_rate, seen_rate)
                bench.expect(seen_change == changing,
                             f"STATUS.RATE_CHANGE in cycle {cycle} (change from "
                             f"{change.start} to {change.first})", changing, seen_change)
            seen = regs.get("CTRL", "RATE", await bench.read(regs.addr("CTRL")))
            bench.expect(seen == rate, "CTRL.RATE after the change", rate, seen)
            # back to the other rate for the second skew
            if not skew:
                await bench.set_rate(1 - rate)
    bench.finish()


@cocotb.test()
async def test_rate_apb_after_change(dut):
    """A write and a read of a bank in the first cycle after a change, both
    ways, and the reset set of the new rate in the live and committed banks."""
    bench = await open_bench(dut, "test_rate_apb_after_change", SEED + 3, 2000,
                             loopback=False)
    regs = bench.regs
    dfe_addr = regs.bank("SHADOW", "DFE")
    for rate in (RATE_R212, RATE_R106):
        since = len(bench.changes)
        await bench.set_ctrl(rate=rate)
        while bench.change is None or bench.cycle < bench.change.first - 1:
            await bench.step()
        # setup in the last RESTART cycle, access in the first cycle after
        value = int(bench.rng.integers(0, 1 << 10))
        write = bench.post(dfe_addr, value)
        read = bench.post(regs.bank("LIVE", "DFE"))
        change = await bench.wait_rate(rate, since)
        await bench.wait(read)
        bench.expect(write.access_cycle == change.first + 1,
                     "access phase of the write", change.first + 1,
                     write.access_cycle)
        seen = await bench.read(dfe_addr)
        bench.expect(seen == value, "SHADOW.DFE written in the first cycle after "
                     "the change", hex(value), hex(seen))
        reset_words = bench.banks.live_at(bench.cycle).bank_words()
        for bank in ("LIVE", "COMMITTED"):
            words = await bench.read_bank(bank)
            bench.expect(words[:len(reset_words)] == list(reset_words),
                         f"{bank} bank after the change to {RATE_NAMES[rate]}",
                         "the reset set of the rate", "another set")
    bench.finish()


# =============================================================================
# Commits that meet the change
# =============================================================================
@cocotb.test()
async def test_rate_commit_each_cycle(dut):
    """A commit with its access phase in every cycle of the change and in the
    cycle after it, both ways. The commit is applied once, after the change."""
    bench = await open_bench(dut, "test_rate_commit_each_cycle", SEED + 4, 9000,
                             loopback=False)
    regs = bench.regs
    for rate in (RATE_R212, RATE_R106):
        for delay in range(2, 2 + TX_LATENCY + 3):
            await bench.reset(int(bench.rng.integers(1, 4)))
            await bench.set_fir(main=FIR_MAIN)
            if rate == RATE_R106:
                await bench.set_rate(RATE_R212)
            await bench.set_ctrl(loopback=1)
            bench.post_set(OTHER_SET)
            await bench.idle_apb()

            since = len(bench.changes)
            write = await bench.wait(bench.post(regs.addr("CTRL"),
                                                regs.put("CTRL", "RATE", rate,
                                                         bench.ctrl_word)))
            await bench.run(delay - 2)
            commit = await bench.wait(bench.post_commit())
            change = await bench.wait_rate(rate, since)
            bench.expect(commit.access_cycle == write.access_cycle + delay,
                         "access phase of the commit", write.access_cycle + delay,
                         commit.access_cycle)
            await bench.run(8)

            # applied once: a later shadow write without a commit stays there
            bench.post_set(LOOPBACK_SET)
            await bench.idle_apb()
            await bench.run(8)
            status = await bench.read(regs.addr("STATUS"))
            pending = regs.get("STATUS", "COMMIT_PEND", status)
            bench.expect(pending == 0,
                         f"STATUS.COMMIT_PEND after a commit {delay} cycles after "
                         f"the write (change {change.start} to {change.first})", 0,
                         pending)
            words = await bench.read_bank("COMMITTED")
            wanted = list(OTHER_SET.bank_words())
            bench.expect(words[:len(wanted)] == wanted,
                         f"COMMITTED after a commit {delay} cycles after the write "
                         f"(change {change.start} to {change.first})",
                         "the committed set", "another set")
    bench.finish()


# =============================================================================
# Reset in the middle of a change
# =============================================================================
@cocotb.test()
async def test_rate_reset_mid_change(dut):
    """i_rst_n in every cycle of the change, both ways: the lane is in R106
    at reset values, and the first APB access after the reset works."""
    bench = await open_bench(dut, "test_rate_reset_mid_change", SEED + 5, 9000)
    regs = bench.regs
    for rate in (RATE_R212, RATE_R106):
        for offset in range(TX_LATENCY + 2):
            if rate == RATE_R106:
                await bench.set_rate(RATE_R212)
                await bench.commit_loopback_set()
            await bench.run(int(bench.rng.integers(5, 20)))
            await bench.set_ctrl(rate=rate)
            while bench.change is None or bench.cycle < bench.change.start + offset:
                await bench.step()
            await bench.reset(int(bench.rng.integers(1, 4)))

            # access phase in the first cycle after the reset
            status = bench.post(regs.addr("STATUS"))
            ctrl = bench.post(regs.addr("CTRL"))
            await bench.wait(ctrl)
            bench.expect(status.access_cycle == 1, "access phase after the reset",
                         1, status.access_cycle)
            seen = regs.get("STATUS", "RATE", status.rdata)
            bench.expect(seen == RATE_R106, "STATUS.RATE after a reset in a change",
                         RATE_R106, seen)
            seen = regs.get("STATUS", "RATE_CHANGE", status.rdata)
            bench.expect(seen == 0, "STATUS.RATE_CHANGE after a reset", 0, seen)
            bench.expect(ctrl.rdata == 0, "CTRL after a reset in a change", 0,
                         hex(ctrl.rdata))
            await bench.set_fir(main=FIR_MAIN)
            await bench.commit_loopback_set()
            await bench.set_ctrl(loopback=1)
            await bench.run(30)
    check_words_once(bench)
    bench.finish()


# =============================================================================
# Idle half
# =============================================================================
@cocotb.test()
async def test_rate_idle_half(dut):
    """In R106 the upper half of the inputs has no effect and the upper half
    of the outputs is zero, with the idle half of the ADC and host words at
    random, at the rails and at zero, before and after a change."""
    bench = await open_bench(dut, "test_rate_idle_half", SEED + 6, 2000)
    drawn = (list(bench.idle.adc), list(bench.idle.tx))
    half = PORT_SYM // 2
    rails = int.from_bytes(bytes([0x7F, 0x80] * (half // 2)), "little") << (8 * half)
    ones = ((1 << PORT_SYM) - 1) << PORT_SYM
    for adc, tx in ((rails, ones), (0, 0), drawn):
        if isinstance(adc, list):
            bench.idle.adc, bench.idle.tx = adc, tx
        else:
            bench.idle.adc = [adc] * len(drawn[0])
            bench.idle.tx = [tx] * len(drawn[1])
        await bench.run(60)
        await bench.set_rate(RATE_R212)
        await bench.commit_loopback_set()
        await bench.run(30)
        await bench.set_rate(RATE_R106)
        await bench.commit_loopback_set()
        await bench.run(60)
    check_words_once(bench)
    bench.finish()
