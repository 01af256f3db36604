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

from nt_adc import Adc                                            # noqa: E402
from nt_fartx import FarTx                                        # noqa: E402
from nt_floatrx import CTLE_CODE, VGA_CODE, operating_point, quantize  # noqa: E402
from nt_ref import (LAT_DFE_ERR, LAT_FFE, LAT_RXFE, MODE_DFE, N_TAPS,  # noqa: E402
                    CoefSet, dfe_serial, ffe_word)
from nt_ref_cdr import (CDR_LATENCY, PHASE_FRAC, STEP, LockDetector,  # noqa: E402
                        LoopFilter, SlipDetector, word_vote)

PI_STEPS = 64
SYMS = 160
PPM_UNITS = 1e-6 * SYMS * PI_STEPS * STEP
# ADC word in cycle t to its vote's update of the loop
UPDATE_DELAY = LAT_RXFE + LAT_FFE + LAT_DFE_ERR + CDR_LATENCY - 1
# reset gains and slip detector fields of the two profiles
PROFILES = {"normal": dict(kp=14, ki=6, fd_step=3, fd_thr=4),
            "fast": dict(kp=15, ki=8, fd_step=4, fd_thr=4)}


def coef_set(quantized):
    return CoefSet(mode=MODE_DFE, main_pos=quantized["main"],
                   ffe=tuple(int(tap) for tap in quantized["ffe"]),
                   h1=int(quantized["h1"]), a=int(quantized["a"]),
                   level=tuple(int(level) for level in quantized["levels"]),
                   vga=VGA_CODE, ctle=CTLE_CODE)


class Receiver:
    """FFE, serial DFE and word vote of the committed set, unity slices."""

    def __init__(self, coef):
        self.coef = coef
        self.tail = np.zeros(N_TAPS - 1, dtype=np.int64)
        self.seed = 0
        self.carry = (0, 0)

    def vote(self, samples):
        y, self.tail = ffe_word(samples, self.tail, self.coef.ffe)
        decisions, errors = dfe_serial(y, self.coef, self.seed)
        self.seed = int(decisions[-1])
        vote, self.carry = word_vote(errors, decisions, self.carry)
        return vote


# -----------------------------------------------------------------------------
# S-curve and closed loop
# -----------------------------------------------------------------------------
def s_curve(noise, seed, words=40):
    """Mean word vote at each PI offset from the optimum, -32 to +31."""
    channel, setting, optimum = operating_point("dfe", noise)
    coef = coef_set(quantize(setting))
    curve = []
    for offset in range(-PI_STEPS // 2, PI_STEPS // 2):
        adc = Adc(channel, FarTx("prbs31", seed=seed),
                  phase=((optimum + offset) % PI_STEPS) / PI_STEPS,
                  vga_code=VGA_CODE, ctle_code=CTLE_CODE, seed=seed + 1)
        receiver = Receiver(coef)
        votes = [receiver.vote(adc.step(0)) for _ in range(words)]
        curve.append(float(np.mean(votes[5:])))
    return curve


def acquire(job):
    """Lock cycle, integrator and slip steps of one offset."""
    ppm, noise, seed, gains, win, cycles, start_error = job
    channel, setting, optimum = operating_point("dfe", noise)
    adc = Adc(channel, FarTx("prbs31", seed=seed), ppm=ppm,
              phase=((optimum + start_error) % PI_STEPS) / PI_STEPS,
              vga_code=VGA_CODE, ctle_code=CTLE_CODE, seed=seed + 1)
    receiver = Receiver(coef_set(quantize(setting)))
    loop, slip, detector = LoopFilter(), SlipDetector(), LockDetector(win=win)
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
                step = slip.step(vote, gains["fd_step"], gains["fd_thr"])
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
    parser.add_argument("--noise", type=float, default=0.042)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--profile", choices=sorted(PROFILES), default="fast")
    parser.add_argument("--fd-step", type=int, default=None, help="0 turns the detector off")
    parser.add_argument("--win", type=int, default=4, help="CDR_LOCK1.WIN")
    parser.add_argument("--cycles", type=int, default=12000)
    parser.add_argument("--start-error", type=int, default=16)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args(argv)

    gains = dict(PROFILES[args.profile])
    if args.fd_step is not None:
        gains["fd_step"] = args.fd_step
    curve = s_curve(args.noise, args.seed)
    print(f"noise {args.noise}: mean word vote over a UI {np.mean(curve):+.2f}, "
          f"positive lobe peak {max(curve):+.1f}, negative lobe peak {min(curve):+.1f}")

    offsets = [float(value) for value in args.ppm.split(",")]
    jobs = [(ppm, args.noise, args.seed, gains, args.win, args.cycles, args.start_error)
            for ppm in offsets]
    with multiprocessing.Pool(min(args.jobs, len(jobs))) as pool:
        results = pool.map(acquire, jobs)
    print(f"profile {args.profile} {gains}, lock window {args.win}, "
          f"{args.cycles} cycles")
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
