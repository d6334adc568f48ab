#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np
from scipy import signal

Y_FRAC_BITS = 52
PHASE_UNITS = 256


def gain_value(mantissa, shift):
    return mantissa * 2.0 ** (-shift)


def gain_word(value):
    # mantissa in the top octave of its 18 bits, shift from -16 to 31
    shift = 0
    mantissa = value
    while mantissa < 2.0 ** 17 and shift < 31:
        mantissa *= 2.0
        shift += 1
    while mantissa >= 2.0 ** 18 and shift > -16:
        mantissa /= 2.0
        shift -= 1
    return min(int(mantissa), 2 ** 18 - 1), shift


def lag_share(tps, latency, settle):
    # share of a second that still runs at the previous y after a pulse
    lag = latency
    if settle > 0.0:
        lag += settle * (1.0 - math.exp(-(tps - latency) / settle))
    return lag / tps


def loops(g, kp, ki, lag):
    # te over a receiver phase disturbance, in powers of q = z^-1
    # plant: x[k+1] = x[k] + g * ((1 - lag) * y[k] + lag * y[k-1]), te = x + r
    # servo: y[k] = i[k] - kp * te[k], i[k] = i[k-1] - ki * te[k]
    a = kp + ki
    b = -kp
    den = [1.0,
           -2.0 + g * (1.0 - lag) * a,
           1.0 + g * ((1.0 - lag) * b + lag * a),
           g * lag * b]
    te = signal.dlti([1.0, -2.0, 1.0, 0.0], den, dt=1)
    # y = -C te with C = (a + b q) / (1 - q)
    y = signal.dlti(list(-np.polymul([a, b], [1.0, -1.0])) + [0.0], den, dt=1)
    # te over a frequency step of the oscillator, which adds to x from the
    # next pulse on: q S / (1 - q)
    freq = signal.dlti([1.0, -1.0, 0.0], den, dt=1)
    return te, y, freq, den


def impulse(system, count):
    _, (h,) = signal.dimpulse(system, n=count)
    return h[:, 0]


PRESETS = {
    "digital": {"tps": 4096, "gp": 0.25, "gi": 0.02, "latency": 48.0, "settle": 0.0,
                "step": 40.0, "freq_step": 2.0, "noise_ticks": 1.0},
    "osc": {"tps": 4096, "gp": 0.25, "gi": 0.02, "latency": 48.0, "settle": 256.0,
            "step": 40.0, "freq_step": 2.0, "noise_ticks": 1.0},
}


def main():
    parser = argparse.ArgumentParser(description="closed-loop step and noise response of the GNSS servo")
    parser.add_argument("--out", required=True)
    parser.add_argument("--mode", choices=sorted(PRESETS), required=True)
    parser.add_argument("--tps", type=int)
    parser.add_argument("--kp", type=int, nargs=2, metavar=("MANTISSA", "SHIFT"))
    parser.add_argument("--ki", type=int, nargs=2, metavar=("MANTISSA", "SHIFT"))
    parser.add_argument("--latency", type=float, help="ticks from the pulse to the first tick at the new y")
    parser.add_argument("--settle", type=float, help="oscillator time constant in ticks (OSC)")
    parser.add_argument("--step", type=float, help="receiver delay step in ticks")
    parser.add_argument("--freq-step", type=float, help="oscillator frequency step in ticks per second")
    parser.add_argument("--noise", type=float, help="receiver noise in ticks rms")
    parser.add_argument("--pulses", type=int, default=80, help="length of the step response")
    parser.add_argument("--samples", type=int, default=600, help="pulses of the noise run")
    args = parser.parse_args()

    preset = PRESETS[args.mode]
    tps = args.tps or preset["tps"]
    g = PHASE_UNITS * tps * 2.0 ** (-Y_FRAC_BITS)
    kp = tuple(args.kp) if args.kp else gain_word(preset["gp"] / g)
    ki = tuple(args.ki) if args.ki else gain_word(preset["gi"] / g)
    latency = preset["latency"] if args.latency is None else args.latency
    settle = preset["settle"] if args.settle is None else args.settle
    if args.mode == "digital" and settle:
        sys.exit("DIGITAL mode has no oscillator settling")
    step = preset["step"] if args.step is None else args.step
    freq_step = preset["freq_step"] if args.freq_step is None else args.freq_step
    noise = preset["noise_ticks"] if args.noise is None else args.noise

    lag = lag_share(tps, latency, settle)
    te_sys, y_sys, freq_sys, den = loops(g, gain_value(*kp), gain_value(*ki), lag)
    poles = np.roots(den)
    if np.max(np.abs(poles)) >= 1.0:
        sys.exit(f"closed loop is unstable, poles {np.abs(poles)}")

    drive = np.full(args.pulses, step * PHASE_UNITS)
    _, te = signal.dlsim(te_sys, drive)
    _, y = signal.dlsim(y_sys, drive)
    _, te_freq = signal.dlsim(freq_sys, np.full(args.pulses, freq_step * PHASE_UNITS))

    # time scale error over white measurement noise is S - 1, whose impulse
    # response starts at 0; the measurement noise holds the synchronizer's
    # uniform tick quantization, and the 1PPS output adds its own sixteenth
    length = 4000
    s = impulse(te_sys, length)
    h = s.copy()
    h[0] -= 1.0
    if abs(h[-1]) > 1e-9 or abs(s[-1]) > 1e-9:
        sys.exit("impulse response has not decayed")
    measured_var = noise ** 2 + 1.0 / 12.0
    output_var = measured_var * float(np.sum(h * h)) + (1.0 / 16.0) ** 2 / 12.0
    te_var = measured_var * float(np.sum(s * s))

    # spread of a variance estimate over the noise run, from the output's
    # autocorrelation
    acf = np.correlate(h, h, mode="full")
    rho = acf / acf[len(h) - 1]
    rel_sd = math.sqrt(2.0 * float(np.sum(rho * rho)) / args.samples)

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as out:
        out.write("# written by dv/gnss/gnss_loop_tf.py\n")
        out.write(f"# {args.mode} mode, loop gains {g * gain_value(*kp):.6f} and {g * gain_value(*ki):.6f} per pulse, "
                  f"lag share {lag:.6f}, poles {' '.join(f'{abs(x):.4f}' for x in poles)}\n")
        out.write(f"mode {args.mode}\n")
        out.write(f"tps {tps}\n")
        out.write(f"kp {kp[0]} {kp[1]}\n")
        out.write(f"ki {ki[0]} {ki[1]}\n")
        out.write(f"latency {latency:.3f}\n")
        out.write(f"settle {settle:.3f}\n")
        out.write(f"step_ticks {step:.6f}\n")
        out.write(f"freq_step_ticks {freq_step:.6f}\n")
        out.write(f"noise_ticks {noise:.6f}\n")
        out.write(f"samples {args.samples}\n")
        out.write(f"output_var_ticks2 {output_var:.9f}\n")
        out.write(f"te_var_ticks2 {te_var:.9f}\n")
        out.write(f"var_rel_sd {rel_sd:.6f}\n")
        out.write(f"count {args.pulses}\n")
        for k in range(args.pulses):
            out.write(f"{k} {te[k, 0]:.3f} {y[k, 0]:.3f} {te_freq[k, 0]:.3f}\n")


if __name__ == "__main__":
    main()
