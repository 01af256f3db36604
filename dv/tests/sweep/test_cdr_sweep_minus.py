# =============================================================================
# test_cdr_sweep_minus.py : largest negative clock offset that the CDR loop holds
# =============================================================================

import cocotb

from nt_sweep_points import Sweep

SWEEP = Sweep(-1)


@cocotb.test()
async def test_sweep_minus_020ppm(dut):
    await SWEEP.point(dut, 20)


@cocotb.test()
async def test_sweep_minus_040ppm(dut):
    await SWEEP.point(dut, 40)


@cocotb.test()
async def test_sweep_minus_060ppm(dut):
    await SWEEP.point(dut, 60)


@cocotb.test()
async def test_sweep_minus_080ppm(dut):
    await SWEEP.point(dut, 80)


@cocotb.test()
async def test_sweep_minus_090ppm(dut):
    await SWEEP.point(dut, 90)


@cocotb.test()
async def test_sweep_minus_095ppm(dut):
    await SWEEP.point(dut, 95)


@cocotb.test()
async def test_sweep_minus_097ppm(dut):
    await SWEEP.point(dut, 97)


@cocotb.test()
async def test_sweep_minus_100ppm(dut):
    await SWEEP.point(dut, 100)


@cocotb.test()
async def test_sweep_minus_120ppm(dut):
    await SWEEP.point(dut, 120)


@cocotb.test()
async def test_sweep_minus_figure(dut):
    SWEEP.figure(dut)
