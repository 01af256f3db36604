# =============================================================================
# test_fault_campaign_d.py : fault campaign, run d
# =============================================================================

import cocotb

from nt_tb_adapt import run_campaign

SEED = 914


# Injections of run d in dv/tests/cases/fault_campaign.txt, at
# -90 ppm
@cocotb.test()
async def test_fault_campaign_d(dut):
    await run_campaign(dut, "d", SEED)
