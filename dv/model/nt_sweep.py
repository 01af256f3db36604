#!/usr/bin/env python3
# =============================================================================
# nt_sweep.py : MLSE branch-metric scale and width sweep
# =============================================================================

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from nt_adc import SYMS, capture                                  # noqa: E402
from nt_channel import Channel                                     # noqa: E402
from nt_fartx import FarTx                                         # noqa: E402
from nt_floatrx import (CTLE_CODE, NOISE, PEAK, VGA_CODE, FloatRx,  # noqa: E402
                        operating_point, quantize, round_half_away)

BLOCK = 16
LEVEL_COUNT = 4
Y_MIN, Y_MAX = -512, 511
FFE_SHIFT = 5
A_FRAC = 8
SHIFTS = range(0, 6)
WIDTHS = range(6, 13)


# -----------------------------------------------------------------------------
# Fixed-point lane
# -----------------------------------------------------------------------------
def ffe_fixed(samples, taps):
    """z(j) = sat10(round_half_away(sum c(k) x(j - k) / 32)), zero history."""
    total = np.convolve(np.asarray(samples, np.int64), np.asarray(taps, np.int64))
    total = total[:len(samples)]
    half = 1 << (FFE_SHIFT - 1)
    magnitude = (np.abs(total) + half) >> FFE_SHIFT
    return np.clip(np.sign(total) * magnitude, Y_MIN, Y_MAX)


def expected_values(levels, target):
    """E(p, q) = L(q) + round_half_away(a * L(p) / 256), indexed [p, q]."""
    levels = np.asarray(levels, np.int64)
    feedback = round_half_away(target * levels / 2 ** A_FRAC)
    return levels[None, :] + feedback[:, None]


def branch_metrics(equalized, expected, shift, width):
    """min(((|y - E| + R) >> S)^2, 2^W - 1) for every symbol, shape (n, 4, 4)."""
    distance = np.abs(equalized[:, None, None] - expected[None, :, :])
    rounding = (1 << (shift - 1)) if shift else 0
    scaled = (distance + rounding) >> shift
    return np.minimum(scaled * scaled, (1 << width) - 1).astype(np.int32)


def dfe_fixed(equalized, levels, h1, first=0, chunk=1 << 16):
    """Serial DFE-mode decisions: d(n) counts 2 (y - h1 s(p)) >= L(k-1) + L(k)."""
    levels = np.asarray(levels, np.int64)
    doubled = levels[1:] + levels[:-1]
    feedback = h1 * np.array([-3, -1, 1, 3])
    out = np.empty(len(equalized), dtype=np.int8)
    last = first
    for start in range(0, len(equalized), chunk):
        block = equalized[start:start + chunk]
        candidates = np.stack(
            [np.searchsorted(doubled, 2 * (block - feedback[p]), side="right")
             for p in range(LEVEL_COUNT)], axis=1)
        decided = []
        for row in candidates.tolist():
            last = row[last]
            decided.append(last)
        out[start:start + len(block)] = decided
    return out


# -----------------------------------------------------------------------------
# Block-parallel Viterbi
# -----------------------------------------------------------------------------
def _compose(left, right):
    # (min, +) product over the middle state; a strict compare keeps the
    # lower middle index on ties
    best = left[..., :, 0, None] + right[..., None, 0, :]
    pick = np.zeros(best.shape, dtype=np.int8)
    for middle in range(1, LEVEL_COUNT):
        candidate = left[..., :, middle, None] + right[..., None, middle, :]
        pick[candidate < best] = middle
        best = np.minimum(best, candidate)
    return best, pick


def block_matrices(branch):
    """Block matrices and per-level argmins of (blocks, 16, 4, 4) branches."""
    matrices = branch
    argmins = []
    while matrices.shape[1] > 1:
        matrices, pick = _compose(matrices[:, 0::2], matrices[:, 1::2])
        argmins.append(pick)
    return matrices[:, 0], argmins


def mlse_blocks(branch):
    """Decisions of blocks 1..n-2 from 48-symbol windows.

    branch has shape (blocks * 16, 4, 4). Block b is decided from blocks
    b - 1 (warm-up from equal metrics), b and b + 1 (tail).
    """
    blocks = len(branch) // BLOCK
    matrix, argmins = block_matrices(branch[:blocks * BLOCK].reshape(blocks, BLOCK, 4, 4))

    warm = matrix[:-2].min(axis=1)
    middle = matrix[1:-1]
    tail = matrix[2:]
    inner = warm[:, :, None] + middle
    block_end = inner.min(axis=1)
    start_pick = inner.argmin(axis=1)
    outer = block_end[:, :, None] + tail
    window_end = outer.min(axis=1)
    end_pick = outer.argmin(axis=1)

    count = len(middle)
    rows = np.arange(count)
    best = window_end.argmin(axis=1)
    last = end_pick[rows, best]
    first = start_pick[rows, last]

    path = np.zeros((count, BLOCK + 1), dtype=np.int64)
    path[:, 0] = first
    path[:, BLOCK] = last
    length = BLOCK
    for pick in reversed(argmins):
        half = length // 2
        for segment in range(BLOCK // length):
            low = segment * length
            path[:, low + half] = pick[1:-1][rows, segment, path[:, low], path[:, low + length]]
        length = half
    return path[:, 1:].reshape(-1)


def mlse_fixed(equalized, expected, shift, width, chunk_blocks=8192):
    """Block-parallel decisions for every symbol from 16 to the last full window."""
    blocks = len(equalized) // BLOCK
    out = np.zeros(len(equalized), dtype=np.int8)
    for start in range(1, blocks - 1, chunk_blocks):
        stop = min(start + chunk_blocks, blocks - 1)
        segment = equalized[(start - 1) * BLOCK:(stop + 1) * BLOCK]
        branch = branch_metrics(segment, expected, shift, width)
        out[start * BLOCK:stop * BLOCK] = mlse_blocks(branch)
    return out


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def lane_run(mode, symbols, seed, noise=None, peak=PEAK):
    """Samples, sent symbols, float setting and quantized codes for a mode."""
    channel, setting, pi_code = operating_point(mode, noise)
    words = -(-symbols // SYMS) + 4
    tx = FarTx("prbs31", seed=seed)
    samples = capture(channel, tx, words, pi_code, VGA_CODE, CTLE_CODE, seed=seed)
    sent = tx.symbol_log()[:len(samples)]
    return samples, sent, setting, pi_code, quantize(setting, peak)


def count_errors(decided, sent, symbols):
    # skip two words of start-up; the last windows lie past the count
    window = slice(2 * SYMS, 2 * SYMS + symbols)
    return int(np.sum(decided[window] != sent[window]))


def summary(mode, noise, pi_code, setting, codes):
    return {
        "mode": mode,
        "noise": NOISE[mode] if noise is None else noise,
        "pi_code": pi_code,
        "main": int(setting["main"]),
        "snr_db": round(float(setting["snr_db"]), 3),
        "codes": {key: np.asarray(value).tolist() for key, value in codes.items()},
    }


def dfe_point(symbols, seed, noise=None, peak=PEAK):
    """Float and fixed-point SER at the DFE-mode noise level."""
    samples, sent, setting, pi_code, codes = lane_run("dfe", symbols, seed, noise, peak)
    float_rx = FloatRx(setting)
    equalized = ffe_fixed(samples, codes["ffe"])[codes["main"]:]
    result = summary("dfe", noise, pi_code, setting, codes)
    result.update(
        symbols=symbols,
        float_dfe=count_errors(float_rx.detect_dfe(samples), sent, symbols),
        fixed_dfe=count_errors(dfe_fixed(equalized, codes["levels"], codes["h1"]),
                               sent, symbols),
        float_mlse=count_errors(float_rx.detect_mlse(samples), sent, symbols),
        mean_magnitude=float(np.mean(np.abs(samples))),
        rail=float(np.mean((samples == -128) | (samples == 127))),
    )
    return result


def sweep(symbols, seed, noise=None, peak=PEAK, shifts=SHIFTS, widths=WIDTHS):
    """SER of every S, W pair at the MLSE-mode noise level."""
    samples, sent, setting, pi_code, codes = lane_run("mlse", symbols, seed, noise, peak)
    float_rx = FloatRx(setting)
    equalized = ffe_fixed(samples, codes["ffe"])[codes["main"]:]
    expected = expected_values(codes["levels"], codes["a"])

    table = {}
    for shift in shifts:
        for width in widths:
            decided = mlse_fixed(equalized, expected, shift, width)
            table[(shift, width)] = count_errors(decided, sent, symbols)

    float_mlse = count_errors(float_rx.detect_mlse(samples), sent, symbols)
    best = min(table.values())
    passing = [key for key, errors in table.items()
               if errors <= 1.05 * best and errors <= 1.2 * float_mlse]

    # the metric width sets the cost, so W is minimised first
    pick = min(passing, key=lambda key: (key[1], table[key], key[0])) if passing else None
    result = summary("mlse", noise, pi_code, setting, codes)
    result.update(
        symbols=symbols,
        float_mlse=float_mlse,
        float_dfe=count_errors(float_rx.detect_dfe(samples), sent, symbols),
        saturated=float(np.mean(np.abs(equalized) >= Y_MAX)),
        table={f"{shift},{width}": errors for (shift, width), errors in table.items()},
        best=best,
        pick=pick,
    )
    return result


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def format_table(result, shifts=SHIFTS, widths=WIDTHS):
    """SER per S (rows) and W (columns)."""
    symbols = result["symbols"]
    lines = ["S \\ W " + "".join(f"{width:>10}" for width in widths)]
    for shift in shifts:
        cells = [f"{result['table'][f'{shift},{width}'] / symbols:10.3e}" for width in widths]
        lines.append(f"{shift:<6}" + "".join(cells))
    return "\n".join(lines)


def ser_line(name, errors, symbols):
    return f"{name:<28}{errors / symbols:.3e} ({errors} in {symbols})"


def main(argv=None):
    parser = argparse.ArgumentParser(description="MLSE branch-metric sweep")
    parser.add_argument("--symbols", type=int, default=20_000_000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise", type=float, default=None, help="MLSE-mode noise")
    parser.add_argument("--peak", type=int, default=PEAK)
    parser.add_argument("--out", default="build/sweep")
    args = parser.parse_args(argv)
    started = time.time()
    print(f"channel loss at Nyquist {Channel().measured_loss_db():.3f} dB")

    point = dfe_point(args.symbols, args.seed, None, args.peak)
    print(f"DFE mode, noise {point['noise']}, PI code {point['pi_code']}, m {point['main']}")
    print(f"  codes {point['codes']}")
    print("  " + ser_line("float DFE SER", point["float_dfe"], args.symbols))
    print("  " + ser_line("fixed DFE SER", point["fixed_dfe"], args.symbols))
    print("  " + ser_line("float MLSE SER", point["float_mlse"], args.symbols))
    print(f"  mean |x| {point['mean_magnitude']:.2f} ADC LSB, rail fraction {point['rail']:.2e}")

    result = sweep(args.symbols, args.seed, args.noise, args.peak)
    symbols = args.symbols
    print(f"MLSE mode, noise {result['noise']}, PI code {result['pi_code']}, m {result['main']}")
    print(f"  codes {result['codes']}")
    print("  " + ser_line("float MLSE SER", result["float_mlse"], symbols))
    print("  " + ser_line("float DFE SER", result["float_dfe"], symbols))
    print("  " + ser_line("best fixed MLSE SER", result["best"], symbols))
    print(f"  FFE outputs at a rail {result['saturated']:.2e}")
    print(format_table(result))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "sweep.json"), "w") as handle:
        json.dump({"dfe": point, "mlse": result, "seed": args.seed,
                   "seconds": round(time.time() - started, 1)}, handle, indent=2)

    if result["pick"] is None:
        print("no S, W pair is within 1.05 x the best and 1.2 x the float model")
        return 1
    shift, width = result["pick"]
    errors = result["table"][f"{shift},{width}"]
    print(f"recommended S = {shift}, W = {width}: SER {errors / symbols:.3e}, "
          f"{errors / result['float_mlse']:.3f} x float, {errors / result['best']:.3f} x best")
    return 0


if __name__ == "__main__":
    sys.exit(main())
