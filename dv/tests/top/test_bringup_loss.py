# =============================================================================
# test_bringup_loss.py : unattended start-up on 15 and 20 dB channels
# =============================================================================

import cocotb

from nt_tb_link import loss_cold_start

RESULTS = "bringup_loss.json"


async def bringup_loss(dut, name, loss_db, ppm):
    await loss_cold_start(dut, name, loss_db, ppm, RESULTS)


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
