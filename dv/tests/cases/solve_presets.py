#!/usr/bin/env python3
# =============================================================================
# solve_presets.py : channel-class presets of the bring-up ladder
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from nt_adc import Adc                                      # noqa: E402
from nt_channel import RATE_BAUD, Channel                   # noqa: E402
from nt_fartx import FarTx                                  # noqa: E402
from nt_floatrx import (CTLE_CODE, NOISE, NOISE_R212,       # noqa: E402
                        VGA_CODE, best_setting, pi_steps, quantize)

RATE_NAMES = ("R106", "R212")
RATE_NOISE = (NOISE["dfe"], NOISE_R212["dfe"])

# Ladder order: long-reach class first, then the lower-loss classes. Each
# class is its loss at the Nyquist frequency of the rate.
CLASSES = ((25.0, (CTLE_CODE,)),
           (20.0, range(Channel.CTLE_CODES)),
           (15.0, range(Channel.CTLE_CODES)))

# Mean magnitude over a long PRBS-31 run at the set's own phase
TARGET_SEED = 0x5E7
TARGET_SKIP = 10
TARGET_WORDS = 2000

# Fit window of the preset package, in VGA codes below and above the preset
FIT_BELOW = 5
FIT_ABOVE = 7


def vga_target(channel, phase, vga_code, ctle_code, rate):
    tx = FarTx(source="prbs31", seed=TARGET_SEED)
    adc = Adc(channel, tx, phase=phase, pi_code=0, vga_code=vga_code,
              ctle_code=ctle_code, seed=TARGET_SEED + 1, rate=rate)
    words = [adc.step(0) for _ in range(TARGET_SKIP + TARGET_WORDS)]
    magnitude = float(np.mean(np.abs(words[TARGET_SKIP:])))
    clipped = float(np.mean(np.abs(np.asarray(words[TARGET_SKIP:])) >= 127))
    return int(np.floor(magnitude + 0.5)), magnitude, clipped


def solve(loss_db, ctle_codes, rate):
    channel = Channel(loss_db=loss_db, noise_rms=RATE_NOISE[rate], baud=RATE_BAUD[rate])
    best = None
    for ctle in ctle_codes:
        setting = best_setting(channel, ctle, VGA_CODE)
        print(f"  {loss_db:4.1f} dB  CTLE {ctle:2d}  SNR {setting['snr_db']:6.2f} dB  "
              f"phase {setting['phase']:.4f}  m {setting['main']}", file=sys.stderr)
        if best is None or setting["snr_db"] > best[1]["snr_db"]:
            best = (ctle, setting)
    ctle, setting = best
    target, magnitude, clipped = vga_target(channel, setting["phase"], VGA_CODE, ctle, rate)
    return ctle, setting, quantize(setting), target, magnitude, clipped


def fit_table(magnitudes, targets):
    """VGA code reached on each class with the target of each preset.

    The loop settles near 33 T / M - 1 for a target T on a class whose mean
    magnitude at code 32 is M.
    """
    lines = ["    class M      " + "".join(f"  P{index}" for index in range(len(targets)))]
    for row, magnitude in enumerate(magnitudes):
        codes = [33 * target / magnitude - 1 for target in targets]
        cells = []
        for column, code in enumerate(codes):
            inside = VGA_CODE - FIT_BELOW <= round(code) <= VGA_CODE + FIT_ABOVE
            mark = "*" if inside and column != row else " "
            cells.append(f"{int(round(code)):4d}{mark}")
        lines.append(f"    P{row}    {magnitude:5.1f} " + "".join(cells))
    lines.append("    (* a preset that would fit a class other than its own)")
    return "\n".join(lines)


def rtl_rows(rate, results):
    """Rows in the form of the reset set of nt_pkg and the preset table."""
    name = RATE_NAMES[rate]
    reset = results[0]
    lines = [f"// {name} row of the reset set (nt_pkg, index {rate})",
             f"RST_MAIN_POS {reset['main']}",
             "RST_FFE      '{" + ", ".join(str(int(t)) for t in reset["ffe"]) + "}",
             f"RST_H1       {reset['h1']}",
             "RST_H2       0",
             f"RST_TARGET   {reset['a']}",
             "RST_LEVEL    '{" + ", ".join(str(int(v)) for v in reset["levels"]) + "}",
             f"RST_VGA      {VGA_CODE}",
             f"RST_CTLE     {reset['ctle']}",
             f"// {name} ladder (nt_preset_pkg), rows P0, P1, P2"]

    def row(key, form=str):
        return "'{" + ", ".join(form(result[key]) for result in results) + "}"

    lines.append(f"PRESET_MAIN_POS   {row('main')}")
    for result_index, result in enumerate(results):
        taps = ", ".join(f"{int(tap):3d}" for tap in result["ffe"])
        lines.append(f"PRESET_FFE[P{result_index}]     '{{{taps}}}")
    lines.append(f"PRESET_H1         {row('h1')}")
    lines.append(f"PRESET_TARGET_A   {row('a')}")
    for result_index, result in enumerate(results):
        levels = ", ".join(str(int(level)) for level in result["levels"])
        lines.append(f"PRESET_LEVEL[P{result_index}]   '{{{levels}}}")
    lines.append("PRESET_VGA        '{" + ", ".join(str(VGA_CODE) for _ in results) + "}")
    lines.append(f"PRESET_CTLE       {row('ctle')}")
    lines.append(f"PRESET_VGA_TARGET {row('target')}")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Presets of the bring-up ladder")
    parser.add_argument("--rate", choices=RATE_NAMES, default="R106")
    parser.add_argument("--rtl", action="store_true",
                        help="also print the rows of the package tables")
    args = parser.parse_args(argv)
    rate = RATE_NAMES.index(args.rate)
    channel = Channel(baud=RATE_BAUD[rate])
    print(f"{args.rate}: classes at {channel.nyquist / 1e9:g} GHz, noise "
          f"{RATE_NOISE[rate]} TX units, {pi_steps(channel)} PI steps per UI")

    results = []
    for index, (loss_db, ctle_codes) in enumerate(CLASSES):
        ctle, setting, codes, target, magnitude, clipped = solve(loss_db, ctle_codes, rate)
        results.append(dict(codes, ctle=ctle, target=target, magnitude=magnitude))
        taps = ", ".join(str(int(tap)) for tap in codes["ffe"])
        levels = ", ".join(str(int(level)) for level in codes["levels"])
        pi_code = int(round(setting["phase"] * pi_steps(channel)))
        print(f"P{index}  {loss_db:g} dB  SNR {setting['snr_db']:.2f} dB  "
              f"magnitude {magnitude:.2f} LSB  clipped {clipped:.2e}  PI code {pi_code}")
        print(f"    MODE DFE  MAIN_POS {codes['main']}  VGA {VGA_CODE}  CTLE {ctle}  "
              f"VGA_TARGET {target}")
        print(f"    FFE {taps}")
        print(f"    H1 {codes['h1']}  A {codes['a']}  LEVEL {levels}")

    print("VGA code reached with the target of each preset")
    print(fit_table([result["magnitude"] for result in results],
                    [result["target"] for result in results]))
    if args.rtl:
        print(rtl_rows(rate, results))


if __name__ == "__main__":
    main()
