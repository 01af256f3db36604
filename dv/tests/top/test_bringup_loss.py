# =============================================================================
# test_bringup_loss.py : unattended start-up on 15 and 20 dB channels
# =============================================================================

import cocotb

from nt_tb_link import cold_start_case

RESULTS = "bringup_loss.json"


@cocotb.test()
@cold_start_case(RESULTS, 20.0, 0.0)
async def test_bringup_loss_20db_0ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 20.0, 90.0)
async def test_bringup_loss_20db_plus_90ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 20.0, -90.0)
async def test_bringup_loss_20db_minus_90ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 15.0, 0.0)
async def test_bringup_loss_15db_0ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 15.0, 90.0)
async def test_bringup_loss_15db_plus_90ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 15.0, -90.0)
async def test_bringup_loss_15db_minus_90ppm(dut):
    ...
