# =============================================================================
# test_rate_seam.py : host traffic across rate changes in the seam harness
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 4
N_SYM = 4
DAC_W = 7
TX_LATENCY = 3
CYCLES = 20000
NOMINAL = {0b00: -3, 0b01: -1, 0b11: 1, 0b10: 3}


def dac_codes(word):
    codes = []
    for n in range(N_SYM):
        code = (word >> (DAC_W * n)) & ((1 << DAC_W) - 1)
        codes.append(code - (1 << DAC_W) if code >> (DAC_W - 1) else code)
    return codes


@cocotb.test()
async def test_rate_changes_under_traffic(dut):
    """Rate requests in every phase of a change, with resets, against a scoreboard."""
    rng = np.random.default_rng(4501)
    dut.i_rst_n.value = 0
    dut.i_rate_request.value = 0
    dut.i_tx_valid.value = 0
    dut.i_tx_data.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    # cycle -> (bits, rate) of every word taken, cleared by a block reset
    taken = {}
    changes = 0
    words_checked = 0
    busy_before = 0
    request = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.i_clk)
        in_reset = cycle < 3 or rng.random() < 0.001
        dut.i_rst_n.value = 0 if in_reset else 1
        if in_reset:
            request = 0
        elif rng.random() < 0.02:
            request ^= 1
        dut.i_rate_request.value = request
        dut.i_tx_valid.value = int(rng.random() < 0.9)
        dut.i_tx_data.value = int(rng.integers(0, 1 << (2 * N_SYM)))

        # the values of this cycle, after the inputs have settled
        await ReadOnly()
        rate = int(dut.o_rate.value)
        busy = int(dut.o_busy.value)
        changes += int(busy and not busy_before)
        busy_before = busy
        active = N_SYM if rate else N_SYM // 2
        if in_reset:
            taken.clear()
        elif int(dut.i_tx_valid.value) and int(dut.o_tx_ready.value):
            assert not busy, f"cycle {cycle}: word taken during a rate change"
            taken[cycle] = (int(dut.i_tx_data.value), rate)
        sent = taken.pop(cycle - TX_LATENCY, None)
        if sent is not None:
            bits, sent_rate = sent
            assert rate == sent_rate, f"cycle {cycle}: word of rate {sent_rate} sent in rate {rate}"
            codes = dac_codes(int(dut.o_dac_data.value))
            expected = [NOMINAL[(bits >> (2 * n)) & 3] for n in range(N_SYM)]
            assert codes[:active] == expected[:active], f"cycle {cycle}: {codes} for {expected}"
            words_checked += 1
        # a word more than TX_LATENCY cycles old was lost
        assert all(when > cycle - TX_LATENCY for when in taken), f"cycle {cycle}: word lost"
    await RisingEdge(dut.i_clk)
    dut._log.info("%d rate changes, %d words checked", changes, words_checked)
    assert changes > 100 and words_checked > 10000
