# =============================================================================
# test_latency.py : ADC sample to host bit latency per symbol
# =============================================================================

import cocotb
import numpy as np

from nt_ref import MODE_DFE, MODE_MLSE, N_SYM, CoefSet
from nt_tb import Bench, rx_symbols

SEED = 601
RESETS = 3
BACKGROUND = 42         # +1 level with the unit main tap
MARKER = -126           # -3 level
MARKER_SAMPLES = (0, 80, 152, 153, 159)
LIMIT = {MODE_DFE: 16, MODE_MLSE: 22}
BASE = {MODE_DFE: 14, MODE_MLSE: 20}


def spec_latency(mode, main_pos, sample):
    return BASE[mode] + (1 if sample + main_pos >= N_SYM else 0)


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
    """m = 0 and 7 in both modes, identical after every reset."""
    bench = Bench.deferring(dut, "test_latency_per_symbol", SEED, max_cycles=3200)
    bench.adc_source = lambda cycle: np.full(N_SYM, BACKGROUND)
    await bench.start()

    runs = []
    for reset in range(RESETS + 1):
        if reset:
            await bench.reset(int(bench.rng.integers(1, 5)))
        table = {}
        for mode in (MODE_DFE, MODE_MLSE):
            for main_pos in (0, 7):
                await bench.commit(CoefSet(mode=mode).with_main(main_pos))
                await bench.run(12)
                for sample in MARKER_SAMPLES:
                    latency = await measure(bench, mode, main_pos, sample)
                    wanted = spec_latency(mode, main_pos, sample)
                    bench.expect(latency == wanted and latency <= LIMIT[mode],
                                 f"latency of sample {sample} (mode {mode}, m "
                                 f"{main_pos})", f"{wanted} (limit "
                                 f"{LIMIT[mode]})", latency)
                    table[(mode, main_pos, sample)] = latency
        runs.append(table)

    for index, table in enumerate(runs[1:], start=1):
        bench.expect(table == runs[0], f"latency table after reset {index}",
                     runs[0], table)
    worst = {mode: max(v for k, v in runs[0].items() if k[0] == mode)
             for mode in (MODE_DFE, MODE_MLSE)}
    bench.dut._log.info("worst latency DFE %d MLSE %d cycles",
                        worst[MODE_DFE], worst[MODE_MLSE])
    bench.finish()
