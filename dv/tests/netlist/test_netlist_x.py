# =============================================================================
# test_netlist_x.py : reset of the netlist from an unknown state
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from nt_ref import N_SYM
from nt_regmap import RegMap

CLOCK_NS = 4
RESET_CYCLES = 3
RUN_CYCLES = 60
SEED = 801

# Outputs that must be known in every cycle once reset has been seen
CONTROL = ("o_tx_ready", "o_rx_valid", "o_link_up", "o_irq", "o_pready",
           "o_pslverr", "o_pi_code", "o_vga_code", "o_ctle_code", "o_rate")
# o_rate low is R106, the rate in force after reset
LOW_IN_RESET = ("o_tx_ready", "o_pready", "o_rx_valid", "o_link_up", "o_irq",
                "o_rate")


def unknown(dut, names):
    return [name for name in names
            if not getattr(dut, name).value.is_resolvable]


async def cycle_start(dut):
    """Falling edge, where the bench drives the inputs of the next edge."""
    await FallingEdge(dut.i_clk)


@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output known from the first reset edge on."""
    rng = np.random.default_rng(SEED)
    regs = RegMap()

    # Only the inputs are driven, and every register of the netlist is X
    dut.i_rst_n.value = 0
    dut.i_adc_data.value = 0
    dut.i_tx_data.value = 0
    dut.i_tx_valid.value = 0
    for name in ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata",
                 "i_pstrb", "i_pprot"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())

    # The clock starts high from X, which is no rising edge for the flops,
    # so reset begins with the first edge from low to high
    await FallingEdge(dut.i_clk)

    # reset, outputs checked after every reset edge
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.i_clk)
        await cycle_start(dut)
        dut.i_rst_n.value = int(cycle == RESET_CYCLES - 1)
        await ReadOnly()
        missing = unknown(dut, CONTROL)
        assert not missing, f"reset cycle {cycle}: unknown {missing}"
        high = [name for name in LOW_IN_RESET if getattr(dut, name).value != 0]
        assert not high, f"reset cycle {cycle}: not low in reset {high}"

    # random ADC and host words after reset
    unknown_rx = 0
    unknown_dac = 0
    for cycle in range(RUN_CYCLES):
        await cycle_start(dut)
        samples = rng.integers(-128, 128, N_SYM)
        dut.i_adc_data.value = sum((int(value) & 0xFF) << (8 * index)
                                   for index, value in enumerate(samples))
        dut.i_tx_valid.value = 1
        dut.i_tx_data.value = sum(int(bit) << index for index, bit in
                                  enumerate(rng.integers(0, 2, 2 * N_SYM)))
        await ReadOnly()
        missing = unknown(dut, CONTROL)
        assert not missing, f"cycle {cycle} after reset: unknown {missing}"
        if dut.o_rx_valid.value == 1 and not dut.o_rx_data.value.is_resolvable:
            unknown_rx += 1
        if not dut.o_dac_data.value.is_resolvable:
            unknown_dac += 1
    dut._log.info("cycles with an unknown DAC word: %d of %d", unknown_dac,
                  RUN_CYCLES)
    assert unknown_rx == 0, f"{unknown_rx} valid host words with unknown bits"

    # one APB read of CTRL, which holds its reset value (no wait states)
    await cycle_start(dut)
    dut.i_tx_valid.value = 0
    dut.i_paddr.value = regs.addr("CTRL")
    dut.i_psel.value = 1
    await cycle_start(dut)
    dut.i_penable.value = 1
    await ReadOnly()
    assert dut.o_pready.value == 1, "o_pready low in the access phase"
    assert dut.o_prdata.value.is_resolvable, "unknown APB read data"
    data = int(dut.o_prdata.value)
    assert data == 0, f"CTRL read {data:#x}, reset value 0"
    await cycle_start(dut)
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    await RisingEdge(dut.i_clk)
