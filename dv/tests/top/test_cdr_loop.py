# =============================================================================
# test_cdr_loop.py : CDR loop closed through the channel models
# =============================================================================

import cocotb

from nt_tb_channel import (LOCK_BUDGET, PI_STEPS, acquire, check_locked_run,
                           record)

RESULTS = "cdr_loop.json"
SEED = 811
WRAP_ERROR = 32


async def locked_run(dut, name, seed, ppm, start_error=16):
    bench, result = await acquire(dut, name, seed, ppm, start_error)
    summary = result.summary()
    summary["cycles_per_second"] = round(result.rate, 1)
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")
    check_locked_run(bench, result, wrap_expected=ppm != 0)
    return result


# -----------------------------------------------------------------------------
# Offsets inside the tracking range
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_lock_0ppm(dut):
    await locked_run(dut, "test_lock_0ppm", SEED, 0.0)


@cocotb.test()
async def test_lock_plus_50ppm(dut):
    await locked_run(dut, "test_lock_plus_50ppm", SEED + 1, 50.0)


@cocotb.test()
async def test_lock_minus_50ppm(dut):
    await locked_run(dut, "test_lock_minus_50ppm", SEED + 2, -50.0)


@cocotb.test()
async def test_lock_plus_90ppm(dut):
    await locked_run(dut, "test_lock_plus_90ppm", SEED + 3, 90.0)


@cocotb.test()
async def test_lock_minus_90ppm(dut):
    await locked_run(dut, "test_lock_minus_90ppm", SEED + 4, -90.0)


# -----------------------------------------------------------------------------
# Half-UI start error across the wrap
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_wrap_start_90ppm(dut):
    # the optimum sits at code 96 (and 32), so code 0 starts half a UI away
    result = await locked_run(dut, "test_wrap_start_90ppm", SEED + 5, 90.0,
                              start_error=WRAP_ERROR)
    assert result.wraps > 0, (
        f"test_wrap_start_90ppm: PI code wraps while the loop runs: "
        f"expected at least one, seen {result.wraps}")


# -----------------------------------------------------------------------------
# Offsets beyond the one-step limit
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_lock_plus_200ppm(dut):
    await locked_run(dut, "test_lock_plus_200ppm", SEED + 6, 200.0)


@cocotb.test()
async def test_lock_minus_200ppm(dut):
    await locked_run(dut, "test_lock_minus_200ppm", SEED + 7, -200.0)
