# =============================================================================
# test_fault_campaign_e.py : fault campaign, run e
# =============================================================================

import cocotb

from nt_tb_adapt import run_campaign

# the seed of run c, so the cold start is the one in which the injection
# was drawn
SEED = 913


# Injection of run e in dv/tests/cases/fault_campaign.txt, at +90 ppm
@cocotb.test()
async def test_fault_campaign_e(dut):
    await run_campaign(dut, "e", SEED)
