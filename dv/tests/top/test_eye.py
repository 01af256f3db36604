# =============================================================================
# test_eye.py : eye scanner against the model
# =============================================================================

import cocotb

from nt_adc import capture
from nt_fartx import FarTx
from nt_floatrx import operating_point, quantize
from nt_ref import CoefSet
from nt_ref_mon import EYE_BINS, eye_bins
from nt_tb_channel import coef_set
from nt_tb_mon import MonBench, command_at, read_at, run_polling, write_at

SEED = 1201
CTLE_CODE = 8
VGA_CODE = 32


def eye_addresses(bench):
    return [bench.regs.addr("EYE", b) for b in range(EYE_BINS)]


async def open_bench(dut, name, seed, max_cycles, random_words=True):
    bench = MonBench(dut, name, seed, max_cycles)
    if random_words:
        bench.adc_source = lambda cycle: bench.random_adc()
    await bench.start()
    return bench


async def set_dwell(bench, dwell, access=None):
    word = bench.regs.put("MON_CTRL", "EYE_DWELL", dwell,
                          bench.regs.put("MON_CTRL", "MSE_WIN", 6))
    if access is None:
        return await bench.write(bench.regs.addr("MON_CTRL"), word)
    return await write_at(bench, access, bench.regs.addr("MON_CTRL"), word)


async def set_eye(bench, on, access):
    word = bench.regs.put("CTRL", "EYE_EN", int(on), bench.ctrl_word)
    return await write_at(bench, access, bench.regs.addr("CTRL"), word)


def check_eye(bench, minimum):
    scanner = bench.eye_model()
    bench.check_table_reads("EYE", bench.regs.addr("EYE", 0), EYE_BINS,
                            scanner.table_at, minimum)
    return scanner


# =============================================================================
# Full scans
# =============================================================================
@cocotb.test()
async def test_eye_full_scans(dut):
    """Two full scans at dwell 0 and 2 on random words, read back to back."""
    bench = await open_bench(dut, "test_eye_full_scans", SEED, 7000)
    coef = CoefSet.random(bench.rng, main_pos=3)
    await bench.commit(coef)
    await set_dwell(bench, 0)
    start = bench.cycle + 4
    await set_eye(bench, True, start)

    # reads one cycle before and in the first cycle of each store
    first = start + 1
    for window in range(8):
        end = first + 16 * (window + 1) - 1
        await read_at(bench, end + 2 + window % 2,
                      bench.regs.addr("EYE", window))
    await run_polling(bench, 60 * 16 + 40, eye_addresses(bench))

    # the larger dwell is read in the first cycle of the next window
    await set_dwell(bench, 2)
    await run_polling(bench, 64 * 64 + 200, eye_addresses(bench))
    table = await bench.read_table(bench.regs.addr("EYE", 0), EYE_BINS)
    scanner = check_eye(bench, 64 * 6)
    stored = {store[1] for store in scanner.stores}
    bench.expect(len(stored) == EYE_BINS and min(table) > 0,
                 "bins stored and counted", "all 64, every count above 0",
                 f"{len(stored)} stored, {sum(v == 0 for v in table)} zero")
    bench.expect(len(scanner.stores) >= 2 * EYE_BINS, "windows stored",
                 "at least two scans", len(scanner.stores))
    dut._log.info(f"eye at dwell 2: {table}")


# =============================================================================
# Enable dropped in mid-scan
# =============================================================================
@cocotb.test()
async def test_eye_enable_drop(dut):
    """CTRL.EYE_EN low inside a window, at its last cycle and just after."""
    bench = await open_bench(dut, "test_eye_enable_drop", SEED + 1, 4000)
    await set_dwell(bench, 0)
    start = bench.cycle + 4
    await set_eye(bench, True, start)
    window = 16
    first = start + 1                   # first enabled cycle

    def window_end(first, after):
        """Last cycle of the first window from first that ends after after."""
        passed = max(-(-(after - first + 1) // window), 1)
        return first + passed * window - 1

    # low from the middle of a window for three cycles
    low = window_end(first, bench.cycle + 12) - 8
    await set_eye(bench, False, low - 1)
    await set_eye(bench, True, low + 2)
    first = low + 3
    await run_polling(bench, 8 * window, eye_addresses(bench)[:10])

    # low in the last cycle of a window
    low = window_end(first, bench.cycle + 4)
    await set_eye(bench, False, low - 1)
    await set_eye(bench, True, low + 1)
    first = low + 2
    await run_polling(bench, 3 * window, eye_addresses(bench)[:6])

    # low in the first cycle after a window ends, its store still due
    low = window_end(first, bench.cycle + 4) + 1
    await set_eye(bench, False, low - 1)
    await set_eye(bench, True, low + 1)
    await run_polling(bench, 70 * window, eye_addresses(bench))
    await bench.read_table(bench.regs.addr("EYE", 0), EYE_BINS)
    check_eye(bench, 64 + 100)


# =============================================================================
# Clear in mid-window
# =============================================================================
@cocotb.test()
async def test_eye_clear(dut):
    """CMD.CLR_CNT inside a window and in each cycle up to a store."""
    bench = await open_bench(dut, "test_eye_clear", SEED + 2, 6000)
    await set_dwell(bench, 0)
    start = bench.cycle + 4
    await set_eye(bench, True, start)
    window = 16
    await run_polling(bench, 20 * window, eye_addresses(bench)[:24])

    # a window whose last cycle is end is stored from end + 3
    first = start + 1
    for offset in (-8, 0, 1, 2, 3):
        passed = -(-(bench.cycle + 8 - offset - first) // window)
        end = first + max(passed, 1) * window - 1
        await command_at(bench, end + offset, "CLR_CNT")
        first = end + offset + 1
        await run_polling(bench, 5 * window, eye_addresses(bench)[:8])
    await run_polling(bench, 66 * window, eye_addresses(bench))
    await bench.read_table(bench.regs.addr("EYE", 0), EYE_BINS)
    check_eye(bench, 64 + 100)


# =============================================================================
# Reference channel
# =============================================================================
@cocotb.test()
async def test_eye_reference_channel(dut):
    """A scan of the 25 dB channel at the accuracy operating point."""
    channel, setting, pi_code = operating_point("dfe")
    quantized = quantize(setting)
    coef = coef_set("dfe", quantized, vga=VGA_CODE, ctle=CTLE_CODE)
    words = 64 * 64 + 400
    samples = capture(channel, FarTx(source="prbs31", seed=SEED + 3), words,
                      pi_code, VGA_CODE, CTLE_CODE, seed=SEED + 4)
    samples = samples.reshape(words, -1)

    bench = MonBench(dut, "test_eye_reference_channel", SEED + 3, words + 200)
    bench.adc_source = lambda cycle: samples[min(cycle, words - 1)]
    await bench.start()
    await bench.commit(coef)
    await set_dwell(bench, 2)
    await set_eye(bench, True, bench.cycle + 4)
    await run_polling(bench, 64 * 64 + 40, eye_addresses(bench)[::7])
    table = await bench.read_table(bench.regs.addr("EYE", 0), EYE_BINS)
    scanner = check_eye(bench, 64)

    # the model eye has its four peaks at the four levels of the set
    model = scanner.table_at(bench.cycle)
    peaks = [b for b in range(1, EYE_BINS - 1)
             if model[b] >= model[b - 1] and model[b] > model[b + 1]
             and model[b] > max(model) // 8]
    level_bins = eye_bins(coef.level).tolist()
    near = [min(abs(p - lb) for p in peaks) if peaks else 99
            for lb in level_bins]
    bench.expect(max(near) <= 2, "model eye peaks near the levels",
                 f"bins near {level_bins}", peaks)
    dut._log.info(f"reference channel eye {table}, level bins {level_bins}")


# =============================================================================
# Reset in mid-scan
# =============================================================================
@cocotb.test()
async def test_monitor_reset(dut):
    """A reset in mid-window clears the eye, burst, MSE and SNR registers."""
    bench = await open_bench(dut, "test_monitor_reset", SEED + 5, 3000)
    regs = bench.regs
    await bench.write(regs.addr("MON_CTRL"), 0 | 0 << 8)
    await set_eye(bench, True, bench.cycle + 4)
    await bench.run(16 * 10 + 7)
    before = await bench.read_table(regs.addr("EYE", 0), 8)
    mse = await bench.read(regs.addr("MSE"))
    bench.expect(min(before) > 0 and mse > 0, "eye counts and MSE before the "
                 "reset", "above 0", (before, mse))

    # reads from the cycle in which i_rst_n is high again
    await bench.reset(2)
    bench.transfers = []
    # INT_STATUS first: rail samples after the reset set ADC_SAT again
    addresses = ([regs.addr(name) for name in ("INT_STATUS", "MSE", "SNR",
                                               "CHK_ERR_BITS")]
                 + [regs.addr("EYE", b) for b in range(EYE_BINS)]
                 + [regs.addr("BURST", length) for length in range(16)])
    transfers = [bench.post(addr) for addr in addresses]
    for transfer in transfers:
        await bench.wait(transfer)
    bench.expect(transfers[0].setup_cycle == 0, "setup cycle of the first "
                 "read after the reset", 0, transfers[0].setup_cycle)
    nonzero = [(f"0x{t.addr:03x}", t.rdata) for t in transfers if t.rdata]
    bench.expect(not nonzero, "monitor registers after the reset", "all zero",
                 nonzero)

    # the scanner is off after the reset and starts at bin 0 when enabled
    await set_eye(bench, True, bench.cycle + 4)
    await run_polling(bench, 16 * 6, eye_addresses(bench)[:6])
    check_eye(bench, 20)
