# =============================================================================
# test_apb.py : register map over APB4
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import RESET_SET, CoefSet
from nt_regmap import register_table
from nt_tb import N_SYM, MAPPED, Bench, merge

SEED = 701

TABLE = register_table()
TABLE_BY_NAME = {register.name: register for register in TABLE}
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


# =============================================================================
# Second DFE tap
# =============================================================================
DFE_FIELDS = {"H1": (0, 0x000003FF), "H2": (16, 0x03FF0000)}
FREEZE_H2 = 1 << 28
TAP_EDGES = ((-512, 511), (511, -512), (-1, 1), (0, -512), (5, 511))


def dfe_word(h1, h2):
    return (h1 & 0x3FF) | ((h2 & 0x3FF) << 16)


@cocotb.test()
async def test_apb_bank_dfe(dut):
    """Bank register DFE with H1 and H2 in every bank, ADAPT_FREEZE.H2."""
    bench = await open_bench(dut, "test_apb_bank_dfe", SEED + 7, 2400)
    regs = bench.regs

    # header fields against the bank layout and the freeze register
    for name, (shift, mask) in DFE_FIELDS.items():
        seen = regs.field("BANK_DFE", name)
        bench.expect(seen == (shift, mask), f"BANK_DFE.{name} (shift, mask) "
                     "in the register header", (shift, hex(mask)),
                     (seen[0], hex(seen[1])))
    bench.expect(regs.addr("BANK_DFE") == 0x60, "BANK_DFE offset", "0x60",
                 hex(regs.addr("BANK_DFE")))
    bench.expect(regs.mask("ADAPT_FREEZE", "H2") == FREEZE_H2,
                 "ADAPT_FREEZE.H2 mask", hex(FREEZE_H2),
                 hex(regs.mask("ADAPT_FREEZE", "H2")))

    # reset value in the four banks: h1 of the reset set, h2 = 0
    reset = dfe_word(RESET_SET.h1, RESET_SET.h2)
    for bank in ("SHADOW", "LIVE", "COMMITTED", "LASTGOOD"):
        seen = await bench.read(regs.bank(bank, "DFE"))
        bench.expect(seen == reset, f"{bank}.DFE after reset", hex(reset),
                     hex(seen))

    # every strobe pattern on SHADOW.DFE
    addr = regs.bank("SHADOW", "DFE")
    value = reset
    for strobe in range(16):
        data = int(bench.rng.integers(0, 1 << 32))
        await bench.write(addr, data, strobe)
        value = merge(value, data, strobe, 0x03FF03FF)
        seen = await bench.read(addr)
        bench.expect(seen == value, f"SHADOW.DFE after 0x{data:08x} with PSTRB "
                     f"0b{strobe:04b}", hex(value), hex(seen))

    # h1 and h2 at their limits, committed and read from every bank
    for h1, h2 in TAP_EDGES:
        coef = replace(RESET_SET, h1=h1, h2=h2)
        first = await bench.commit(coef)
        await bench.run(max(0, first - bench.cycle))
        wanted = dfe_word(h1, h2)
        for bank in ("SHADOW", "LIVE", "COMMITTED", "LASTGOOD"):
            seen = await bench.read(regs.bank(bank, "DFE"))
            bench.expect(seen == wanted, f"{bank}.DFE after a commit of h1 {h1}, "
                         f"h2 {h2}", hex(wanted), hex(seen))

    # a whole random set with h2 in every bank
    coef = replace(CoefSet.random(bench.rng, tap_scale=12),
                   h2=int(bench.rng.integers(-512, 512)))
    await bench.commit(coef)
    await bench.run(4)
    for bank in ("SHADOW", "LIVE", "COMMITTED", "LASTGOOD"):
        words = await bench.read_bank(bank)
        seen = CoefSet.from_bank_words(words)
        bench.expect(words == coef.bank_words(), f"{bank} bank after a commit of "
                     f"a random set with h2 {coef.h2}", coef, seen)

    # ADAPT_FREEZE.H2 alone, with the other bits and through byte lane 3
    freeze = regs.addr("ADAPT_FREEZE")
    mask = TABLE_BY_NAME["ADAPT_FREEZE"].mask
    for data, strobe, wanted in ((FREEZE_H2, 0xF, FREEZE_H2),
                                 (0xFFFFFFFF, 0xF, mask),
                                 (0, 0x7, mask & ~0x00FFFFFF),
                                 (0, 0x8, 0),
                                 (0xFFFFFFFF, 0x8, mask & 0xFF000000),
                                 (FREEZE_H2 | 0x01000000, 0x8,
                                  FREEZE_H2 | 0x01000000)):
        await bench.write(freeze, data, strobe)
        seen = await bench.read(freeze)
        bench.expect(seen == wanted, f"ADAPT_FREEZE after 0x{data:08x} with "
                     f"PSTRB 0b{strobe:04b}", hex(wanted), hex(seen))
    bench.expect(mask & FREEZE_H2, "ADAPT_FREEZE field mask holds H2",
                 hex(FREEZE_H2), hex(mask))
    bench.finish()
