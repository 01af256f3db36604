# =============================================================================
# test_fault_campaign_a.py : fault campaign, run a
# =============================================================================

import cocotb

from nt_tb_adapt import run_campaign

SEED = 911


# Injections of run a in dv/tests/cases/fault_campaign.txt, at
# 0 ppm, with a signal loss during acquisition, a slice held stuck and a
# signal loss during a host commit
@cocotb.test()
async def test_fault_campaign_a(dut):
    await run_campaign(dut, "a", SEED)
