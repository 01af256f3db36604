# =============================================================================
# test_cold_start.py : unattended start-up on the lossy channel
# =============================================================================

from dataclasses import replace

import cocotb

from nt_ref import MODE_DFE, MODE_MLSE, RESET_SET
from nt_tb_channel import (COLD_START_CYCLES, COLD_START_RUN, RESET_CYCLES,
                           bring_up, checker_failures, cold_start_failures,
                           finish_figures, host_bring_up_ctrl, new_watch,
                           record_with_model, watch_until)
from nt_tb_ladder import CLASS_BOUNDS, v0_of

RESULTS = "cold_start.json"
SEED = 1101
SER_RATIO_LIMIT = 1.2
BOUNDS = CLASS_BOUNDS[25.0]
DETECTOR = {MODE_DFE: "dfe", MODE_MLSE: "mlse"}


async def bring_up_mlse(bench):
    """The reset set committed in MLSE mode, then the bring-up write.

    The reset set has h2 = 0 and suits both modes. The commit clears the
    preset flag, so the VGA target in force is ADAPT_CTRL.VGA_TARGET, whose
    reset value is the target of the reset set.
    """
    regs = bench.regs
    await bench.start(RESET_CYCLES)
    await bench.commit_set(replace(RESET_SET, mode=MODE_MLSE))
    await bench.write(regs.addr("CTRL"), host_bring_up_ctrl(regs))


def search_failures(bench, mode, v0):
    """Preset search ended by its bound in DFE mode, never active after a commit."""
    reads = [(cycle, bench.regs.get("SEQ_STATUS", "SEARCH", word))
             for cycle, word in bench.polls["SEQ_STATUS"]]
    if mode == MODE_MLSE:
        active = [cycle for cycle, search in reads if search]
        return ([f"SEQ_STATUS.SEARCH clear after the host commit: set in "
                 f"{active[:4]}"] if active else [])
    end = v0 + BOUNDS.search_end
    late = [cycle for cycle, search in reads if search and cycle >= end]
    return ([f"SEQ_STATUS.SEARCH clear from v0 + {BOUNDS.search_end} = {end}: "
             f"set in {late[:4]}"] if late else [])


async def cold_start(dut, name, seed, ppm, mode=MODE_DFE):
    bench, result = new_watch(dut, name, seed, ppm, follow=True)
    if mode == MODE_MLSE:
        await bring_up_mlse(bench)
    else:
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
    v0 = v0_of(bench)
    result.v0 = v0
    result.mode = mode
    record_with_model(bench, result, DETECTOR[mode], RESULTS, name)

    # link-up within the bring-up bound of the 25 dB class, from v0
    link_budget = None if v0 is None else v0 + BOUNDS.link
    failures = cold_start_failures(result, link_budget=link_budget)
    if v0 is None:
        failures.append("first VGA cycle v0 in the closed lane model: none")
    else:
        failures += search_failures(bench, mode, v0)
    failures += checker_failures(result, literal=False)
    if result.errors is not None and (result.model_errors is None or result.ratio is None
                                      or result.ratio > SER_RATIO_LIMIT):
        failures.append(f"host SER after link-up at most {SER_RATIO_LIMIT} times the "
                        f"double-precision receiver on the same samples: "
                        f"{result.errors} against {result.model_errors} errors")
    if failures:
        bench.fail(f"cold start in {DETECTOR[mode].upper()} mode at {ppm:+g} ppm, "
                   f"noise {result.noise} TX units, start "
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


# reset set committed in MLSE mode before SEQ_EN
@cocotb.test()
async def test_cold_start_mlse_0ppm(dut):
    await cold_start(dut, "test_cold_start_mlse_0ppm", SEED + 7, 0.0, MODE_MLSE)


@cocotb.test()
async def test_cold_start_mlse_plus_90ppm(dut):
    await cold_start(dut, "test_cold_start_mlse_plus_90ppm", SEED + 8, 90.0,
                     MODE_MLSE)
