# =============================================================================
# test_commit_bank.py : random commits, restores and writes on the banks
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_NS = 4
CYCLES = 20000
PERIOD = 4000


@cocotb.test()
async def test_random_commits(dut):
    """Commits that meet restores, fallbacks and rate changes, checked by the SVA."""
    rng = np.random.default_rng(4401)
    dut.i_rst_n.value = 0
    for name in ("i_rate_request", "i_wr", "i_wr_index", "i_wr_word", "i_commit_req", "i_preset_load",
                 "i_restore", "i_fallback"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    index_count = 1 << len(dut.i_wr_index)
    request = busy = False
    rate = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        # the first half of every period runs on presets, with rare commits
        in_reset = cycle < 3 or cycle % PERIOD < 2 or rng.random() < 0.001
        commit_rate = 0.002 if cycle % PERIOD < PERIOD // 2 else 0.3
        dut.i_rst_n.value = 0 if in_reset else 1
        # a new rate now and then, sometimes again within a change
        if rng.random() < 0.01:
            rate ^= 1
        dut.i_rate_request.value = rate
        dut.i_wr.value = int(rng.random() < 0.3)
        dut.i_wr_index.value = int(rng.integers(0, index_count))
        dut.i_wr_word.value = int(rng.integers(0, 1 << 32))
        request = not request and rng.random() < commit_rate
        dut.i_preset_load.value = int(rng.random() < 0.05)
        dut.i_commit_req.value = int(request)
        command = 0 if busy else int(rng.choice([0, 0, 0, 1, 2]))
        busy = command != 0 and not in_reset
        dut.i_restore.value = int(command == 1)
        dut.i_fallback.value = int(command == 2)
        request = request and not in_reset
    await RisingEdge(dut.i_clk)
