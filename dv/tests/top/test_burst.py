# =============================================================================
# test_burst.py : error-burst histogram against the model
# =============================================================================

import cocotb

from nt_ref import SRC_PRBS31
from nt_tb import N_SYM
from nt_ref_mon import BURST_BINS, burst_class
from nt_tb_mon import HOST_DELAY, MonBench, command_at, read_at, run_polling

SEED = 1221
LOCK_WORDS = 30


def burst_addresses(bench):
    return [bench.regs.addr("BURST", length) for length in range(BURST_BINS)]


class Planter:
    """Symbol errors placed on a stream of ADC words by symbol index."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.planned = []           # (first ADC cycle, first symbol, length)

    def burst(self, cycle, symbol, length):
        """Errors on length symbols from symbol of the word of cycle."""
        position = symbol
        for _ in range(length):
            word = cycle + position // N_SYM
            moves = self.bench.plants.setdefault(word, [])
            moves.append((position % N_SYM, int(self.rng.integers(1, 4))))
            position += 1
        self.planned.append((cycle, symbol, length))


async def open_bench(dut, name, seed, max_cycles):
    bench = MonBench(dut, name, seed, max_cycles)
    bench.adc_source = bench.loop_word
    bench.tx_source = lambda cycle: bench.random_host()
    await bench.start()
    await bench.commit_loopback_set()
    await bench.write(bench.regs.addr("CHK_CTRL"), 15)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1)
    await bench.run(LOCK_WORDS)
    return bench


def check_bursts(bench, minimum):
    checker, bursts = bench.burst_model()
    bench.check_table_reads("BURST", bench.regs.addr("BURST", 0), BURST_BINS,
                            bursts.counts_at, minimum)
    return checker, bursts


def recorded_lengths(bursts, first, last):
    return sorted(length for cycle, lengths in bursts.recorded
                  if first <= cycle <= last for length in lengths)


# =============================================================================
# Every length, word boundaries
# =============================================================================
@cocotb.test()
async def test_burst_lengths(dut):
    """Bursts of 1 to 40 and longer, across and inside word boundaries."""
    bench = await open_bench(dut, "test_burst_lengths", SEED, 2500)
    planter = Planter(bench, bench.rng)
    base = bench.cycle + 4
    expected = []

    # one burst of each length, two per word, away from the edges
    lengths = list(range(1, 18)) + [31, 40, 100]
    for index, length in enumerate(lengths):
        word = base + index // 2 * 2
        symbol = 10 if index % 2 == 0 else 100
        if length > 50:
            word, symbol = base + 40, 20
        planter.burst(word, symbol, length)
        expected.append(length)

    # across a word boundary, then a word that ends one and starts another
    edge = base + 50
    planter.burst(edge, 155, 9)
    planter.burst(edge + 1, 150, 12)
    expected += [9, 12]

    # ending at the last symbol, and starting at symbol 0
    planter.burst(edge + 4, 157, 3)
    planter.burst(edge + 6, 0, 4)
    expected += [3, 4]

    # one word ends eleven single bursts
    for symbol in range(0, 22, 2):
        planter.burst(edge + 8, symbol, 1)
    expected += [1] * 11

    # longer than a word: 60 + 160 + 20 symbols over three words
    planter.burst(edge + 12, 100, 240)
    expected.append(240)

    last = edge + 16
    await run_polling(bench, last - bench.cycle + HOST_DELAY + 20,
                      burst_addresses(bench))
    await bench.read_table(bench.regs.addr("BURST", 0), BURST_BINS)
    _, bursts = check_bursts(bench, 50)
    seen = recorded_lengths(bursts, base + HOST_DELAY, last + HOST_DELAY)
    bench.expect(seen == sorted(expected), "model bursts against the plan",
                 sorted(expected), seen)
    final = bursts.counts_at(bench.cycle)
    bench.expect(all(final[burst_class(length)] for length in range(1, 17)),
                 "every length class counted", "16 non-zero bins", final)
    dut._log.info(f"burst histogram {final}")


# =============================================================================
# Clear timing
# =============================================================================
@cocotb.test()
async def test_burst_clear(dut):
    """Bursts in the words either side of CMD.CLR_CNT, two clears."""
    bench = await open_bench(dut, "test_burst_clear", SEED + 1, 1500)
    planter = Planter(bench, bench.rng)

    # a word presented in h counts its bursts from h + 4
    first = bench.cycle + HOST_DELAY + 10
    planter.burst(first - HOST_DELAY, 60, 11)
    planter.burst(first + 10 - HOST_DELAY, 60, 12)
    await read_at(bench, first + 3, bench.regs.addr("BURST", 10))
    await read_at(bench, first + 5, bench.regs.addr("BURST", 10))
    await read_at(bench, first + 10 + 4, bench.regs.addr("BURST", 11))
    await run_polling(bench, 8, burst_addresses(bench))

    for round_index in range(2):
        clear = bench.cycle + HOST_DELAY + 20
        # host word presented in cycle h holds ADC word h - HOST_DELAY
        for offset, length in zip(range(-6, 2), range(2, 10)):
            planter.burst(clear + offset - HOST_DELAY, 40 + round_index, length)
        # a burst closed by the first symbol of the word in c - 2
        planter.burst(clear - 3 - HOST_DELAY, 150, 10)
        await run_polling(bench, clear - 4 - bench.cycle,
                          burst_addresses(bench))
        await command_at(bench, clear, "CLR_CNT")
        await run_polling(bench, 12, burst_addresses(bench))
        await bench.read_table(bench.regs.addr("BURST", 0), BURST_BINS)

    _, bursts = check_bursts(bench, 30)
    final = bursts.counts_at(bench.cycle)
    # the words from c - 2 on: lengths 6 to 9, and the run of 10 closed there
    wanted = [0] * BURST_BINS
    for length in (6, 7, 8, 9, 10):
        wanted[burst_class(length)] = 1
    bench.expect(final == wanted, "model histogram after the clear", wanted,
                 final)
