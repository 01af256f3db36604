# =============================================================================
# test_random_ffe.py : random ADC words through random committed sets
# =============================================================================

from dataclasses import replace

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


@cocotb.test()
async def test_random_ffe_h2(dut):
    """Every main-cursor position with random h2 of both signs."""
    bench = Bench.deferring(dut, "test_random_ffe_h2", SEED + 2, max_cycles=2200)
    bench.adc_source = lambda cycle: bench.random_adc()
    await bench.start()
    await bench.set_ctrl(rx_precode=int(bench.rng.integers(0, 2)))

    for main_pos in range(8):
        spread = None if main_pos % 2 == 0 else "wide"
        drawn = CoefSet.random(bench.rng, mode=MODE_DFE, main_pos=main_pos,
                               tap_scale=int(bench.rng.integers(8, 64)),
                               level_spread=spread, with_h2=True)
        magnitude = min(abs(drawn.h2), 511) or 1
        coef = replace(drawn, h2=magnitude if main_pos % 2 == 0 else -magnitude)
        first = await bench.commit(coef)
        await bench.run(WORDS_PER_SET)
        used = bench.lane.records[first].coef
        bench.expect(used == coef, f"model set of word {first}", coef, used)
    bench.finish()


@cocotb.test()
async def test_random_ffe_h2_seed_pairs(dut):
    """Moderate ADC words and small taps of both signs, so that every seed
    pair is carried into some word."""
    bench = Bench.deferring(dut, "test_random_ffe_h2_seed_pairs", SEED + 3,
                            max_cycles=1400)
    bench.adc_source = lambda cycle: bench.random_adc(-90, 90)
    await bench.start()
    for main_pos, sign in ((0, 1), (3, -1), (7, 1), (5, -1), (2, 1), (6, -1)):
        coef = CoefSet.random(bench.rng, mode=MODE_DFE, main_pos=main_pos)
        coef = replace(coef, h1=int(bench.rng.integers(-40, 41)),
                       h2=sign * int(bench.rng.integers(1, 41)))
        await bench.commit(coef)
        await bench.run(WORDS_PER_SET)
        await bench.set_ctrl(rx_invert=int(bench.rng.integers(0, 2)),
                             rx_precode=int(bench.rng.integers(0, 2)))

    # every seed pair of the DFE seed register
    pairs = {record.seed for record in bench.lane.records.values()}
    bench.expect(len(pairs) == 16, "seed pairs carried into a word", 16,
                 sorted(pairs))
    bench.finish()
