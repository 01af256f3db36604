# =============================================================================
# test_fault_campaign_b.py : fault campaign, run b
# =============================================================================

import cocotb

from nt_tb_adapt import run_campaign

SEED = 912


# Injections of run b in dv/tests/cases/fault_campaign.txt, at
# 0 ppm, with a signal loss during the rollback of the one before
@cocotb.test()
async def test_fault_campaign_b(dut):
    await run_campaign(dut, "b", SEED)
