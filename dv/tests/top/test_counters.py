# =============================================================================
# test_counters.py : 32-bit counters saturate at 2^32 - 1
# =============================================================================

import cocotb
from cocotb.handle import Deposit

from nt_ref import SRC_PRBS31
from nt_tb_mon import HOST_DELAY, MonBench, force_handle

SEED = 1321
TOP = 2 ** 32 - 1


async def preload(bench, role, value, index=None):
    """Deposit a start value into a counter between two cycles."""
    handle = force_handle(bench, role)
    if index is not None:
        handle = handle[index]
    handle.value = Deposit(value)
    await bench.step()


async def read(bench, name, *index):
    return await bench.read(bench.regs.addr(name, *index))


@cocotb.test()
async def test_checker_counts_saturate(dut):
    """CHK_ERR_BITS and CHK_ERR_WORDS stop at 2^32 - 1."""
    bench = MonBench(dut, "test_checker_counts_saturate", SEED, 600)
    bench.adc_source = bench.loop_word
    await bench.start()
    await bench.write(bench.regs.addr("CHK_CTRL"), 15)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1)
    await bench.run(30)
    await preload(bench, "chk_err_bits", TOP - 5)
    await preload(bench, "chk_err_words", TOP - 2)
    start = bench.cycle + 2
    for offset in range(4):
        bench.plants[start + offset] = [(10 + k, 1) for k in range(4)]
    await bench.run(HOST_DELAY + 12)
    seen = (await read(bench, "CHK_ERR_BITS"), await read(bench, "CHK_ERR_WORDS"))
    bench.expect(seen == (TOP, TOP), "checker counts after 4 erroneous words",
                 (TOP, TOP), seen)


@cocotb.test()
async def test_rail_count_saturates(dut):
    """ADC_SAT_CNT stops at 2^32 - 1."""
    bench = MonBench(dut, "test_rail_count_saturates", SEED + 1, 300)
    await bench.start()
    rails = set(range(20, 24))

    def words(cycle):
        samples = bench.random_adc(-100, 100)
        if cycle in rails:
            samples[:40] = -128
        return samples
    bench.adc_source = words
    await bench.run(10)
    await preload(bench, "adc_sat_cnt", TOP - 50)
    await bench.run(30)
    seen = await read(bench, "ADC_SAT_CNT")
    bench.expect(seen == TOP, "ADC_SAT_CNT after 160 rail samples", TOP, seen)


@cocotb.test()
async def test_underrun_count_saturates(dut):
    """TX_UNDERRUN_CNT stops at 2^32 - 1."""
    bench = MonBench(dut, "test_underrun_count_saturates", SEED + 2, 300)
    await bench.start()
    await bench.run(10)
    await preload(bench, "tx_underrun_cnt", TOP - 1)
    for _ in range(3):
        await bench.step(offer=False)
    await bench.run(4)
    seen = await read(bench, "TX_UNDERRUN_CNT")
    bench.expect(seen == TOP, "TX_UNDERRUN_CNT after 3 missing words", TOP,
                 seen)


@cocotb.test()
async def test_burst_count_saturates(dut):
    """BURST[2] stops at 2^32 - 1."""
    bench = MonBench(dut, "test_burst_count_saturates", SEED + 3, 600)
    bench.adc_source = bench.loop_word
    await bench.start()
    await bench.write(bench.regs.addr("CHK_CTRL"), 15)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1)
    await bench.run(30)
    await preload(bench, "burst", TOP - 1, 2)
    start = bench.cycle + 2
    for offset in range(3):
        bench.plants[start + offset] = [(50, 1), (51, 1), (52, 1)]
    await bench.run(HOST_DELAY + 10)
    seen = await read(bench, "BURST", 2)
    bench.expect(seen == TOP, "BURST[2] after 3 bursts of 3", TOP, seen)
