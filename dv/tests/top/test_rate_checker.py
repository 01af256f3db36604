# =============================================================================
# test_rate_checker.py : checker lock through rate changes
# =============================================================================

import cocotb

from nt_ref import SRC_PRBS31
from nt_tb import RATE_NAMES, RATE_R106, RATE_R212, Bench

SEED = 3407
LOCK_POLLS = 40
CHANGE_CYCLES = 12


async def locked_checker(dut, name, limit):
    """Loopback lane with PRBS-31 sent and checked, checker locked."""
    bench = Bench(dut, name, SEED, 800)
    regs = bench.regs
    await bench.start()
    await bench.set_fir(main=21)
    await bench.commit_loopback_set()
    await bench.write(regs.addr("CHK_CTRL"), limit)
    await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS31, chk_pat=1, chk_en=1)
    await wait_lock(bench)
    return bench


async def wait_lock(bench):
    regs = bench.regs
    for _ in range(LOCK_POLLS):
        status = await bench.read(regs.addr("STATUS"))
        if regs.get("STATUS", "CHK_LOCK", status):
            return
    bench.fail("STATUS.CHK_LOCK", f"set within {LOCK_POLLS} reads", 0)


async def change_without_lol(bench, rate):
    """A change to rate with CHK_LOL enabled: no bit and no interrupt."""
    regs = bench.regs
    chk_lol = regs.mask("INT_STATUS", "CHK_LOL")
    await bench.write(regs.addr("INT_ENABLE"), chk_lol)
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    await bench.set_ctrl(rate=rate)
    for _ in range(CHANGE_CYCLES):
        await bench.step()
        irq = bench.port("o_irq")
        bench.expect(irq == 0, f"o_irq through the change to {RATE_NAMES[rate]}", 0, irq)
    status = await bench.read(regs.addr("INT_STATUS"))
    bench.expect(status & chk_lol == 0,
                 f"INT_STATUS.CHK_LOL after the change to {RATE_NAMES[rate]}",
                 0, hex(status & chk_lol))
    lock = regs.get("STATUS", "CHK_LOCK", await bench.read(regs.addr("STATUS")))
    bench.expect(lock == 0, f"STATUS.CHK_LOCK after the change to {RATE_NAMES[rate]}",
                 0, lock)
    bits = await bench.read(regs.addr("CHK_ERR_BITS"))
    bench.expect(bits == 0, "CHK_ERR_BITS after the change", 0, bits)
    await bench.write(regs.addr("INT_ENABLE"), 0)


@cocotb.test()
async def test_rate_checker_no_lol(dut):
    """A checker locked with CHK_CTRL.LIMIT 0 and 15 through changes both
    ways. The decoder holds a word of the old rate in the lane reset cycle,
    but o_rx_valid is low there, so the checker sees no word: the lane reset
    clears the lock with no INT_STATUS.CHK_LOL and no interrupt."""
    for limit in (0, 15):
        bench = await locked_checker(dut, f"test_rate_checker_no_lol limit {limit}", limit)
        await change_without_lol(bench, RATE_R212)
        await bench.commit_loopback_set()
        await wait_lock(bench)
        await change_without_lol(bench, RATE_R106)
        bench.finish()
