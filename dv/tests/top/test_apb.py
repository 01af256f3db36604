# =============================================================================
# test_apb.py : register map over APB4
# =============================================================================

import cocotb
import numpy as np

from nt_ref import N_SYM
from nt_regmap import register_table
from nt_tb import MAPPED, Bench

SEED = 701

TABLE = register_table()
UNMAPPED = (0x02C, 0x074, 0x078, 0x07C, 0x09C, 0x0A0, 0x0FC, 0x300, 0x3FC,
            0x500, 0x5FC, 0x700 + 16 * 4, 0x7FC, 0x800, 0xFFC)

# Registers whose content moves on its own once traffic runs
SELF_UPDATING = ("MSE", "SNR", "STATUS", "CDR_STATUS", "CDR_INTEG",
                 "SEQ_STATUS", "CHK_STATUS")


def quiet_adc(cycle):
    """No rail samples, so INT_STATUS.ADC_SAT stays clear."""
    return np.full(N_SYM, 24)


async def open_bench(dut, name, seed, max_cycles):
    bench = Bench.deferring(dut, name, seed, max_cycles)
    bench.adc_source = quiet_adc
    await bench.start()
    return bench


@cocotb.test()
async def test_apb_reset_values(dut):
    """Every register with a stated reset value reads it after reset."""
    bench = await open_bench(dut, "test_apb_reset_values", SEED, 1200)
    transfers = [(register, bench.post(register.addr))
                 for register in TABLE if register.reset is not None]
    transfers.append((None, bench.post(bench.regs.addr("INT_STATUS"))))
    await bench.idle_apb()
    for register, transfer in transfers:
        if register is None:
            bench.expect(transfer.rdata == 0, "INT_STATUS after reset", 0,
                         hex(transfer.rdata))
            continue
        bench.expect(transfer.rdata == register.reset,
                     f"reset value of {register.name} (0x{register.addr:03x})",
                     hex(register.reset), hex(transfer.rdata))
    bench.finish()


@cocotb.test()
async def test_apb_rw_readback(dut):
    """Random data to every RW register reads back masked to its fields."""
    bench = await open_bench(dut, "test_apb_rw_readback", SEED + 1, 1600)

    # random CTRL values start the loops and the sequencer
    bench.check_loops = False
    bench.check_rx = False
    for register in TABLE:
        if register.access != "RW":
            continue
        for data in (int(bench.rng.integers(0, 1 << 32)), 0xFFFFFFFF, 0):
            await bench.write(register.addr, data)
            seen = await bench.read(register.addr)
            bench.expect(seen == data & register.mask,
                         f"read-back of {register.name} after 0x{data:08x}",
                         hex(data & register.mask), hex(seen))
        await bench.write(register.addr, register.reset)
    bench.finish()


@cocotb.test()
async def test_apb_read_only(dut):
    """Writes to RO registers give PSLVERR and change nothing."""
    bench = await open_bench(dut, "test_apb_read_only", SEED + 2, 1600)
    for register in TABLE:
        if register.access != "RO":
            continue
        if "[" in register.name and bench.rng.random() > 0.25:
            continue
        before = await bench.read(register.addr)
        await bench.write(register.addr, int(bench.rng.integers(0, 1 << 32)))
        after = await bench.read(register.addr)
        if register.name in SELF_UPDATING:
            continue
        bench.expect(after == before, f"{register.name} after a RO write",
                     hex(before), hex(after))

    # CMD is write-only and reads as zero
    seen = await bench.read(bench.regs.addr("CMD"))
    bench.expect(seen == 0, "CMD read", 0, seen)
    bench.finish()


@cocotb.test()
async def test_apb_unmapped_unaligned(dut):
    """Unmapped and unaligned accesses give PSLVERR and have no effect."""
    bench = await open_bench(dut, "test_apb_unmapped_unaligned", SEED + 3, 900)
    regs = bench.regs
    addresses = list(UNMAPPED)
    while len(addresses) < 40:
        addr = int(bench.rng.integers(0, 1 << 10)) * 4
        if addr not in MAPPED:
            addresses.append(addr)
    for addr in addresses:
        await bench.read(addr)
        await bench.write(addr, 0xFFFFFFFF)
    for register in TABLE:
        if register.access == "RW" and "[" not in register.name:
            seen = await bench.read(register.addr)
            bench.expect(seen == register.reset, f"{register.name} after "
                         "writes to unmapped addresses", hex(register.reset),
                         hex(seen))

    fir = regs.addr("TX_FIR")
    h1 = regs.bank("SHADOW", "DFE")
    for base in (fir, h1, regs.addr("INT_ENABLE")):
        before = await bench.read(base)
        for offset in (1, 2, 3):
            await bench.read(base + offset)
            await bench.write(base + offset, 0x15A5A5A5)
        after = await bench.read(base)
        bench.expect(after == before, f"0x{base:03x} after unaligned writes",
                     hex(before), hex(after))

    # a rejected commit does not commit
    await bench.write(regs.addr("CMD") + 1, 0xFFFFFFFF)
    await bench.run(4)
    status = await bench.read(regs.addr("INT_STATUS"))
    bench.expect(status & regs.mask("INT_STATUS", "COMMIT_DONE") == 0,
                 "COMMIT_DONE after an unaligned CMD write", 0, hex(status))
    bench.finish()


@cocotb.test()
async def test_apb_strobes(dut):
    """Every PSTRB pattern writes exactly its byte lanes."""
    bench = await open_bench(dut, "test_apb_strobes", SEED + 4, 900)
    regs = bench.regs
    for name, addr in (("TX_FIR", regs.addr("TX_FIR")),
                       ("PROF_TIMEOUT0", regs.addr("PROF_TIMEOUT", 0)),
                       ("SHADOW.CFG", regs.bank("SHADOW", "CFG")),
                       ("SHADOW.FFE_TAP[5]", regs.bank("SHADOW", "FFE_TAP", 5))):
        mask = next(register.mask for register in TABLE
                    if register.addr == addr)
        value = await bench.read(addr)
        for strobe in range(16):
            data = int(bench.rng.integers(0, 1 << 32))
            await bench.write(addr, data, strobe)
            lanes = sum(0xFF << (8 * lane) for lane in range(4)
                        if strobe >> lane & 1)
            value = ((value & ~lanes) | (data & lanes)) & mask
            seen = await bench.read(addr)
            bench.expect(seen == value, f"{name} after 0x{data:08x} with "
                         f"PSTRB 0b{strobe:04b}", hex(value), hex(seen))
    bench.finish()


@cocotb.test()
async def test_apb_int_status(dut):
    """Sticky events, counters, write-one-to-clear and CMD.CLR_CNT."""
    bench = await open_bench(dut, "test_apb_int_status", SEED + 5, 900)
    regs = bench.regs
    int_status = regs.addr("INT_STATUS")
    underrun = regs.mask("INT_STATUS", "TX_UNDERRUN")
    saturated = regs.mask("INT_STATUS", "ADC_SAT")

    # three missing host words
    await bench.run(2)
    for _ in range(3):
        await bench.step(offer=False)
    await bench.run(8)
    count = await bench.read(regs.addr("TX_UNDERRUN_CNT"))
    wanted = bench.lane.tx.underruns
    bench.expect(count == wanted == 3, "TX_UNDERRUN_CNT after three gaps",
                 wanted, count)

    # one word with five rail samples
    word = np.full(N_SYM, 24)
    word[[0, 7, 31, 100, 159]] = [127, -128, 127, -128, 127]
    await bench.step(adc=word)
    await bench.run(8)
    count = await bench.read(regs.addr("ADC_SAT_CNT"))
    wanted = bench.lane.adc_saturated
    bench.expect(count == wanted == 5, "ADC_SAT_CNT after five rail samples",
                 wanted, count)
    status = await bench.read(int_status)
    bench.expect(status == underrun | saturated, "INT_STATUS after the events",
                 hex(underrun | saturated), hex(status))

    # writing zeros clears nothing, a one clears its bit only
    await bench.write(int_status, 0)
    status = await bench.read(int_status)
    bench.expect(status == underrun | saturated, "INT_STATUS after writing 0",
                 hex(underrun | saturated), hex(status))
    await bench.write(int_status, underrun)
    status = await bench.read(int_status)
    bench.expect(status == saturated, "INT_STATUS after clearing TX_UNDERRUN",
                 hex(saturated), hex(status))

    # a clear while the event repeats every cycle leaves the bit set
    gap = bench.post(int_status, underrun)
    while not gap.done:
        await bench.step(offer=False)
    await bench.step(offer=False)
    await bench.run(4)
    status = await bench.read(int_status)
    bench.expect(status & underrun, "TX_UNDERRUN after a clear during gaps",
                 hex(underrun), hex(status))

    await bench.write(int_status, 0xFFFFFFFF)
    await bench.run(2)
    status = await bench.read(int_status)
    bench.expect(status == 0, "INT_STATUS after clearing all", 0, hex(status))

    await bench.write(regs.addr("CMD"), regs.const("CMD_CLR_CNT_MASK"))
    await bench.run(2)
    for name in ("TX_UNDERRUN_CNT", "ADC_SAT_CNT"):
        count = await bench.read(regs.addr(name))
        bench.expect(count == 0, f"{name} after CMD.CLR_CNT", 0, count)
    bench.finish()


@cocotb.test()
async def test_apb_commit_done_and_irq(dut):
    """COMMIT_DONE from cycle t + 2, o_irq one cycle later, W1C drops it."""
    bench = await open_bench(dut, "test_apb_commit_done_and_irq", SEED + 6,
                             600)
    regs = bench.regs
    int_status = regs.addr("INT_STATUS")
    done = regs.mask("INT_STATUS", "COMMIT_DONE")

    # a read whose setup phase is in t + 1 still sees the bit clear
    commit = bench.post_commit()
    early = bench.post(int_status)
    await bench.wait(early)
    t = commit.access_cycle
    bench.expect(early.setup_cycle == t + 1, "setup of the early read",
                 t + 1, early.setup_cycle)
    bench.expect(early.rdata & done == 0, f"COMMIT_DONE read with setup in "
                 f"t + 1 (commit access t = {t})", 0, hex(early.rdata))

    # a read whose setup phase is in t + 2 sees it set
    await bench.write(int_status, done)
    commit = await bench.wait(bench.post_commit())
    t = commit.access_cycle
    await bench.step()
    late = await bench.wait(bench.post(int_status))
    bench.expect(late.setup_cycle == t + 2, "setup of the late read", t + 2,
                 late.setup_cycle)
    bench.expect(late.rdata & done == done, f"COMMIT_DONE read with setup in "
                 f"t + 2 (commit access t = {t})", hex(done), hex(late.rdata))

    # enable with the bit already set: o_irq from two cycles after access
    enable = await bench.write(regs.addr("INT_ENABLE"), done)
    await bench.run(4)
    irq = [entry.irq for entry in bench.log
           if enable.access_cycle <= entry.cycle <= enable.access_cycle + 4]
    bench.expect(irq == [0, 0, 1, 1, 1], f"o_irq from INT_ENABLE access "
                 f"{enable.access_cycle}", [0, 0, 1, 1, 1], irq)

    # W1C at access u: status clear from u + 1, o_irq low from u + 2
    clear = await bench.write(int_status, done)
    await bench.run(4)
    irq = [entry.irq for entry in bench.log
           if clear.access_cycle <= entry.cycle <= clear.access_cycle + 3]
    bench.expect(irq == [1, 1, 0, 0], f"o_irq from W1C access "
                 f"{clear.access_cycle}", [1, 1, 0, 0], irq)

    # commit at access t: status from t + 2, o_irq from t + 3
    commit = await bench.wait(bench.post_commit())
    await bench.run(6)
    irq = [entry.irq for entry in bench.log
           if commit.access_cycle <= entry.cycle <= commit.access_cycle + 5]
    bench.expect(irq == [0, 0, 0, 1, 1, 1], f"o_irq from commit access "
                 f"{commit.access_cycle}", [0, 0, 0, 1, 1, 1], irq)
    bench.finish()
