# =============================================================================
# test_latency.py : ADC sample to host bit latency per symbol
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import (LAT_DEC, LAT_DFE, LAT_FFE, LAT_MLSE, LAT_RXFE, MODE_DFE,
                    MODE_MLSE, CoefSet)
from nt_tb import N_SYM, Bench, rx_symbols

SEED = 601
RESETS = 3
BACKGROUND = 42         # +1 level with the unit main tap
MARKER = -126           # -3 level
MARKER_SAMPLES = (0, 80, 152, 153, 159)

# Limits of the requirements, ADC sample to host bit
LIMIT = {MODE_DFE: 16, MODE_MLSE: 22}
DETECTOR = {MODE_DFE: LAT_DFE, MODE_MLSE: LAT_MLSE}

# Both taps in force and small enough that no decision of the marker words
# changes, so the same marker measures the two-tap DFE
DFE_TAPS = {"h1": 20, "h2": 20}


def spec_latency(mode, main_pos, sample):
    """Receive latency table: rxfe, ffe + 1 for the last m symbols, detector, dec."""
    late = 1 if sample + main_pos >= N_SYM else 0
    return LAT_RXFE + LAT_FFE + late + DETECTOR[mode] + LAT_DEC


async def measure(bench, mode, main_pos, sample):
    """Present one marker sample and find it at the host port."""
    start = len(bench.log)
    marker_cycle = bench.cycle + 1
    word = np.full(N_SYM, BACKGROUND)
    word[sample] = MARKER
    await bench.step(adc=word)
    await bench.run(LIMIT[mode] + 4)

    # the marker is the only -3 symbol, Gray 00
    found = []
    for entry in bench.log[start:]:
        if entry.rx_valid:
            for symbol in np.flatnonzero(rx_symbols(entry.rx_data) == 0):
                found.append((entry.cycle, int(symbol)))
    bench.expect(len(found) == 1, f"marker symbols seen (mode {mode}, m "
                 f"{main_pos}, sample {sample}, cycle {marker_cycle})", 1,
                 found)
    cycle, symbol = found[0]
    bench.expect(symbol == (sample + main_pos) % N_SYM,
                 f"marker symbol index (sample {sample}, m {main_pos})",
                 (sample + main_pos) % N_SYM, symbol)
    return cycle - marker_cycle


@cocotb.test()
async def test_latency_per_symbol(dut):
    """m = 0 and 7 in both modes and with h2, identical after every reset."""
    bench = Bench.deferring(dut, "test_latency_per_symbol", SEED, max_cycles=6000)
    bench.adc_source = lambda cycle: np.full(N_SYM, BACKGROUND)
    await bench.start()

    runs = []
    for reset in range(RESETS + 1):
        if reset:
            await bench.reset(int(bench.rng.integers(1, 5)))
        table = {}
        for mode, taps in ((MODE_DFE, {}), (MODE_DFE, DFE_TAPS),
                           (MODE_MLSE, {})):
            for main_pos in (0, 7):
                coef = replace(CoefSet(mode=mode).with_main(main_pos), **taps)
                await bench.commit(coef)
                await bench.run(12)
                for sample in MARKER_SAMPLES:
                    latency = await measure(bench, mode, main_pos, sample)
                    wanted = spec_latency(mode, main_pos, sample)
                    bench.expect(latency == wanted and latency <= LIMIT[mode],
                                 f"latency of sample {sample} (mode {mode}, m "
                                 f"{main_pos}, h1 {coef.h1}, h2 {coef.h2})",
                                 f"{wanted} (limit {LIMIT[mode]})", latency)
                    table[(mode, coef.h2, main_pos, sample)] = latency
        runs.append(table)

    for index, table in enumerate(runs[1:], start=1):
        bench.expect(table == runs[0], f"latency table after reset {index}",
                     runs[0], table)
    worst = {mode: max(v for k, v in runs[0].items() if k[0] == mode)
             for mode in (MODE_DFE, MODE_MLSE)}
    bench.dut._log.info("worst latency DFE %d MLSE %d cycles",
                        worst[MODE_DFE], worst[MODE_MLSE])
    bench.finish()
