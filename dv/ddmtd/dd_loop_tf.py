#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from scipy import signal

FRAC_BITS = 24


def closed_loop(gain, kp, ki, delay):
    # phase error over a phase disturbance, in powers of q = z^-1
    # plant: e[n+1] = e[n] - gain * ((1 - delay) * u[n] + delay * u[n-1])
    # controller: u[n] = kp * e[n] + i[n], i[n] = i[n-1] + ki * e[n]
    a = kp + ki
    b = -kp
    num = [1.0, -2.0, 1.0, 0.0]
    den = [1.0,
           -2.0 + gain * (1.0 - delay) * a,
           1.0 + gain * ((1.0 - delay) * b + delay * a),
           gain * delay * b]
    error = signal.dlti(num, den, dt=1)

    # dac offset over the same disturbance: U = C E with C = (a + b q) / (1 - q)
    unum = np.polymul([a, b], [1.0, -1.0])
    dac = signal.dlti(list(unum) + [0.0], den, dt=1)
    return error, dac


# settings of the step_helper and step_main tests in tb_dd
PRESETS = {
    "helper": {"nexp": 10, "gain": 0.5, "kp": 0.25, "ki": 0.02, "delay": 0.04, "step": 100.0},
    "main": {"nexp": 10, "gain": 0.5, "kp": 0.25, "ki": 0.02, "delay": 0.04, "step": 100.0},
}


def gain_value(mantissa, shift):
    return mantissa / 2.0 ** shift / 2.0 ** FRAC_BITS


def gain_word(value):
    # the register encoding that the testbench writes, mantissa normalized to 24 bits
    shift = 0
    mantissa = value * 2.0 ** FRAC_BITS
    while 0.0 < mantissa < 2.0 ** 23 and shift < 40:
        mantissa *= 2.0
        shift += 1
    mantissa = min(mantissa, 2.0 ** 24 - 1)
    return int(mantissa), shift


def main():
    parser = argparse.ArgumentParser(description="expected phase-step response of a DDMTD loop")
    parser.add_argument("--out", required=True)
    parser.add_argument("--loop", choices=sorted(PRESETS), help="settings of the testbench's step test")
    parser.add_argument("--nexp", type=int)
    parser.add_argument("--gain", type=float, help="plant gain, tag units per DAC LSB per beat")
    parser.add_argument("--kp", type=int, nargs=2, metavar=("MANTISSA", "SHIFT"))
    parser.add_argument("--ki", type=int, nargs=2, metavar=("MANTISSA", "SHIFT"))
    parser.add_argument("--delay", type=float, help="share of a beat between the stamp and the new frequency")
    parser.add_argument("--step", type=float, help="phase step in tag units")
    parser.add_argument("--updates", type=int, default=120)
    args = parser.parse_args()

    if args.loop:
        preset = PRESETS[args.loop]
        args.nexp = args.nexp or preset["nexp"]
        args.gain = args.gain or preset["gain"]
        args.kp = args.kp or gain_word(preset["kp"] / args.gain)
        args.ki = args.ki or gain_word(preset["ki"] / args.gain)
        args.delay = preset["delay"] if args.delay is None else args.delay
        args.step = args.step or preset["step"]
    missing = [name for name in ("nexp", "gain", "kp", "ki", "step") if getattr(args, name) is None]
    if missing:
        sys.exit(f"missing settings: {', '.join(missing)} (or give --loop)")

    gain = args.gain
    kp = gain_value(*args.kp)
    ki = gain_value(*args.ki)
    error, dac = closed_loop(gain, kp, ki, args.delay or 0.0)
    poles = np.roots(error.den)
    if np.max(np.abs(poles)) >= 1.0:
        sys.exit(f"closed loop is unstable, poles {np.abs(poles)}")

    drive = np.full(args.updates, args.step)
    _, e = signal.dlsim(error, drive)
    _, u = signal.dlsim(dac, drive)

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as out:
        out.write("# written by dv/ddmtd/dd_loop_tf.py\n")
        out.write(f"# nexp {args.nexp}, kp {args.kp[0]} {args.kp[1]}, ki {args.ki[0]} {args.ki[1]}, "
                  f"delay {args.delay or 0.0}\n")
        out.write(f"# gain {gain:.6f} tag units per LSB per update, "
                  f"poles {' '.join(f'{abs(x):.4f}' for x in poles)}\n")
        out.write(f"count {args.updates}\n")
        for k in range(args.updates):
            out.write(f"{k} {e[k, 0]:.6f} {u[k, 0]:.6f}\n")


if __name__ == "__main__":
    main()
