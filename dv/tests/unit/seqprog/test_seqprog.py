# =============================================================================
# test_seqprog.py : random loop status through the sequencer progress harness
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_NS = 4
CYCLES = 60000


class Flag:
    """A status input that holds its level for random spells."""

    def __init__(self, rng, high, mean_spell):
        self.rng = rng
        self.high = high
        self.mean_spell = mean_spell
        self.value = 1
        self.left = 0

    def step(self):
        if self.left == 0:
            self.value = int(self.rng.random() < self.high)
            self.left = int(self.rng.geometric(1.0 / self.mean_spell))
        self.left -= 1
        return self.value


@cocotb.test()
async def test_random_status(dut):
    """Signal, lock and divergence in random spells, with restarts and resets."""
    rng = np.random.default_rng(4301)
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    flags = {
        "i_sig_det": Flag(rng, 0.9, 800),
        "i_loop_lock": Flag(rng, 0.8, 300),
        "i_cdr_lock": Flag(rng, 0.7, 300),
        "i_diverged": Flag(rng, 0.1, 50),
        "i_vga_settled": Flag(rng, 0.5, 100),
        "i_mse_valid": Flag(rng, 0.2, 2),
        "i_preset": Flag(rng, 0.8, 6000),
        "i_search_en": Flag(rng, 0.8, 6000),
    }
    for name in ("i_restart", "i_clear", "i_manual_cdr_en", "i_manual_track",
                 "i_manual_adapt", "i_manual_slice"):
        getattr(dut, name).value = 0
    dut.i_enable.value = 1
    dut.i_max_rollback.value = 3
    dut.i_search_tries.value = 1
    dut.i_mse.value = 0
    dut.i_mse_limit.value = 4096
    dut.i_mse_win.value = 0
    dut.i_lock_win.value = 0
    dut.i_sd_win.value = 0
    dut.i_small_timeouts.value = int(rng.integers(0, 16))
    dut.i_profile.value = int(rng.integers(0, 1 << 63))
    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0 if cycle < 3 or rng.random() < 0.0002 else 1
        for name, flag in flags.items():
            getattr(dut, name).value = flag.step()
        dut.i_restart.value = int(rng.random() < 0.0005)
        dut.i_clear.value = int(rng.random() < 0.001)
        dut.i_mse.value = int(rng.integers(0, 8192))
        if rng.random() < 0.002:
            dut.i_small_timeouts.value = int(rng.integers(0, 16))
            dut.i_profile.value = int(rng.integers(0, 1 << 63))
            dut.i_max_rollback.value = int(rng.integers(0, 5))
            dut.i_search_tries.value = int(rng.integers(0, 4))
    await RisingEdge(dut.i_clk)
