# =============================================================================
# test_random_ffe.py : random ADC words through random committed sets
# =============================================================================

import cocotb
import numpy as np

from nt_ref import MODE_DFE, CoefSet
from nt_tb import Bench

SEED = 201
WORDS_PER_SET = 40


@cocotb.test()
async def test_random_ffe_dfe(dut):
    """Every main-cursor position, random taps, levels, h1 and a."""
    bench = Bench.deferring(dut, "test_random_ffe_dfe", SEED, max_cycles=2200)
    bench.adc_source = lambda cycle: bench.random_adc()
    await bench.start()
    await bench.set_ctrl(rx_precode=int(bench.rng.integers(0, 2)))

    for main_pos in range(8):
        spread = None if main_pos % 2 == 0 else "wide"
        coef = CoefSet.random(bench.rng, mode=MODE_DFE, main_pos=main_pos,
                              tap_scale=int(bench.rng.integers(8, 64)),
                              level_spread=spread)
        first = await bench.commit(coef)
        await bench.run(WORDS_PER_SET)
        used = bench.lane.records[first].coef
        bench.expect(used == coef, f"model set of word {first}", coef, used)
    bench.finish()


@cocotb.test()
async def test_random_ffe_small_signals(dut):
    """ADC words inside the FFE range so that outputs rarely saturate."""
    bench = Bench.deferring(dut, "test_random_ffe_small_signals", SEED + 1,
                  max_cycles=1400)
    bench.adc_source = lambda cycle: bench.random_adc(-40, 40)
    await bench.start()
    for main_pos in (0, 3, 7):
        coef = CoefSet.random(bench.rng, mode=MODE_DFE, main_pos=main_pos)
        await bench.commit(coef)
        await bench.run(WORDS_PER_SET)
        await bench.set_ctrl(rx_invert=int(bench.rng.integers(0, 2)),
                             rx_precode=int(bench.rng.integers(0, 2)))

    # decisions spread over all four levels
    decisions = np.concatenate([record.dfe for record in
                                bench.lane.records.values()])
    counts = np.bincount(decisions, minlength=4)
    bench.expect(counts.min() > 0, "decisions on every level", "> 0 each",
                 counts.tolist())
    bench.finish()
