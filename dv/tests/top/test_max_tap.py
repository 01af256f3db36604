# =============================================================================
# test_max_tap.py : maximum DFE tap, error bursts and the FFE rails
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import MODE_DFE, SRC_PRBS31, CoefSet
from nt_tb import Bench

SEED = 401
H1_LIMITS = (511, -512)


def error_words(bench, first_word):
    """Valid host words that differ from the sent bits."""
    wrong = 0
    for _, index, data in bench.valid_words():
        if index < first_word:
            continue
        sent = int.from_bytes(np.packbits(bench.sent_word(index),
                                          bitorder="little").tobytes(), "little")
        wrong += int(data != sent)
    return wrong


@cocotb.test()
async def test_max_tap_loopback(dut):
    """h1 at both limits in loopback, precoding on and off."""
    bench = Bench.deferring(dut, "test_max_tap_loopback", SEED, max_cycles=1400)
    await bench.start()
    for precode_on in (0, 1):
        for h1 in H1_LIMITS:
            await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS31,
                                 tx_precode=precode_on, rx_precode=precode_on)
            await bench.commit(CoefSet(h1=h1))
            await bench.run(20)

            # back to a clean set: the bursts must end
            first = await bench.commit(CoefSet())
            await bench.run(40)
            clean = first + 8
            wrong = error_words(bench, clean)
            bench.expect(wrong == 0, f"erroneous words after the clean set "
                         f"from word {clean} (h1 {h1}, precode {precode_on})",
                         0, wrong)
    bench.finish()


@cocotb.test()
async def test_max_tap_random(dut):
    """h1 at both limits with random levels and random ADC words."""
    bench = Bench.deferring(dut, "test_max_tap_random", SEED + 1, max_cycles=1400)
    bench.adc_source = lambda cycle: bench.random_adc()
    await bench.start()
    for precode_on in (0, 1):
        await bench.set_ctrl(rx_precode=precode_on)
        for h1 in H1_LIMITS:
            for spread in (None, "wide"):
                coef = replace(CoefSet.random(bench.rng, mode=MODE_DFE,
                                              level_spread=spread), h1=h1)
                await bench.commit(coef)
                await bench.run(24)
    bench.finish()


@cocotb.test()
async def test_max_tap_rails(dut):
    """FFE output at +511 after a +3 and at -512 after a 0 decision."""
    bench = Bench.deferring(dut, "test_max_tap_rails", SEED + 2, max_cycles=900)
    choices = np.array([-128, -60, -20, 20, 60, 127])
    bench.adc_source = lambda cycle: bench.rng.choice(choices, 160)
    await bench.start()

    rail = replace(CoefSet().with_main(0, 256), h1=150,
                   level=(-300, -100, 100, 300))
    for precode_on in (0, 1):
        await bench.set_ctrl(rx_precode=precode_on)
        first = await bench.commit(rail)
        await bench.run(30)

        high = low = 0
        for index in range(first, bench.cycle - 15):
            record = bench.lane.records[index]
            previous = np.concatenate(([record.seed], record.dfe[:-1]))
            high += int(np.count_nonzero((record.y == 511) & (previous == 3)))
            low += int(np.count_nonzero((record.y == -512) & (previous == 0)))
        bench.expect(high > 0 and low > 0,
                     "rail symbols checked (+511 after 3, -512 after 0)",
                     "> 0 each", (high, low))
    bench.finish()
