# =============================================================================
# test_irq.py : every interrupt source, masks, W1C and o_irq
# =============================================================================

import cocotb

from nt_tb_mon import (IRQ_DELAY, IrqBench, first_irq, int_status, quiesce,
                       sc_adc_sat, scenario_run, write_at)

SEED = 1261


# =============================================================================
# One source
# =============================================================================
async def check_clear(bench, mask, what):
    """W1C of the bit: o_irq low from two cycles after the access."""
    access = bench.cycle + 3
    await write_at(bench, access, bench.regs.addr("INT_STATUS"), mask)
    await bench.run(3)
    seen = [bench.irq_log[access + k] for k in range(3)]
    bench.expect(seen == [1, 1, 0], f"{what}: o_irq in cycles a to a + 2 "
                 f"after a W1C in cycle a={access}", [1, 1, 0], seen)
    status = await int_status(bench)
    bench.expect(status & mask == 0, f"{what}: bit after the W1C", 0,
                 f"0x{status:08x}")


async def masked_meeting(bench, seed, name, mask, set_cycle):
    """Masked run with a W1C in the cycle of the set: the bit stays."""
    regs = bench.regs
    timed = {set_cycle - 1: (regs.addr("INT_STATUS"), mask, 0xF),
             set_cycle + 1: (regs.addr("INT_STATUS"), None, 0xF)}
    await scenario_run(bench, seed, name, 0, timed)
    clear, read = bench.timed_done[-2:]
    bench.expect(clear.access_cycle == set_cycle and read.setup_cycle
                 == set_cycle + 1, f"{name}: W1C and read cycles",
                 (set_cycle, set_cycle + 1),
                 (clear.access_cycle, read.setup_cycle))
    if not read.rdata & mask:
        # the same run without the W1C tells a lost set from a moved event
        alone = []
        for setups in ((set_cycle, set_cycle + 2), (set_cycle + 1,)):
            timed = {setup: (regs.addr("INT_STATUS"), None, 0xF)
                     for setup in setups}
            await scenario_run(bench, seed, name, 0, timed)
            alone += [(t.setup_cycle, f"0x{t.rdata:03x}")
                      for t in bench.timed_done]
        bench.fail(f"{name}: bit after a W1C in the cycle of its set (cycle "
                   f"{set_cycle}); the same run without the W1C reads "
                   f"{sorted(alone)} by setup cycle", "set",
                   f"0x{read.rdata:08x}")


async def irq_source(dut, name, seed):
    bench = IrqBench(dut, f"test_irq_{name.lower()}", seed, 9000)
    await bench.start()
    regs = bench.regs
    mask = regs.const(f"INT_{name}_MASK")

    # set and o_irq, with only this source enabled
    spec = await scenario_run(bench, seed, name, mask)
    rise = first_irq(bench)
    bench.expect(rise is not None, f"{name}: o_irq after the event", "high",
                 "never high")
    set_cycle = rise - IRQ_DELAY
    reads = [(t.setup_cycle, f"0x{t.rdata:03x}") for t in bench.timed_done]
    if spec is not None and set_cycle != spec:
        # kept to the end, so the W1C meeting still runs at the seen cycle
        bench.note(False, f"{name}: cycle of the set, from the rise of o_irq "
                   f"in {rise} (INT_STATUS reads by setup cycle {reads})",
                   spec, set_cycle)
    status = await int_status(bench)
    bench.expect(status & mask, f"{name}: INT_STATUS after the event", "set",
                 f"0x{status:08x}")
    await quiesce(bench)
    await check_clear(bench, mask, name)
    dut._log.info(f"{name}: set at the end of cycle {set_cycle}"
                  f" (specification: {spec})")
    if name == "COMMIT_DONE":
        # A W1C cannot meet this set: the commit write holds the APB port in
        # the cycle that the W1C setup phase would need. The meeting is in
        # test_meetings, with a commit held behind a restore.
        await scenario_run(bench, seed, name, 0)
        status = await int_status(bench)
        bench.expect(status & mask, f"{name}: INT_STATUS while masked", "set",
                     f"0x{status:08x}")
    else:
        await masked_meeting(bench, seed, name, mask, set_cycle)
    bench.expect(first_irq(bench) is None, f"{name}: o_irq while masked",
                 "low", f"high in cycle {first_irq(bench)}")
    await quiesce(bench)

    # enabling a set bit raises o_irq two cycles after the write
    access = bench.cycle + 3
    await write_at(bench, access, regs.addr("INT_ENABLE"), mask)
    await bench.run(3)
    seen = [bench.irq_log[access + k] for k in range(3)]
    bench.expect(seen == [0, 0, 1], f"{name}: o_irq after INT_ENABLE in a="
                 f"{access}", [0, 0, 1], seen)
    await check_clear(bench, mask, name)
    bench.finish()


@cocotb.test()
async def test_irq_commit_done(dut):
    """COMMIT_DONE set, cleared and masked."""
    await irq_source(dut, "COMMIT_DONE", SEED)


@cocotb.test()
async def test_irq_los(dut):
    """LOS set by signal detect falling, W1C in the cycle of the set."""
    await irq_source(dut, "LOS", SEED + 1)


@cocotb.test()
async def test_irq_lol(dut):
    """LOL set by a bad lock window, W1C in the cycle of the set."""
    await irq_source(dut, "LOL", SEED + 2)


@cocotb.test()
async def test_irq_diverge(dut):
    """DIVERGE set by the MSE limit, W1C in the cycle of the set."""
    await irq_source(dut, "DIVERGE", SEED + 3)


@cocotb.test()
async def test_irq_rollback(dut):
    """ROLLBACK set by a restore, W1C in the cycle of the set."""
    await irq_source(dut, "ROLLBACK", SEED + 4)


@cocotb.test()
async def test_irq_fallback(dut):
    """FALLBACK set by a fallback, W1C in the cycle of the set."""
    await irq_source(dut, "FALLBACK", SEED + 5)


@cocotb.test()
async def test_irq_timeout(dut):
    """TIMEOUT set by the signal detect timeout, W1C in the cycle of the set."""
    await irq_source(dut, "TIMEOUT", SEED + 6)


@cocotb.test()
async def test_irq_tx_underrun(dut):
    """TX_UNDERRUN set by a missing host word, W1C in the cycle of the set."""
    await irq_source(dut, "TX_UNDERRUN", SEED + 7)


@cocotb.test()
async def test_irq_chk_lol(dut):
    """CHK_LOL set by an erroneous word, W1C in the cycle of the set."""
    await irq_source(dut, "CHK_LOL", SEED + 8)


@cocotb.test()
async def test_irq_link_up(dut):
    """LINK_UP set in the first TRACK cycle, W1C in the cycle of the set."""
    await irq_source(dut, "LINK_UP", SEED + 9)


@cocotb.test()
async def test_irq_adc_sat(dut):
    """ADC_SAT set by a rail sample, W1C in the cycle of the set."""
    await irq_source(dut, "ADC_SAT", SEED + 10)


# =============================================================================
# Two sources: o_irq falls after the last clear
# =============================================================================
@cocotb.test()
async def test_irq_last_clear(dut):
    """Two bits set: o_irq stays after the first W1C, falls after the last."""
    bench = IrqBench(dut, "test_irq_last_clear", SEED + 11, 3000)
    await bench.start()
    regs = bench.regs
    underrun = regs.const("INT_TX_UNDERRUN_MASK")
    sat = regs.const("INT_ADC_SAT_MASK")
    await scenario_run(bench, SEED + 11, "TX_UNDERRUN", underrun | sat)
    await sc_adc_sat(bench)
    await quiesce(bench)
    status = await int_status(bench)
    bench.expect(status & (underrun | sat) == underrun | sat, "both bits",
                 "set", f"0x{status:08x}")

    # a write of zeros and of the other bits clears nothing
    await bench.write(regs.addr("INT_STATUS"), 0)
    await bench.write(regs.addr("INT_STATUS"), ~(underrun | sat) & 0x7FF)
    status = await int_status(bench)
    bench.expect(status & (underrun | sat) == underrun | sat,
                 "both bits after writes of other bits", "set",
                 f"0x{status:08x}")

    access = bench.cycle + 3
    await write_at(bench, access, regs.addr("INT_STATUS"), underrun)
    await bench.run(4)
    seen = [bench.irq_log[access + k] for k in range(4)]
    bench.expect(seen == [1] * 4, "o_irq after the first W1C", [1] * 4, seen)
    await check_clear(bench, sat, "ADC_SAT after TX_UNDERRUN")

    # a set bit with its enable cleared drops o_irq as well
    await bench.step(offer=False)
    await bench.run(4)
    access = bench.cycle + 3
    await write_at(bench, access, regs.addr("INT_ENABLE"), sat)
    await bench.run(3)
    seen = [bench.irq_log[access + k] for k in range(3)]
    bench.expect(seen == [1, 1, 0], "o_irq after the enable of the set bit "
                 "is cleared", [1, 1, 0], seen)
    bench.finish()
