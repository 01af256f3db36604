# =============================================================================
# test_seam.py : random detector mode changes through the seam harness
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_NS = 4
CYCLES = 20000
N_SYM = 8


@cocotb.test()
async def test_random_mode_changes(dut):
    """Single switches, bursts of close changes, resets and both rates, checked by the SVA."""
    rng = np.random.default_rng(4201)
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    dut.i_mode.value = 0
    dut.i_rate.value = 0
    mode = 0
    since_reset = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        in_reset = cycle < 3 or rng.random() < 0.001
        dut.i_rst_n.value = 0 if in_reset else 1
        if in_reset:
            dut.i_rate.value = int(rng.integers(0, 2))
        dut.i_idle_dfe.value = int(rng.integers(0, 1 << N_SYM))
        dut.i_idle_mlse.value = int(rng.integers(0, 1 << N_SYM))
        since_reset = 0 if in_reset else since_reset + 1
        change = 0.3 if (cycle // 500) % 4 == 3 else 0.02
        if rng.random() < change:
            mode ^= 1
        # the reset set is in DFE mode, so the first words after reset are
        if since_reset < 3:
            mode = 0
        dut.i_mode.value = mode
    await RisingEdge(dut.i_clk)
