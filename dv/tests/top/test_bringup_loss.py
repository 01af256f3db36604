# =============================================================================
# test_bringup_loss.py : unattended start-up on 15 and 20 dB channels
# =============================================================================

import cocotb

from nt_tb_channel import (COLD_START_CYCLES, COLD_START_RUN, ColdStart,
                           bring_up, cold_start_failures, finish_figures,
                           record, watch_until)
from nt_tb_link import hang_failures, link_failures, new_loss_watch

RESULTS = "bringup_loss.json"
SEEDS = {0.0: 1101, 90.0: 1104, -90.0: 1105}


async def bringup_loss(dut, name, loss_db, ppm):
    seed = SEEDS[ppm]
    end = COLD_START_RUN
    bench = new_loss_watch(dut, name, seed, ppm, loss_db, end + 4000)
    result = ColdStart(ppm, bench.channel.noise_rms, bench.phase)
    await bring_up(bench)

    # the whole run, lock or not, so that a late link-up is judged too
    await watch_until(bench, result, end, check_delay=None)
    finish_figures(bench, result)
    failures = cold_start_failures(result, COLD_START_CYCLES)
    invariant, lane, model = link_failures(bench, bench.stream)
    failures += invariant
    failures += hang_failures(bench, end)

    result.loss_db = loss_db
    result.link_errors = lane
    result.link_model_errors = model
    result.spans = str([span.summary() for span in bench.stream.spans][:12])
    summary = result.summary()
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")
    if failures:
        bench.fail(f"cold start on the {loss_db:g} dB channel at {ppm:+g} ppm, noise "
                   f"{result.noise} TX units, start phase {result.start_phase:.3f} UI",
                   "every criterion", "; ".join(failures))


@cocotb.test()
async def test_bringup_loss_20db_0ppm(dut):
    await bringup_loss(dut, "test_bringup_loss_20db_0ppm", 20.0, 0.0)


@cocotb.test()
async def test_bringup_loss_20db_plus_90ppm(dut):
    await bringup_loss(dut, "test_bringup_loss_20db_plus_90ppm", 20.0, 90.0)


@cocotb.test()
async def test_bringup_loss_20db_minus_90ppm(dut):
    await bringup_loss(dut, "test_bringup_loss_20db_minus_90ppm", 20.0, -90.0)


@cocotb.test()
async def test_bringup_loss_15db_0ppm(dut):
    await bringup_loss(dut, "test_bringup_loss_15db_0ppm", 15.0, 0.0)


@cocotb.test()
async def test_bringup_loss_15db_plus_90ppm(dut):
    await bringup_loss(dut, "test_bringup_loss_15db_plus_90ppm", 15.0, 90.0)


@cocotb.test()
async def test_bringup_loss_15db_minus_90ppm(dut):
    await bringup_loss(dut, "test_bringup_loss_15db_minus_90ppm", 15.0, -90.0)
