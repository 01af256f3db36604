#!/usr/bin/env python3
# =============================================================================
# solve_presets.py : channel-class presets of the bring-up ladder
# =============================================================================

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from nt_adc import Adc                                      # noqa: E402
from nt_channel import Channel                              # noqa: E402
from nt_fartx import FarTx                                  # noqa: E402
from nt_floatrx import (CTLE_CODE, NOISE, VGA_CODE,         # noqa: E402
                        best_setting, quantize)

# Ladder order: long-reach class first, then the lower-loss classes
CLASSES = ((25.0, (CTLE_CODE,)),
           (20.0, range(Channel.CTLE_CODES)),
           (15.0, range(Channel.CTLE_CODES)))

# Mean magnitude over a long PRBS-31 run at the set's own phase
TARGET_SEED = 0x5E7
TARGET_SKIP = 10
TARGET_WORDS = 2000


def vga_target(channel, phase, vga_code, ctle_code):
    tx = FarTx(source="prbs31", seed=TARGET_SEED)
    adc = Adc(channel, tx, phase=phase, pi_code=0, vga_code=vga_code,
              ctle_code=ctle_code, seed=TARGET_SEED + 1)
    words = [adc.step(0) for _ in range(TARGET_SKIP + TARGET_WORDS)]
    magnitude = float(np.mean(np.abs(words[TARGET_SKIP:])))
    clipped = float(np.mean(np.abs(np.asarray(words[TARGET_SKIP:])) >= 127))
    return int(np.floor(magnitude + 0.5)), magnitude, clipped


def solve(loss_db, ctle_codes):
    channel = Channel(loss_db=loss_db, noise_rms=NOISE["dfe"])
    best = None
    for ctle in ctle_codes:
        setting = best_setting(channel, ctle, VGA_CODE)
        print(f"  {loss_db:4.1f} dB  CTLE {ctle:2d}  SNR {setting['snr_db']:6.2f} dB  "
              f"phase {setting['phase']:.4f}  m {setting['main']}", file=sys.stderr)
        if best is None or setting["snr_db"] > best[1]["snr_db"]:
            best = (ctle, setting)
    ctle, setting = best
    target, magnitude, clipped = vga_target(channel, setting["phase"], VGA_CODE, ctle)
    return ctle, setting, quantize(setting), target, magnitude, clipped


def main():
    for index, (loss_db, ctle_codes) in enumerate(CLASSES):
        ctle, setting, codes, target, magnitude, clipped = solve(loss_db, ctle_codes)
        taps = ", ".join(str(int(tap)) for tap in codes["ffe"])
        levels = ", ".join(str(int(level)) for level in codes["levels"])
        print(f"P{index}  {loss_db:g} dB  SNR {setting['snr_db']:.2f} dB  "
              f"magnitude {magnitude:.2f} LSB  clipped {clipped:.2e}")
        print(f"    MODE DFE  MAIN_POS {codes['main']}  VGA {VGA_CODE}  CTLE {ctle}  "
              f"VGA_TARGET {target}")
        print(f"    FFE {taps}")
        print(f"    H1 {codes['h1']}  A {codes['a']}  LEVEL {levels}")


if __name__ == "__main__":
    main()
