# =============================================================================
# test_fault_campaign_f.py : fault campaign, offset runs f to i
# =============================================================================

import cocotb

from nt_tb_adapt import run_campaign

SEEDS = {"f": 915, "g": 916, "h": 917, "i": 918}


# Runs f to i of dv/tests/cases/fault_campaign.txt, each a cold start from the
# reset set and a forced step of one tap once the lane has settled
@cocotb.test()
async def test_fault_campaign_f(dut):
    await run_campaign(dut, "f", SEEDS["f"])


@cocotb.test()
async def test_fault_campaign_g(dut):
    await run_campaign(dut, "g", SEEDS["g"])


@cocotb.test()
async def test_fault_campaign_h(dut):
    await run_campaign(dut, "h", SEEDS["h"])


@cocotb.test()
async def test_fault_campaign_i(dut):
    await run_campaign(dut, "i", SEEDS["i"])
