# =============================================================================
# test_mse_snr.py : MSE estimator and SNR estimate against the model
# =============================================================================

import cocotb

from nt_ref import CoefSet, SRC_PRBS31
from nt_ref_mon import MSE_DELAY, SNR_AT_ZERO, value_at
from nt_tb_mon import ERR_AT_MON, MonBench, read_at, run_polling, write_at

SEED = 1241


def mon_word(bench, mse_win, dwell=4):
    return bench.regs.put("MON_CTRL", "EYE_DWELL", dwell,
                          bench.regs.put("MON_CTRL", "MSE_WIN", mse_win))


async def open_bench(dut, name, seed, max_cycles, noise, mse_win=0):
    bench = MonBench(dut, name, seed, max_cycles)
    bench.noise = noise
    bench.adc_source = bench.noisy_loop_word
    bench.tx_source = lambda cycle: bench.random_host()
    await bench.start()
    # the window size before the first window opens, 14 cycles after reset
    await bench.write(bench.regs.addr("MON_CTRL"), mon_word(bench, mse_win))
    await bench.commit_loopback_set()
    await bench.set_ctrl(tx_src=SRC_PRBS31)
    return bench


def poll_addresses(bench):
    return [bench.regs.addr("MSE"), bench.regs.addr("SNR")]


def check_mse_snr(bench, minimum):
    """Every MSE and SNR read against the model at its setup cycle."""
    estimator = bench.mse_model()
    snr = bench.snr_model(estimator)
    mse_changes = [(pulse, mse) for pulse, mse, _, _ in estimator.results]
    checked = 0
    for name, changes in (("MSE", mse_changes), ("SNR", snr)):
        for transfer in bench.reads(bench.regs.addr(name)):
            setup = transfer.setup_cycle
            wanted = value_at(changes, setup)
            if transfer.rdata != wanted:
                near = [change for change in changes
                        if abs(change[0] - setup) < 80]
                bench.fail(f"{name} read with setup in cycle {setup} "
                           f"(model changes near it {near})", wanted,
                           transfer.rdata)
            checked += 1
    bench.expect(checked >= minimum, "MSE and SNR reads compared",
                 f"at least {minimum}", checked)
    return estimator, snr


async def window_run(dut, name, seed, noise):
    bench = await open_bench(dut, name, seed, 4000, noise)
    await bench.write(bench.regs.addr("MON_CTRL"), mon_word(bench, 0))
    await run_polling(bench, 40 * 16, poll_addresses(bench))
    await bench.write(bench.regs.addr("MON_CTRL"), mon_word(bench, 2))
    await run_polling(bench, 12 * 64, poll_addresses(bench))

    # reads either side of the MSE and SNR updates of four windows
    end = bench.mse_model().results[-1][3]
    for window in range(1, 5):
        pulse = end + 64 * window + MSE_DELAY
        edge = window % 2
        await read_at(bench, pulse - 1 + edge, bench.regs.addr("MSE"))
        await read_at(bench, pulse + 5 + edge, bench.regs.addr("SNR"))
    estimator, snr = check_mse_snr(bench, 400)
    sizes = {exponent for _, _, exponent, _ in estimator.results}
    bench.expect(sizes >= {4, 6}, "window sizes closed", "16 and 64 cycles",
                 sorted(sizes))
    late = [mse for pulse, mse, _, _ in estimator.results if pulse > 200]
    bench.expect(min(late) > 0, "model MSE with noise", "above 0", min(late))
    dut._log.info(f"{name}: MSE {late[-6:]}, SNR {[v for _, v in snr][-6:]}")


# =============================================================================
# Two noise levels, two window sizes
# =============================================================================
@cocotb.test()
async def test_mse_snr_low_noise(dut):
    """Noise of 3 ADC LSB, windows of 16 and 64 cycles."""
    await window_run(dut, "test_mse_snr_low_noise", SEED, 3.0)


@cocotb.test()
async def test_mse_snr_high_noise(dut):
    """Noise of 9 ADC LSB, windows of 16 and 64 cycles."""
    await window_run(dut, "test_mse_snr_high_noise", SEED + 1, 9.0)


# =============================================================================
# Zero MSE
# =============================================================================
@cocotb.test()
async def test_snr_at_zero_mse(dut):
    """Clean loopback: MSE reads 0 and SNR 65535 once the start-up is out."""
    bench = await open_bench(dut, "test_snr_at_zero_mse", SEED + 2, 1500, 0.0)
    await bench.write(bench.regs.addr("MON_CTRL"), mon_word(bench, 0))
    await run_polling(bench, 30 * 16, poll_addresses(bench))
    estimator, snr = check_mse_snr(bench, 200)
    bench.expect(estimator.results[0][1] > 0, "model MSE of the first window",
                 "above 0 (start-up words)", estimator.results[0][1])
    bench.expect(snr[-1][1] == SNR_AT_ZERO and estimator.results[-1][1] == 0,
                 "model MSE and SNR at the end", (0, SNR_AT_ZERO),
                 (estimator.results[-1][1], snr[-1][1]))
    snr_reads = bench.reads(bench.regs.addr("SNR"))
    bench.expect(snr_reads[-1].rdata == SNR_AT_ZERO, "last SNR read",
                 SNR_AT_ZERO, snr_reads[-1].rdata)


# =============================================================================
# Window size changed in mid-window
# =============================================================================
@cocotb.test()
async def test_mse_window_change(dut):
    """MSE_WIN lowered and raised inside a window, and at its first cycle."""
    bench = await open_bench(dut, "test_mse_window_change", SEED + 3, 3000,
                             4.0, mse_win=2)
    addr = bench.regs.addr("MON_CTRL")
    await bench.write(addr, mon_word(bench, 2))
    await run_polling(bench, 300, poll_addresses(bench))

    def window_start(offset):
        """First cycle of a coming window whose cycle start + offset is free."""
        estimator = bench.mse_model()
        start = estimator.results[-1][3] + 1
        win = bench.field_at("MON_CTRL", "MSE_WIN")
        while start + offset < bench.cycle + 4:
            start += 1 << (win(start) + 4)
        return start

    # lowered to 0 in the middle of a 64-cycle window
    await write_at(bench, window_start(30) + 30, addr, mon_word(bench, 0))
    await run_polling(bench, 120, poll_addresses(bench))

    # raised to 3 in the middle of a 16-cycle window
    await write_at(bench, window_start(8) + 8, addr, mon_word(bench, 3))
    await run_polling(bench, 400, poll_addresses(bench))

    # acting in the first cycle of a window, then in its second cycle
    await write_at(bench, window_start(-1) - 1, addr, mon_word(bench, 1))
    await run_polling(bench, 60, poll_addresses(bench))
    await write_at(bench, window_start(0), addr, mon_word(bench, 0))
    await run_polling(bench, 200, poll_addresses(bench))

    estimator, _ = check_mse_snr(bench, 300)
    sizes = [exponent for _, _, exponent, _ in estimator.results]
    dut._log.info(f"window exponents {sizes}")
    bench.expect({4, 5, 6, 7} <= set(sizes), "window sizes closed",
                 "16, 32, 64 and 128 cycles", sorted(set(sizes)))


# =============================================================================
# Levels of the SNR
# =============================================================================
@cocotb.test()
async def test_snr_levels_commit(dut):
    """A commit of new levels between a window's close and its MSE pulse."""
    bench = await open_bench(dut, "test_snr_levels_commit", SEED + 4, 2000,
                             3.0, mse_win=2)
    await bench.write(bench.regs.addr("MON_CTRL"), mon_word(bench, 2))
    await run_polling(bench, 300, poll_addresses(bench))
    estimator = bench.mse_model()
    last = estimator.results[-1][3]
    # the live bank changes at the end of access + 1
    for shift in (2, 5):
        end = last + 64 * (2 + shift)
        access = end + shift - 2
        coef = CoefSet(level=(-500 + 40 * shift, -160, 160, 500 - 40 * shift))
        bench.post_set(coef)
        await bench.idle_apb()
        await write_at(bench, access, bench.regs.addr("CMD"),
                       bench.regs.const("CMD_COMMIT_MASK"))
        await run_polling(bench, 40, poll_addresses(bench))
    await run_polling(bench, 200, poll_addresses(bench))
    check_mse_snr(bench, 100)
    dut._log.info(f"MSE pulses {[r[0] for r in bench.mse_model().results][-8:]}"
                  f", window ends seen at cycle + {ERR_AT_MON} + {MSE_DELAY}")
