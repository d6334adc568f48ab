#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np
from scipy import signal

# plant and loop settings shared with the testbench defaults
HALF_WIDTH = 4096.0
N_DET = 4
CONTRAST = 40000.0
ENVELOPE = 6.0 * HALF_WIDTH
DRIFT_SCALE = 65536.0


def detect_level(delta):
    envelope = 1.0 / (1.0 + (delta / ENVELOPE) ** 2)
    return CONTRAST * envelope * (0.5 + 0.5 * math.cos(0.5 * math.pi * delta / HALF_WIDTH))


def pattern_error(offset):
    # steps 0 to 3 with weights +1, -1, -1, +1 and the detuning on the same sign
    return sum(w * N_DET * detect_level(offset + w * HALF_WIDTH) for w in (1, -1, -1, 1))


def gains():
    slope = N_DET * CONTRAST * math.pi / HALF_WIDTH
    kp = (int(0.3 / slope * 2.0**30), 30)
    ki = (int(0.3 / slope * 2.0**30), 30)
    kd = (int(0.01 * DRIFT_SCALE / slope * 2.0**18), 18)
    return kp, ki, kd


def closed_loop(kp, ki, kd):
    # error per y LSB around the lock point, from the fringe itself
    h = 1.0
    g = -(pattern_error(h) - pattern_error(-h)) / (2.0 * h)
    p = kp[0] / 2.0 ** kp[1]
    i = ki[0] / 2.0 ** ki[1]
    d = kd[0] / 2.0 ** kd[1] / DRIFT_SCALE

    # residual over oscillator error, H = (1 - q)^2 / den with q = z^-1
    num = [1.0, -2.0, 1.0, 0.0]
    den = [1.0, -2.0 + g * (p + i + d), 1.0 - g * (2.0 * p + i), g * p]
    return signal.dlti(num, den, dt=1), g


def main():
    parser = argparse.ArgumentParser(description="expected loop_tf response")
    parser.add_argument("--out", required=True)
    parser.add_argument("--step", type=float, default=0.1, help="step in half-widths")
    parser.add_argument("--noise", type=float, default=0.02, help="frequency noise in half-widths")
    parser.add_argument("--patterns", type=int, default=120)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    kp, ki, kd = gains()
    system, slope = closed_loop(kp, ki, kd)
    poles = np.roots(system.den)
    if np.max(np.abs(poles)) >= 1.0:
        sys.exit("closed loop is unstable with these gains")

    # a step, then white frequency noise on top of it
    rng = np.random.default_rng(args.seed)
    drive = np.full(args.patterns, args.step * HALF_WIDTH)
    half = args.patterns // 3
    drive[half:] += rng.normal(0.0, args.noise * HALF_WIDTH, args.patterns - half)
    _, response = signal.dlsim(system, drive)

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as out:
        out.write("# written by dv/model/loop_tf.py\n")
        out.write(f"# slope {slope:.6f} codes per LSB, poles {' '.join(f'{abs(x):.4f}' for x in poles)}\n")
        out.write(f"gains {kp[0]} {kp[1]} {ki[0]} {ki[1]} {kd[0]} {kd[1]}\n")
        out.write(f"count {args.patterns}\n")
        for n in range(args.patterns):
            out.write(f"{n} {drive[n]:.6f} {response[n, 0]:.6f}\n")


if __name__ == "__main__":
    main()
