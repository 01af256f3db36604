# =============================================================================
# test_rate_figures.py : R212 latency and fixed-set SER smoke
# =============================================================================

import cocotb
import numpy as np

from nt_ref import MODE_DFE, MODE_MLSE
from nt_tb import RATE_R106, RATE_R212, Bench, new_lane
from nt_tb_channel import WORD_ERROR_LIMIT, ChannelBench, bit_pairs, record
from nt_tb_rate import LIMIT, latency_runs

RESULTS = "rate_figures.json"
SEED = 2651
RESETS = 3
SMOKE_WORDS = 400           # 128,000 symbols in R212
SETTLE_CYCLES = 48          # commit plus FFE history before counting
SMOKE_SER_LIMIT = 1e-2
ALIGN_SPAN = 40_000


@cocotb.test()
async def test_rate_latency_r106(dut):
    """Latency per symbol in R106 on the port word of the build, m = 0 and 7
    in both modes and with h2, the same after every reset."""
    bench = Bench.deferring(dut, "test_rate_latency_r106", SEED + 3, max_cycles=9000)
    await bench.start()
    worst = await latency_runs(bench, RATE_R106, RESETS)
    dut._log.info("R106 worst latency DFE %d MLSE %d cycles", worst[MODE_DFE],
                  worst[MODE_MLSE])
    record(RESULTS, "test_rate_latency_r106", {"dfe": worst[MODE_DFE],
                                               "mlse": worst[MODE_MLSE],
                                               "limits": [LIMIT[MODE_DFE],
                                                          LIMIT[MODE_MLSE]]})
    bench.finish()


@cocotb.test()
async def test_rate_latency_r212(dut):
    """Latency per symbol in R212, m = 0 and 7 in both modes and with h2,
    the same after every reset."""
    bench = Bench.deferring(dut, "test_rate_latency_r212", SEED, max_cycles=9000)
    await bench.start()
    worst = await latency_runs(bench, RATE_R212, RESETS)
    dut._log.info("R212 worst latency DFE %d MLSE %d cycles", worst[MODE_DFE],
                  worst[MODE_MLSE])
    record(RESULTS, "test_rate_latency_r212", {"dfe": worst[MODE_DFE],
                                               "mlse": worst[MODE_MLSE],
                                               "limits": [LIMIT[MODE_DFE],
                                                          LIMIT[MODE_MLSE]]})
    bench.finish()


def model_mismatch(bench, first):
    """ADC words from the first word of R212 through the lane model of R212,
    against the host words; returns (words compared, first difference)."""
    lane = new_lane(RATE_R212, keep_records=False)
    expected = {}
    for cycle in range(first, len(bench.adc_words)):
        out = lane.step(adc=bench.adc_words[cycle], live=bench.banks.live_at(cycle))
        if out.rx_valid:
            expected[cycle] = bit_pairs(out.rx_bits)
    seen = {cycle: symbols for cycle, _, symbols in bench.rx_words if cycle >= first}
    for cycle in sorted(set(expected) | set(seen)):
        if cycle not in expected or cycle not in seen:
            return len(seen), (cycle, None, cycle in expected, cycle in seen)
        if not np.array_equal(expected[cycle], seen[cycle]):
            symbol = int(np.flatnonzero(expected[cycle] != seen[cycle])[0])
            return len(seen), (cycle, symbol, int(expected[cycle][symbol]),
                               int(seen[cycle][symbol]))
    return len(seen), None


async def smoke(dut, name, mode, seed):
    bench = ChannelBench(dut, name, seed, max_cycles=SMOKE_WORDS + 600, mode=mode,
                         rate=RATE_R212)
    # the ADC word of cycle c is adc_words[c]
    bench.keep_adc = True
    await bench.start()
    regs = bench.regs
    change = await bench.set_rate(RATE_R212)

    # committed set, CDR off, ADC phase fixed at the model's optimum
    await bench.commit_set(bench.committed_set())
    await bench.write(regs.addr("CTRL"),
                      regs.put("CTRL", "RATE", RATE_R212, regs.put("CTRL", "TX_SRC", 3, 0)))
    start = bench.cycle + SETTLE_CYCLES
    while bench.cycle < start - 1:
        await bench.step()
    counted_from = len(bench.rx_words)
    while len(bench.rx_words) - counted_from < SMOKE_WORDS:
        await bench.step()

    compared, mismatch = model_mismatch(bench, change.first)
    words = bench.rx_words[counted_from:counted_from + SMOKE_WORDS]
    cycle, index, symbols = words[0]
    reference = bench.reference
    offset, count = reference.align(symbols, index, 0, ALIGN_SPAN)
    host = np.concatenate([entry[2] for entry in words])
    errors = None
    if reference.offset is not None:
        first = index + reference.offset
        sent = reference.sent(first + len(host))[first:first + len(host)]
        errors = int(np.count_nonzero(host != sent))
    summary = {"mode": mode, "symbols": len(host), "errors": errors,
               "ser": None if errors is None else errors / len(host),
               "model_words": compared, "model_mismatch": mismatch,
               "alignment": [offset, count]}
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")

    bench.expect(mismatch is None and compared >= SMOKE_WORDS,
                 f"R212 host words against the lane model (cycle, symbol, expected, "
                 f"seen) over {compared} words", "no difference", mismatch)
    bench.expect(errors is not None, f"alignment of the host word at cycle {cycle} "
                 f"to the far-end PRBS-31", f"at most {WORD_ERROR_LIMIT} errors", count)
    bench.expect(errors / len(host) <= SMOKE_SER_LIMIT, f"R212 {mode.upper()} SER "
                 f"over {len(host)} symbols", f"at most {SMOKE_SER_LIMIT}",
                 errors / len(host))


@cocotb.test()
async def test_rate_ser_r212_dfe(dut):
    """Fixed DFE set in R212 on the 25 dB channel of that rate."""
    await smoke(dut, "test_rate_ser_r212_dfe", "dfe", SEED + 1)


@cocotb.test()
async def test_rate_ser_r212_mlse(dut):
    """Fixed MLSE set in R212 on the 25 dB channel of that rate."""
    await smoke(dut, "test_rate_ser_r212_mlse", "mlse", SEED + 2)
