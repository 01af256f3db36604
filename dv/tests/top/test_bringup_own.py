# =============================================================================
# test_bringup_own.py : start-up on 15 and 20 dB channels from their own set
# =============================================================================

import cocotb

from nt_tb_link import cold_start_case

RESULTS = "bringup_own.json"


@cocotb.test()
@cold_start_case(RESULTS, 20.0, 0.0, own_set=True)
async def test_bringup_own_20db_0ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 20.0, 90.0, own_set=True)
async def test_bringup_own_20db_plus_90ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 20.0, -90.0, own_set=True)
async def test_bringup_own_20db_minus_90ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 15.0, 0.0, own_set=True)
async def test_bringup_own_15db_0ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 15.0, 90.0, own_set=True)
async def test_bringup_own_15db_plus_90ppm(dut):
    ...


@cocotb.test()
@cold_start_case(RESULTS, 15.0, -90.0, own_set=True)
async def test_bringup_own_15db_minus_90ppm(dut):
    ...
