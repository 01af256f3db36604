#!/usr/bin/env python3
# =============================================================================
# nt_cdr_acq.py : timing loop acquisition on the channel models
# =============================================================================

import argparse
import multiprocessing
import os
import sys
from collections import deque

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from nt_adc import RATE_PI_STEPS, RATE_SYMS, Adc                  # noqa: E402
from nt_fartx import FarTx                                        # noqa: E402
from nt_floatrx import (CTLE_CODE, NOISE, NOISE_R212, VGA_CODE,   # noqa: E402
                        operating_point, quantize)
from nt_ref import (LAT_DFE_ERR, LAT_FFE, LAT_RXFE, MODE_DFE, N_TAPS,  # noqa: E402
                    CoefSet, dfe_serial, ffe_word)
from nt_ref_cdr import (CDR_LATENCY, PHASE_FRAC, STEP, LockDetector,  # noqa: E402
                        LoopFilter, SlipDetector, word_vote)

RATE_NAMES = ("R106", "R212")
RATE_NOISE = (NOISE["dfe"], NOISE_R212["dfe"])
# integrator per ppm, the same in both rates (160 x 64 = 320 x 32)
PPM_UNITS = 1e-6 * RATE_SYMS[0] * RATE_PI_STEPS[0] * STEP
# ADC word in cycle t to its vote's update of the loop
UPDATE_DELAY = LAT_RXFE + LAT_FFE + LAT_DFE_ERR + CDR_LATENCY - 1
# reset acquire gains and slip detector fields of the two profiles, by rate
PROFILES = ({"normal": dict(kp=14, ki=6, fd_step=3, fd_thr=4),
             "fast": dict(kp=15, ki=8, fd_step=4, fd_thr=4)},
            {"normal": dict(kp=12, ki=4, fd_step=3, fd_thr=4),
             "fast": dict(kp=13, ki=6, fd_step=4, fd_thr=4)})


def coef_set(quantized):
    return CoefSet(mode=MODE_DFE, main_pos=quantized["main"],
                   ffe=tuple(int(tap) for tap in quantized["ffe"]),
                   h1=int(quantized["h1"]), a=int(quantized["a"]),
                   level=tuple(int(level) for level in quantized["levels"]),
                   vga=VGA_CODE, ctle=CTLE_CODE)


class Receiver:
    """FFE, serial DFE and word vote of the committed set, unity slices."""

    def __init__(self, coef, rate=0):
        self.shift = rate
        self.coef = coef
        self.tail = np.zeros(N_TAPS - 1, dtype=np.int64)
        self.seed = 0
        self.carry = (0, 0)

    def vote(self, samples):
        y, self.tail = ffe_word(samples, self.tail, self.coef.ffe)
        decisions, errors = dfe_serial(y, self.coef, self.seed)
        self.seed = int(decisions[-1])
        vote, self.carry = word_vote(errors, decisions, self.carry, self.shift)
        return vote


# -----------------------------------------------------------------------------
# S-curve and closed loop
# -----------------------------------------------------------------------------
def s_curve(noise, seed, words=40, rate=0):
    """Mean word vote at each PI offset from the optimum over one UI."""
    steps = RATE_PI_STEPS[rate]
    channel, setting, optimum = operating_point("dfe", noise, rate=rate)
    coef = coef_set(quantize(setting))
    curve = []
    for offset in range(-steps // 2, steps // 2):
        adc = Adc(channel, FarTx("prbs31", seed=seed),
                  phase=((optimum + offset) % steps) / steps,
                  vga_code=VGA_CODE, ctle_code=CTLE_CODE, seed=seed + 1, rate=rate)
        receiver = Receiver(coef, rate)
        votes = [receiver.vote(adc.step(0)) for _ in range(words)]
        curve.append(float(np.mean(votes[5:])))
    return curve


def acquire(job):
    """Lock cycle, integrator and slip steps of one offset."""
    ppm, noise, seed, gains, win, cycles, start_error, rate = job
    steps = RATE_PI_STEPS[rate]
    channel, setting, optimum = operating_point("dfe", noise, rate=rate)
    adc = Adc(channel, FarTx("prbs31", seed=seed), ppm=ppm,
              phase=((optimum + start_error) % steps) / steps,
              vga_code=VGA_CODE, ctle_code=CTLE_CODE, seed=seed + 1, rate=rate)
    receiver = Receiver(coef_set(quantize(setting)), rate)
    loop, slip = LoopFilter(), SlipDetector()
    detector = LockDetector(win=win, shift=rate)
    line = deque([None] * UPDATE_DELAY)
    code, lock_cycle, steps = 0, None, [0, 0]
    for cycle in range(cycles):
        line.append(receiver.vote(adc.step(code)))
        vote = line.popleft()
        if vote is not None:
            step = 0
            if detector.locked:
                slip.clear()
            else:
                step = slip.step(vote, gains["fd_step"], gains["fd_thr"], rate)
                if step:
                    steps[step > 0] += 1
            before = loop.integ
            loop.update(vote, gains["kp"], gains["ki"], step)
            detector.update(vote, before, loop.integ)
            if detector.locked and lock_cycle is None:
                lock_cycle = cycle
                break
        code = loop.phase >> PHASE_FRAC
    return {"ppm": ppm, "lock": lock_cycle, "integ": loop.integ,
            "tracked_ppm": -loop.integ / PPM_UNITS, "steps_up": steps[1],
            "steps_down": steps[0]}


def main(argv=None):
    parser = argparse.ArgumentParser(description="CDR acquisition on the channel models")
    parser.add_argument("--ppm", default="-95,-90,-50,0,50,90,95")
    parser.add_argument("--rate", choices=RATE_NAMES, default="R106")
    parser.add_argument("--noise", type=float, default=None,
                        help="noise of the rate's DFE operating point by default")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--profile", choices=sorted(PROFILES[0]), default="fast")
    parser.add_argument("--kp", type=int, default=None, help="acquire KP in place of the reset")
    parser.add_argument("--ki", type=int, default=None, help="acquire KI in place of the reset")
    parser.add_argument("--fd-step", type=int, default=None, help="0 turns the detector off")
    parser.add_argument("--win", type=int, default=4, help="CDR_LOCK1.WIN")
    parser.add_argument("--cycles", type=int, default=12000)
    parser.add_argument("--start-error", type=float, default=0.25,
                        help="start phase error in UI (16 PI steps in R106)")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args(argv)

    rate = RATE_NAMES.index(args.rate)
    noise = RATE_NOISE[rate] if args.noise is None else args.noise
    start_error = int(round(args.start_error * RATE_PI_STEPS[rate]))
    gains = dict(PROFILES[rate][args.profile])
    for name in ("fd_step", "kp", "ki"):
        if getattr(args, name) is not None:
            gains[name] = getattr(args, name)
    curve = s_curve(noise, args.seed, rate=rate)
    print(f"{args.rate}, noise {noise}: mean word vote over a UI {np.mean(curve):+.2f}, "
          f"positive lobe peak {max(curve):+.1f}, negative lobe peak {min(curve):+.1f}")

    offsets = [float(value) for value in args.ppm.split(",")]
    jobs = [(ppm, noise, args.seed, gains, args.win, args.cycles, start_error, rate)
            for ppm in offsets]
    with multiprocessing.Pool(min(args.jobs, len(jobs))) as pool:
        results = pool.map(acquire, jobs)
    print(f"{args.rate} profile {args.profile} {gains}, lock window {args.win}, "
          f"{args.cycles} cycles, start error {start_error} PI steps")
    print(f"{'offset':>8} {'lock cycle':>11} {'integrator':>12} {'tracks':>9} "
          f"{'steps up':>9} {'steps down':>11}")
    for result in results:
        lock = "none" if result["lock"] is None else f"{result['lock']:,}"
        print(f"{result['ppm']:+7.0f}  {lock:>11} {result['integ']:>12,} "
              f"{result['tracked_ppm']:+8.1f}  {result['steps_up']:>9} "
              f"{result['steps_down']:>11}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
