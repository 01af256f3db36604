# =============================================================================
# test_fault_campaign_c.py : fault campaign, run c
# =============================================================================

import cocotb

from nt_tb_adapt import run_campaign

SEED = 913


# Injections of run c in dv/tests/cases/fault_campaign.txt, at
# +90 ppm
@cocotb.test()
async def test_fault_campaign_c(dut):
    await run_campaign(dut, "c", SEED)
