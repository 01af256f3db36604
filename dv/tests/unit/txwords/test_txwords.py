# =============================================================================
# test_txwords.py : random host traffic through the transmit word harness
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_NS = 4
N_SYM = 4
CYCLES = 20000
TAP_MIN = -32
TAP_MAX = 31


def draw_config(dut, rng):
    dut.i_rate.value = int(rng.integers(0, 2))
    dut.i_precode.value = int(rng.integers(0, 2))
    for name in ("i_fir_pre", "i_fir_main", "i_fir_post1", "i_fir_post2"):
        getattr(dut, name).value = int(rng.integers(TAP_MIN, TAP_MAX + 1)) & 0x3F


@cocotb.test()
async def test_random_traffic(dut):
    """Gaps, resets, and rates and configurations changed in reset, checked by the SVA."""
    rng = np.random.default_rng(4101)
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    dut.i_tx_valid.value = 0
    dut.i_tx_data.value = 0
    dut.i_clr_cnt.value = 0
    draw_config(dut, rng)
    offer = 0.8
    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        in_reset = cycle < 3 or rng.random() < 0.002
        dut.i_rst_n.value = 0 if in_reset else 1
        if in_reset:
            draw_config(dut, rng)
            offer = float(rng.choice([0.2, 0.8, 1.0]))
        dut.i_tx_valid.value = int(rng.random() < offer)
        dut.i_tx_data.value = int(rng.integers(0, 1 << (2 * N_SYM)))
        dut.i_clr_cnt.value = int(rng.random() < 0.01)
    await RisingEdge(dut.i_clk)
