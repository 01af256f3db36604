#!/usr/bin/env python3
# =============================================================================
# nt_sweep.py : MLSE branch-metric scale and width sweep
# =============================================================================

import argparse
import json
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from nt_adc import RATE_SYMS, SYMS, capture                       # noqa: E402
from nt_channel import Channel                                     # noqa: E402
from nt_fartx import FarTx                                         # noqa: E402
from nt_floatrx import (CTLE_CODE, ECHO_CHANNEL, NOISE, NOISE_R212,  # noqa: E402
                        NOISE_TWO_TAP, NOISE_TWO_TAP_R212, PEAK, VGA_CODE, FloatRx,
                        best_setting, echo_channel, operating_point, quantize,
                        round_half_away, select_chain, select_pairs)

BLOCK = 16
LEVEL_COUNT = 4
RATE_NAMES = ("R106", "R212")
RATE_NOISE = ({"dfe": NOISE["dfe"], "two_tap": NOISE_TWO_TAP, "mlse": NOISE["mlse"]},
              {"dfe": NOISE_R212["dfe"], "two_tap": NOISE_TWO_TAP_R212,
               "mlse": NOISE_R212["mlse"]})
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

    def candidates(block):
        return np.stack(
            [np.searchsorted(doubled, 2 * (block - feedback[p]), side="right")
             for p in range(LEVEL_COUNT)], axis=1)

    return select_chain(equalized, candidates, first, chunk)


def dfe_fixed_two_tap(equalized, levels, h1, h2, first=(0, 0), chunk=1 << 16):
    """Serial two-tap decisions for levels in order, F(p1, p2) exact."""
    levels = np.asarray(levels, np.int64)
    doubled = levels[1:] + levels[:-1]
    symbol = np.array([-3, -1, 1, 3])
    feedback = (h1 * symbol[:, None] + h2 * symbol[None, :]).reshape(16)

    def candidates(block):
        offset = 2 * (np.asarray(block, np.int64)[:, None] - feedback[None, :])
        return np.searchsorted(doubled, offset, side="right")

    return select_pairs(equalized, candidates, first, chunk)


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
def lane_run(mode, symbols, seed, noise=None, peak=PEAK, rate=0):
    """Samples, sent symbols, float setting and quantized codes for a mode."""
    channel, setting, pi_code = operating_point(mode, noise, rate=rate)
    words = -(-symbols // RATE_SYMS[rate]) + 4
    tx = FarTx("prbs31", seed=seed)
    samples = capture(channel, tx, words, pi_code, VGA_CODE, CTLE_CODE, seed=seed,
                      rate=rate)
    sent = tx.symbol_log()[:len(samples)]
    return samples, sent, setting, pi_code, quantize(setting, peak)


def count_errors(decided, sent, symbols):
    # skip two R106 words of start-up; the last windows lie past the count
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


def dfe_point(symbols, seed, noise=None, peak=PEAK, rate=0, with_mlse=True):
    """Float and fixed-point SER at the DFE-mode noise level."""
    samples, sent, setting, pi_code, codes = lane_run("dfe", symbols, seed, noise, peak,
                                                      rate)
    float_rx = FloatRx(setting)
    equalized = ffe_fixed(samples, codes["ffe"])[codes["main"]:]
    result = summary("dfe", noise, pi_code, setting, codes)
    result.update(
        symbols=symbols,
        float_dfe=count_errors(float_rx.detect_dfe(samples), sent, symbols),
        fixed_dfe=count_errors(dfe_fixed(equalized, codes["levels"], codes["h1"]),
                               sent, symbols),
        mean_magnitude=float(np.mean(np.abs(samples))),
        rail=float(np.mean((samples == -128) | (samples == 127))),
    )
    if with_mlse:
        result["float_mlse"] = count_errors(float_rx.detect_mlse(samples), sent, symbols)
    return result


def two_tap_point(symbols, seed, channel=None, peak=PEAK, rate=0, noise=None):
    """Two-tap float and fixed-point SER, and the one-tap float receiver.

    Without a channel the reference channel of the rate at the two-tap
    noise is used. Both receivers decode the same samples at the phase of
    the two-tap solution, and the one-tap receiver is solved at that phase.
    """
    channel, setting, pi_code = operating_point("dfe", noise, dfe_taps=2, channel=channel,
                                                rate=rate)
    one_tap = best_setting(channel, CTLE_CODE, VGA_CODE, phases=[setting["phase"]])
    words = -(-symbols // RATE_SYMS[rate]) + 4
    tx = FarTx("prbs31", seed=seed)
    samples = capture(channel, tx, words, pi_code, VGA_CODE, CTLE_CODE, seed=seed,
                      rate=rate)
    sent = tx.symbol_log()[:len(samples)]
    codes = quantize(setting, peak)
    equalized = ffe_fixed(samples, codes["ffe"])[codes["main"]:]
    fixed = dfe_fixed_two_tap(equalized, codes["levels"], codes["h1"], codes["h2"])
    result = summary("dfe", channel.noise_rms, pi_code, setting, codes)
    result.update(
        symbols=symbols,
        snr_one_tap_db=round(float(one_tap["snr_db"]), 3),
        float_two_tap=count_errors(FloatRx(setting).detect_dfe(samples), sent, symbols),
        fixed_two_tap=count_errors(fixed, sent, symbols),
        float_one_tap=count_errors(FloatRx(one_tap).detect_dfe(samples), sent, symbols),
        mean_magnitude=float(np.mean(np.abs(samples))),
        rail=float(np.mean((samples == -128) | (samples == 127))),
        saturated=float(np.mean(np.abs(equalized) >= Y_MAX)),
    )
    return result


def mlse_point(symbols, seed, noise=None, peak=PEAK, rate=0):
    """Float Viterbi and one-tap DFE SER at the MLSE-mode noise level."""
    samples, sent, setting, pi_code, codes = lane_run("mlse", symbols, seed, noise, peak,
                                                      rate)
    float_rx = FloatRx(setting)
    result = summary("mlse", noise, pi_code, setting, codes)
    result.update(
        symbols=symbols,
        float_mlse=count_errors(float_rx.detect_mlse(samples), sent, symbols),
        float_dfe=count_errors(float_rx.detect_dfe(samples), sent, symbols))
    return result


def mlse_fixed_point(symbols, seed, rate, shift=3, width=8, peak=PEAK):
    """Float Viterbi and the fixed-point detector at one S, W, MLSE noise."""
    samples, sent, setting, pi_code, codes = lane_run("mlse", symbols, seed, None, peak,
                                                      rate)
    equalized = ffe_fixed(samples, codes["ffe"])[codes["main"]:]
    expected = expected_values(codes["levels"], codes["a"])
    result = summary("mlse", None, pi_code, setting, codes)
    result.update(
        symbols=symbols,
        float_mlse=count_errors(FloatRx(setting).detect_mlse(samples), sent, symbols),
        fixed_mlse=count_errors(mlse_fixed(equalized, expected, shift, width), sent,
                                symbols))
    return result


def rate_points(job):
    """Operating points of a rate without the metric table."""
    seed, symbols, rate = job
    points = {"seed": seed,
              "dfe": dfe_point(symbols, seed, None, PEAK, rate, with_mlse=False),
              "two_tap": two_tap_point(symbols, seed, None, PEAK, rate),
              "mlse": mlse_fixed_point(symbols, seed, rate)}
    noise = RATE_NOISE[rate]
    for name in ("dfe", "two_tap", "mlse"):
        points[name]["noise"] = noise[name]
    return points


def sweep(symbols, seed, noise=None, peak=PEAK, shifts=SHIFTS, widths=WIDTHS):
    """Errors of every S, W pair at the MLSE-mode noise level."""
    samples, sent, setting, pi_code, codes = lane_run("mlse", symbols, seed, noise, peak)
    float_rx = FloatRx(setting)
    equalized = ffe_fixed(samples, codes["ffe"])[codes["main"]:]
    expected = expected_values(codes["levels"], codes["a"])

    table = {}
    for shift in shifts:
        for width in widths:
            decided = mlse_fixed(equalized, expected, shift, width)
            table[f"{shift},{width}"] = count_errors(decided, sent, symbols)

    result = summary("mlse", noise, pi_code, setting, codes)
    result.update(
        symbols=symbols,
        float_mlse=count_errors(float_rx.detect_mlse(samples), sent, symbols),
        float_dfe=count_errors(float_rx.detect_dfe(samples), sent, symbols),
        saturated=float(np.mean(np.abs(equalized) >= Y_MAX)),
        table=table,
    )
    return result


def recommend(table, float_errors):
    """Smallest W, then lowest SER, within 1.05 x best and 1.2 x float."""
    best = min(table.values())
    passing = [key for key, errors in table.items()
               if errors <= 1.05 * best and errors <= 1.2 * float_errors]
    if not passing:
        return None
    pairs = [tuple(int(part) for part in key.split(",")) for key in passing]
    return min(pairs, key=lambda pair: (pair[1], table[f"{pair[0]},{pair[1]}"], pair[0]))


def run_seed(job):
    seed, symbols, noise, peak = job
    return {"seed": seed,
            "dfe": dfe_point(symbols, seed, None, peak),
            "two_tap": two_tap_point(symbols, seed, None, peak),
            "echo": two_tap_point(symbols, seed, echo_channel(), peak),
            "mlse": sweep(symbols, seed, noise, peak)}


def pooled(runs, mode, keys):
    """Error counts of one mode summed over the seeds."""
    out = {key: sum(run[mode][key] for run in runs) for key in keys}
    out["symbols"] = sum(run[mode]["symbols"] for run in runs)
    return out


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def format_table(table, symbols, shifts=SHIFTS, widths=WIDTHS):
    """SER per S (rows) and W (columns)."""
    lines = ["S \\ W " + "".join(f"{width:>10}" for width in widths)]
    for shift in shifts:
        cells = [f"{table[f'{shift},{width}'] / symbols:10.3e}" for width in widths]
        lines.append(f"{shift:<6}" + "".join(cells))
    return "\n".join(lines)


def ser_line(name, errors, symbols):
    return f"  {name:<26}{errors / symbols:.3e} ({errors} in {symbols})"


def points_main(args, rate, started):
    """Float and fixed-point SER of the operating points of a rate."""
    jobs = [(int(seed), args.symbols, rate) for seed in args.seeds.split(",")]
    with multiprocessing.Pool(min(args.jobs, len(jobs))) as pool:
        runs = pool.map(rate_points, jobs)
    first = runs[0]
    rows = (("dfe", ("float_dfe", "fixed_dfe")),
            ("two_tap", ("float_two_tap", "fixed_two_tap", "float_one_tap")),
            ("mlse", ("float_mlse", "fixed_mlse")))
    for point, keys in rows:
        run = first[point]
        print(f"{args.rate} {point}, noise {run['noise']}, PI code {run['pi_code']}, "
              f"m {run['main']}, SNR {run['snr_db']:.2f} dB")
        print(f"  codes {run['codes']}")
        pooled_counts = pooled(runs, point, keys)
        for key in keys:
            print(ser_line(key, pooled_counts[key], pooled_counts["symbols"]))
        fixed = [key for key in keys if key.startswith("fixed")][0]
        reference = keys[0]
        print(f"  fixed / float {pooled_counts[fixed] / max(pooled_counts[reference], 1):.3f}")
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, f"points_{args.rate}.json"), "w") as handle:
        json.dump({"runs": runs, "seconds": round(time.time() - started, 1)}, handle,
                  indent=2)
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="MLSE branch-metric sweep")
    parser.add_argument("--symbols", type=int, default=20_000_000, help="per seed")
    parser.add_argument("--seeds", default="1,2")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--noise", type=float, default=None, help="MLSE-mode noise")
    parser.add_argument("--peak", type=int, default=PEAK)
    parser.add_argument("--out", default="build/sweep")
    parser.add_argument("--rate", choices=RATE_NAMES, default=None,
                        help="operating points of one rate, without the metric table")
    args = parser.parse_args(argv)
    started = time.time()
    if args.rate is not None:
        return points_main(args, RATE_NAMES.index(args.rate), started)
    print(f"channel loss at Nyquist {Channel().measured_loss_db():.3f} dB")

    jobs = [(int(seed), args.symbols, args.noise, args.peak) for seed in args.seeds.split(",")]
    with multiprocessing.Pool(min(args.jobs, len(jobs))) as pool:
        runs = pool.map(run_seed, jobs)

    # every seed uses the same operating point and coefficient set
    first = runs[0]
    for mode in ("dfe", "mlse"):
        point = first[mode]
        print(f"{mode.upper()} mode, noise {point['noise']}, PI code {point['pi_code']}, "
              f"m {point['main']}, SNR {point['snr_db']:.2f} dB")
        print(f"  codes {point['codes']}")
    print(f"  mean |x| {first['dfe']['mean_magnitude']:.2f} ADC LSB, "
          f"rail fraction {first['dfe']['rail']:.2e}, "
          f"FFE outputs at a rail {first['mlse']['saturated']:.2e}")

    dfe = pooled(runs, "dfe", ("float_dfe", "fixed_dfe", "float_mlse"))
    print("DFE-mode noise, seeds " + args.seeds)
    for key, name in (("float_dfe", "float DFE SER"), ("fixed_dfe", "fixed DFE SER"),
                      ("float_mlse", "float MLSE SER")):
        print(ser_line(name, dfe[key], dfe["symbols"]))

    for point, title in (("two_tap", f"Two-tap DFE, noise {NOISE_TWO_TAP}"),
                         ("echo", f"Echo channel {ECHO_CHANNEL}")):
        run = first[point]
        print(f"{title}, PI code {run['pi_code']}, m {run['main']}, "
              f"SNR {run['snr_db']:.2f} dB (one tap {run['snr_one_tap_db']:.2f} dB)")
        print(f"  codes {run['codes']}")
        print(f"  mean |x| {run['mean_magnitude']:.2f} ADC LSB, rail fraction "
              f"{run['rail']:.2e}, FFE outputs at a rail {run['saturated']:.2e}")
        two = pooled(runs, point, ("float_two_tap", "fixed_two_tap", "float_one_tap"))
        for key, name in (("float_two_tap", "float two-tap DFE SER"),
                          ("fixed_two_tap", "fixed two-tap DFE SER"),
                          ("float_one_tap", "float one-tap DFE SER")):
            print(ser_line(name, two[key], two["symbols"]))

    keys = list(first["mlse"]["table"])
    mlse = pooled(runs, "mlse", ("float_mlse", "float_dfe"))
    table = {key: sum(run["mlse"]["table"][key] for run in runs) for key in keys}
    best = min(table.values())
    print("MLSE-mode noise, seeds " + args.seeds)
    print(ser_line("float MLSE SER", mlse["float_mlse"], mlse["symbols"]))
    print(ser_line("float DFE SER", mlse["float_dfe"], mlse["symbols"]))
    print(ser_line("best fixed MLSE SER", best, mlse["symbols"]))
    print(format_table(table, mlse["symbols"]))

    pick = recommend(table, mlse["float_mlse"])
    for run in runs:
        own = recommend(run["mlse"]["table"], run["mlse"]["float_mlse"])
        print(f"seed {run['seed']} alone: S, W = {own}")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "sweep.json"), "w") as handle:
        json.dump({"runs": runs, "table": table, "pick": pick,
                   "seconds": round(time.time() - started, 1)}, handle, indent=2)

    if pick is None:
        print("no S, W pair is within 1.05 x the best and 1.2 x the float model")
        return 1
    errors = table[f"{pick[0]},{pick[1]}"]
    print(f"recommended S = {pick[0]}, W = {pick[1]}: SER {errors / mlse['symbols']:.3e}, "
          f"{errors / mlse['float_mlse']:.3f} x float, {errors / best:.3f} x best")
    return 0


if __name__ == "__main__":
    sys.exit(main())
