# =============================================================================
# nt_tb_rate.py : latency per symbol in either rate
# =============================================================================

from dataclasses import replace

import numpy as np

from nt_ref import (LAT_DEC, LAT_DFE, LAT_FFE, LAT_MLSE, LAT_RXFE, MODE_DFE,
                    MODE_MLSE, CoefSet)
from nt_tb import RATE_NAMES, RATE_R106, rx_symbols

BACKGROUND = 42         # +1 level with the unit main tap
MARKER = -126           # -3 level

# Limits of the requirements, ADC sample to host bit
LIMIT = {MODE_DFE: 16, MODE_MLSE: 22}
DETECTOR = {MODE_DFE: LAT_DFE, MODE_MLSE: LAT_MLSE}

# Both taps in force and small enough that no decision of the marker words
# changes, so the same marker measures the two-tap DFE
DFE_TAPS = {"h1": 20, "h2": 20}


def marker_samples(count):
    """First, middle and last samples of an active word, and the samples
    whose main cursor falls into the next word."""
    return sorted({0, count // 2 - 1, count // 2, count - 8, count - 7, count - 1})


def spec_latency(mode, main_pos, sample, count):
    """Receive latency table: rxfe, ffe + 1 for the last m symbols, detector, dec."""
    late = 1 if sample + main_pos >= count else 0
    return LAT_RXFE + LAT_FFE + late + DETECTOR[mode] + LAT_DEC


async def measure(bench, mode, main_pos, sample):
    """Present one marker sample and find it at the host port."""
    count = bench.active()
    start = len(bench.log)
    marker_cycle = bench.cycle + 1
    word = np.full(count, BACKGROUND)
    word[sample] = MARKER
    await bench.step(adc=word)
    await bench.run(LIMIT[mode] + 4)

    # the marker is the only -3 symbol, Gray 00
    found = []
    for entry in bench.log[start:]:
        if entry.rx_valid:
            for symbol in np.flatnonzero(rx_symbols(entry.rx_data, count) == 0):
                found.append((entry.cycle, int(symbol)))
    bench.expect(len(found) == 1, f"marker symbols seen ({RATE_NAMES[bench.line_rate]}, "
                 f"mode {mode}, m {main_pos}, sample {sample}, cycle {marker_cycle})",
                 1, found)
    cycle, symbol = found[0]
    bench.expect(symbol == (sample + main_pos) % count,
                 f"marker symbol index (sample {sample}, m {main_pos})",
                 (sample + main_pos) % count, symbol)
    return cycle - marker_cycle


async def latency_table(bench, rate):
    """Latency of every marker sample in both modes and with h2, m = 0 and 7,
    in rate, from a lane just reset; returns {(mode, h2, m, sample): cycles}."""
    if rate != RATE_R106:
        await bench.set_rate(rate)
    count = bench.active()
    bench.adc_source = lambda cycle: np.full(bench.active(), BACKGROUND)
    table = {}
    for mode, taps in ((MODE_DFE, {}), (MODE_DFE, DFE_TAPS), (MODE_MLSE, {})):
        for main_pos in (0, 7):
            coef = replace(CoefSet(mode=mode).with_main(main_pos), **taps)
            await bench.commit(coef)
            await bench.run(12)
            for sample in marker_samples(count):
                latency = await measure(bench, mode, main_pos, sample)
                wanted = spec_latency(mode, main_pos, sample, count)
                bench.expect(latency == wanted and latency <= LIMIT[mode],
                             f"latency of sample {sample} in {RATE_NAMES[rate]} "
                             f"(mode {mode}, m {main_pos}, h1 {coef.h1}, h2 {coef.h2})",
                             f"{wanted} (limit {LIMIT[mode]})", latency)
                table[(mode, coef.h2, main_pos, sample)] = latency
    return table


async def latency_runs(bench, rate, resets):
    """The latency table after reset and after each further reset, equal."""
    runs = []
    for reset in range(resets + 1):
        if reset:
            await bench.reset(int(bench.rng.integers(1, 5)))
        runs.append(await latency_table(bench, rate))
    for index, table in enumerate(runs[1:], start=1):
        bench.expect(table == runs[0], f"latency table in {RATE_NAMES[rate]} after "
                     f"reset {index}", runs[0], table)
    return {mode: max(v for k, v in runs[0].items() if k[0] == mode)
            for mode in (MODE_DFE, MODE_MLSE)}
