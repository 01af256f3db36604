# =============================================================================
# test_counters.py : 32-bit counters saturate at 2^32 - 1
# =============================================================================

import cocotb
from cocotb.handle import Deposit
from cocotb.triggers import FallingEdge

from nt_ref import SRC_PRBS31
from nt_tb_mon import HOST_DELAY, MonBench, force_handle

SEED = 1321
TOP = 2 ** 32 - 1


async def preload(bench, role, value, index=None):
    """Deposit a start value into a counter between two cycles.

    index selects one 32-bit counter of a packed array of counters.
    """
    handle = force_handle(bench, role)
    cycle = bench.cycle + 1

    async def deposit():
        # written with the inputs at the falling edge that opens the cycle
        while True:
            await FallingEdge(bench.dut.i_clk)
            if bench.cycle == cycle:
                word = value
                if index is not None:
                    word = handle.value.to_unsigned() & ~(TOP << 32 * index)
                    word |= value << 32 * index
                handle.value = Deposit(word)
                return
    cocotb.start_soon(deposit())
    await bench.step()


async def read(bench, name, *index):
    return await bench.read(bench.regs.addr(name, *index))


async def checker_bench(dut, name, seed):
    bench = MonBench(dut, name, seed, 800)
    bench.adc_source = bench.loop_word
    await bench.start()
    await bench.commit_loopback_set()
    await bench.write(bench.regs.addr("CHK_CTRL"), 15)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1)
    await bench.run(30)
    return bench


def plant_words(bench, words, symbols):
    """Words with single-bit symbol errors: a level step of one is one bit."""
    start = bench.cycle + 2
    for offset in range(words):
        bench.plants[start + offset] = [(10 + 3 * k, 1) for k in range(symbols)]


@cocotb.test()
async def test_checker_counts_saturate(dut):
    """CHK_ERR_BITS and CHK_ERR_WORDS count on from a preload, stop at the top."""
    bench = await checker_bench(dut, "test_checker_counts_saturate", SEED)
    await preload(bench, "chk_err_bits", TOP - 12)
    await preload(bench, "chk_err_words", TOP - 2)
    plant_words(bench, 1, 2)
    await bench.run(HOST_DELAY + 8)
    seen = (await read(bench, "CHK_ERR_BITS"), await read(bench, "CHK_ERR_WORDS"))
    bench.expect(seen == (TOP - 10, TOP - 1), "checker counts after one word "
                 "with 2 bit errors", (TOP - 10, TOP - 1), seen)
    plant_words(bench, 3, 4)
    await bench.run(HOST_DELAY + 10)
    seen = (await read(bench, "CHK_ERR_BITS"), await read(bench, "CHK_ERR_WORDS"))
    bench.expect(seen == (TOP, TOP), "checker counts after 3 more words with "
                 "4 bit errors each", (TOP, TOP), seen)


@cocotb.test()
async def test_rail_count_saturates(dut):
    """ADC_SAT_CNT counts on from a preload and stops at the top."""
    bench = MonBench(dut, "test_rail_count_saturates", SEED + 1, 300)
    await bench.start()
    rails = {}

    def words(cycle):
        samples = bench.random_adc(-100, 100)
        samples[:rails.get(cycle, 0)] = -128
        return samples
    bench.adc_source = words
    await bench.run(10)
    await preload(bench, "adc_sat_cnt", TOP - 50)
    rails[bench.cycle + 2] = 40
    await bench.run(8)
    seen = await read(bench, "ADC_SAT_CNT")
    bench.expect(seen == TOP - 10, "ADC_SAT_CNT after 40 rail samples",
                 TOP - 10, seen)
    rails[bench.cycle + 2] = 40
    await bench.run(8)
    seen = await read(bench, "ADC_SAT_CNT")
    bench.expect(seen == TOP, "ADC_SAT_CNT after 40 more", TOP, seen)


@cocotb.test()
async def test_underrun_count_saturates(dut):
    """TX_UNDERRUN_CNT counts on from a preload and stops at the top."""
    bench = MonBench(dut, "test_underrun_count_saturates", SEED + 2, 300)
    await bench.start()
    await bench.run(10)
    await preload(bench, "tx_underrun_cnt", TOP - 2)
    await bench.step(offer=False)
    await bench.run(4)
    seen = await read(bench, "TX_UNDERRUN_CNT")
    bench.expect(seen == TOP - 1, "TX_UNDERRUN_CNT after 1 missing word",
                 TOP - 1, seen)
    for _ in range(3):
        await bench.step(offer=False)
    await bench.run(4)
    seen = await read(bench, "TX_UNDERRUN_CNT")
    bench.expect(seen == TOP, "TX_UNDERRUN_CNT after 3 more", TOP, seen)


@cocotb.test()
async def test_burst_count_saturates(dut):
    """BURST[2] counts on from a preload and stops at the top."""
    bench = await checker_bench(dut, "test_burst_count_saturates", SEED + 3)
    await preload(bench, "burst", TOP - 1, 2)
    start = bench.cycle + 2
    bench.plants[start] = [(50, 1), (51, 1), (52, 1)]
    await bench.run(HOST_DELAY + 8)
    seen = await read(bench, "BURST", 2)
    bench.expect(seen == TOP, "BURST[2] after a burst of 3", TOP, seen)
    start = bench.cycle + 2
    for offset in range(2):
        bench.plants[start + offset] = [(50, 1), (51, 1), (52, 1)]
    await bench.run(HOST_DELAY + 8)
    seen = [await read(bench, "BURST", length) for length in (1, 2, 3)]
    bench.expect(seen == [0, TOP, 0], "BURST[1..3] after 2 more", [0, TOP, 0],
                 seen)
