# =============================================================================
# test_cold_start.py : unattended start-up on the lossy channel
# =============================================================================

import cocotb

from nt_tb_channel import (COLD_START_CYCLES, COLD_START_RUN, bring_up,
                           checker_failures, cold_start_failures,
                           finish_figures, new_watch, record_with_model,
                           watch_until)

RESULTS = "cold_start.json"
SEED = 1101
SER_RATIO_LIMIT = 1.2


async def cold_start(dut, name, seed, ppm):
    bench, result = new_watch(dut, name, seed, ppm, follow=True)
    await bring_up(bench)

    # lock must come inside the budget, so a run without it stops there
    await watch_until(bench, result, COLD_START_CYCLES, keep_adc=True)
    locked = any(value for _, value in bench.field_series("STATUS", "CDR_LOCK"))
    if locked:
        await watch_until(bench, result, COLD_START_RUN, keep_adc=True)
    live = await bench.live_set()
    result.integrator = await bench.integrator()
    result.live = str(live)
    finish_figures(bench, result)

    # double-precision receiver on the samples of the checked span
    record_with_model(bench, result, "dfe", RESULTS, name)

    failures = cold_start_failures(result)
    failures += checker_failures(result, literal=False)
    if result.errors is not None and (result.model_errors is None or result.ratio is None
                                      or result.ratio > SER_RATIO_LIMIT):
        failures.append(f"host SER after link-up at most {SER_RATIO_LIMIT} times the "
                        f"double-precision receiver on the same samples: "
                        f"{result.errors} against {result.model_errors} errors")
    if failures:
        bench.fail(f"cold start at {ppm:+g} ppm, noise {result.noise} TX units, start "
                   f"phase {result.start_phase:.3f} UI", "every criterion",
                   "; ".join(failures))


@cocotb.test()
async def test_cold_start_0ppm(dut):
    await cold_start(dut, "test_cold_start_0ppm", SEED, 0.0)


@cocotb.test()
async def test_cold_start_plus_50ppm(dut):
    await cold_start(dut, "test_cold_start_plus_50ppm", SEED + 1, 50.0)


@cocotb.test()
async def test_cold_start_minus_50ppm(dut):
    await cold_start(dut, "test_cold_start_minus_50ppm", SEED + 2, -50.0)


@cocotb.test()
async def test_cold_start_plus_90ppm(dut):
    await cold_start(dut, "test_cold_start_plus_90ppm", SEED + 3, 90.0)


@cocotb.test()
async def test_cold_start_minus_90ppm(dut):
    await cold_start(dut, "test_cold_start_minus_90ppm", SEED + 4, -90.0)


# the one-step limit of the PI code caps tracking at 97.7 ppm
@cocotb.test()
async def test_cold_start_plus_200ppm(dut):
    await cold_start(dut, "test_cold_start_plus_200ppm", SEED + 5, 200.0)


@cocotb.test()
async def test_cold_start_minus_200ppm(dut):
    await cold_start(dut, "test_cold_start_minus_200ppm", SEED + 6, -200.0)
