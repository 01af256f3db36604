# =============================================================================
# test_ser.py : lossy-channel SER against the double-precision receiver
# =============================================================================

import time

import cocotb
import numpy as np

from nt_floatrx import CTLE_CODE, NOISE, VGA_CODE, FloatRx, best_setting, echo_channel
from nt_ref import Lane
from nt_tb import N_SYM
from nt_tb_channel import (WORD_ERROR_LIMIT, ChannelBench, bit_pairs, record)

RESULTS = "ser.json"
SEED = 907
SYMBOLS = 2_000_000
WORDS = SYMBOLS // N_SYM
RESET_CYCLES = 3
SETTLE_CYCLES = 48          # commit plus FFE history before counting
SER_RATIO_LIMIT = 1.2
FLOAT_SEARCH = 2048


def float_errors(bench, receiver, samples, first, host):
    """Errors of a double-precision receiver over the counted host symbols."""
    decisions = receiver.detect_dfe(samples) if bench.mode == "dfe" \
        else receiver.detect_mlse(samples)
    line = bench.tx.symbol_log().astype(np.int64)
    float_offset = RESET_CYCLES * N_SYM
    probe = decisions[first - float_offset:first - float_offset + N_SYM]
    probe_errors = int(np.count_nonzero(probe != line[first:first + N_SYM]))
    bench.expect(probe_errors <= WORD_ERROR_LIMIT,
                 "double-precision decisions aligned to the far-end symbols",
                 f"at most {WORD_ERROR_LIMIT} errors", probe_errors)
    window = decisions[first - float_offset:first - float_offset + len(host)]
    bench.expect(len(window) == len(host), "double-precision decisions available",
                 len(host), len(window))
    return int(np.count_nonzero(window != line[first:first + len(host)]))


def model_mismatch(bench):
    """The kept ADC words through the lane model, against the host words.

    Returns the number of host words compared and the first difference as
    (cycle, symbol, expected, seen), or None.
    """
    lane = Lane(keep_records=False)
    expected = {}
    for cycle, word in enumerate(bench.adc_words):
        out = lane.step(adc=word, live=bench.banks.live_at(cycle))
        if out.rx_valid:
            expected[cycle] = bit_pairs(out.rx_bits)
    seen = {cycle: symbols for cycle, _, symbols in bench.rx_words}
    for cycle in sorted(set(expected) | set(seen)):
        if cycle not in expected or cycle not in seen:
            return len(seen), (cycle, None, cycle in expected, cycle in seen)
        if not np.array_equal(expected[cycle], seen[cycle]):
            symbol = int(np.flatnonzero(expected[cycle] != seen[cycle])[0])
            return len(seen), (cycle, symbol, int(expected[cycle][symbol]),
                               int(seen[cycle][symbol]))
    return len(seen), None


async def ser_run(dut, name, mode, seed, dfe_taps=1, channel=None, noise=None,
                  one_tap_bound=False):
    """Hardware SER within SER_RATIO_LIMIT of the receiver with its tap counts.

    With one_tap_bound the hardware SER must also lie below that of the
    one-tap double-precision receiver solved at the same sampling phase.
    """
    bench = ChannelBench(dut, name, seed, max_cycles=WORDS + 400, mode=mode,
                         noise=noise, dfe_taps=dfe_taps, channel=channel)
    bench.keep_adc = True
    await bench.start(RESET_CYCLES)
    regs = bench.regs

    # committed set, CDR off, ADC phase fixed at the model's optimum
    committed = bench.committed_set()
    await bench.commit_set(committed)
    await bench.write(regs.addr("CTRL"), regs.put("CTRL", "TX_SRC", 3, 0))
    start = bench.cycle + SETTLE_CYCLES
    while bench.cycle < start - 1:
        await bench.step()
    counted_from = len(bench.rx_words)
    while len(bench.rx_words) - counted_from < WORDS:
        await bench.step()
    rate = bench.rate()

    codes = np.asarray(bench.pi_codes[start:])
    bench.expect(not codes.any(), "o_pi_code with CTRL.CDR_EN clear", 0,
                 int(codes[np.flatnonzero(codes)[0]]) if codes.any() else 0)
    ctle = int(dut.o_ctle_code.value)
    bench.expect(ctle == 8, "o_ctle_code of the committed set", 8, ctle)

    # hardware errors against the far-end PRBS-31
    words = bench.rx_words[counted_from:counted_from + WORDS]
    reference = bench.reference
    cycle, index, symbols = words[0]
    offset, count = reference.align(symbols, index, RESET_CYCLES * N_SYM)
    if reference.offset is None:
        bench.fail(f"alignment of host word at cycle {cycle} to the far-end PRBS-31",
                   f"at most {WORD_ERROR_LIMIT} symbol errors", count)
    host = np.concatenate([entry[2] for entry in words])
    first = index + reference.offset
    sent = reference.sent(first + len(host))[first:first + len(host)]
    hw_errors = int(np.count_nonzero(host != sent))
    bad_words = int(np.count_nonzero(
        (host != sent).reshape(-1, N_SYM).sum(axis=1) > WORD_ERROR_LIMIT))

    # double-precision receiver on the same ADC samples
    started = time.monotonic()
    samples = np.concatenate(bench.adc_words).astype(float)
    model_errors = float_errors(bench, FloatRx(bench.setting), samples, first, host)
    one_tap_errors = None
    if one_tap_bound:
        one_tap = best_setting(bench.channel, CTLE_CODE, VGA_CODE,
                               phases=[bench.setting["phase"]], dfe_taps=1)
        one_tap_errors = float_errors(bench, FloatRx(one_tap), samples, first, host)
    compared, mismatch = model_mismatch(bench)
    model_seconds = time.monotonic() - started

    hw_ser = hw_errors / len(host)
    float_ser = model_errors / len(host)
    ratio = hw_ser / float_ser if model_errors else float("inf")
    summary = {"mode": mode, "dfe_taps": bench.setting["dfe_taps"],
               "symbols": len(host), "noise_rms": bench.channel.noise_rms,
               "echo_gain": bench.channel.echo_gain, "pi_code": bench.pi_optimum,
               "h1": committed.h1, "h2": committed.h2, "hw_errors": hw_errors,
               "float_errors": model_errors, "hw_ser": hw_ser, "float_ser": float_ser,
               "ratio": ratio, "one_tap_float_errors": one_tap_errors,
               "misaligned_words": bad_words, "model_words": compared,
               "model_mismatch": mismatch,
               "cycles_per_second": round(rate, 1),
               "model_seconds": round(model_seconds, 1)}
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")

    taps = bench.setting["dfe_taps"]
    bench.expect(mismatch is None and compared >= WORDS,
                 f"host words against the lane model (cycle, symbol, expected, "
                 f"seen) over {compared} words", "no difference", mismatch)
    bench.expect(model_errors > 0, f"double-precision {mode.upper()} errors on "
                 f"{len(host)} symbols", "some, for a ratio", 0)
    bench.expect(ratio <= SER_RATIO_LIMIT,
                 f"{mode.upper()} hardware SER over the double-precision model "
                 f"({taps} DFE tap{'s' if taps > 1 else ''})",
                 f"at most {SER_RATIO_LIMIT} (model {model_errors} errors, "
                 f"SER {float_ser:.3g})",
                 f"{ratio:.3f} ({hw_errors} errors, SER {hw_ser:.3g})")
    if one_tap_bound:
        bench.expect(hw_errors < one_tap_errors,
                     "two-tap hardware errors below the one-tap double-precision "
                     "receiver on the same samples",
                     f"fewer than {one_tap_errors}", hw_errors)


@cocotb.test()
async def test_ser_dfe(dut):
    """Two-tap set against the receiver with 24 FFE and two DFE taps."""
    await ser_run(dut, "test_ser_dfe", "dfe", SEED, dfe_taps=2)


@cocotb.test()
async def test_ser_dfe_one_tap(dut):
    """Set with h2 = 0 against the one-tap receiver at its own noise."""
    await ser_run(dut, "test_ser_dfe_one_tap", "dfe", SEED, dfe_taps=1,
                  noise=NOISE["dfe"])


@cocotb.test()
async def test_ser_mlse(dut):
    await ser_run(dut, "test_ser_mlse", "mlse", SEED + 1)


@cocotb.test()
async def test_ser_echo_dfe(dut):
    """Strong second post-cursor: two-tap hardware below the one-tap receiver."""
    await ser_run(dut, "test_ser_echo_dfe", "dfe", SEED + 3, dfe_taps=2,
                  channel=echo_channel(), one_tap_bound=True)
