# =============================================================================
# test_loopback.py : transmit through near-end loopback to host bits
# =============================================================================

from itertools import product

import cocotb
import numpy as np

from nt_ref import (SRC_HOST, SRC_PRBS15, SRC_PRBS31, bits_to_symbols,
                    symbols_to_bits)
from nt_tb import N_SYM, Bench

SEED = 101
SETTLE = 6              # words after a CTRL write before error-free checking
WORDS_PER_CASE = 30


def expected_bits(sent, invert, precode_on):
    gray = bits_to_symbols(sent)
    if invert and precode_on:
        gray = (2 - gray) % 4
    elif invert:
        gray = 3 - gray
    return symbols_to_bits(gray)


def check_error_free(bench, label, first_word, last_word, invert, precode_on):
    checked = 0
    for cycle, index, data in bench.valid_words():
        if index is None or not first_word <= index <= last_word:
            continue
        sent = bench.sent_word(index)
        wanted = expected_bits(sent, invert, precode_on)
        seen = np.unpackbits(np.frombuffer(data.to_bytes(N_SYM // 4, "little"),
                                           dtype=np.uint8),
                             bitorder="little")
        if not np.array_equal(seen, wanted):
            bit = int(np.flatnonzero(seen != wanted)[0])
            bench.fail(f"{label}: host word {index} (cycle {cycle}) bit {bit} "
                       f"against the sent bits", int(wanted[bit]), int(seen[bit]))
        checked += 1
    bench.expect(checked >= last_word - first_word + 1,
                 f"{label}: error-free words checked",
                 last_word - first_word + 1, checked)


@cocotb.test()
async def test_loopback_sources(dut):
    """Host, PRBS-15 and PRBS-31 with precoding and polarity on and off."""
    bench = Bench.deferring(dut, "test_loopback_sources", SEED, max_cycles=1500)

    # host words with occasional gaps, ADC port driven but unused
    def host(cycle):
        return None if bench.rng.random() < 0.08 else bench.random_host()
    bench.tx_source = host
    bench.adc_source = lambda cycle: bench.random_adc()
    await bench.start()
    await bench.commit_loopback_set()

    cases = product((SRC_HOST, SRC_PRBS15, SRC_PRBS31), (0, 1), (0, 1))
    for src, precode_on, invert in cases:
        transfer = await bench.set_ctrl(loopback=1, tx_src=src,
                                        tx_precode=precode_on,
                                        rx_precode=precode_on,
                                        rx_invert=invert)
        change = transfer.access_cycle
        await bench.run(WORDS_PER_CASE)
        label = (f"source {src} precode {precode_on} invert {invert} "
                 f"from cycle {change}")
        last = bench.cycle - 15
        check_error_free(bench, label, change + SETTLE, last, invert,
                         precode_on)
    bench.finish()


@cocotb.test()
async def test_loopback_fir(dut):
    """Random transmit FIR taps through loopback, bit-exact to the model."""
    bench = Bench.deferring(dut, "test_loopback_fir", SEED + 1, max_cycles=900)
    await bench.start()
    await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS31, tx_precode=1,
                         rx_precode=1)
    for _ in range(6):
        taps = bench.rng.integers(-32, 32, 4)
        await bench.set_fir(*(int(tap) for tap in taps))
        await bench.run(int(bench.rng.integers(10, 40)))

    # one FIR at the DAC rails in both directions
    await bench.set_fir(-32, 31, -32, 31)
    await bench.run(24)
    rails = [entry.model.dac for entry in bench.log[-10:]]
    codes = np.concatenate(rails)
    bench.expect(codes.max() == 63 and codes.min() == -64,
                 "DAC codes at both rails", "63 and -64",
                 f"{codes.max()} and {codes.min()}")
    bench.finish()
