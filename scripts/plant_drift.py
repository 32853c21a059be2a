#!/usr/bin/env python3
"""ACLR lost by a DPD set learned at one temperature on the nominal plant PA at others."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "dv" / "py"))
import ofdm  # noqa: E402
from check_loop import FULL_SCALE, basis  # noqa: E402
from measure import aclr_db  # noqa: E402

# nominal PA of dv/plant/gd_plant.c by order and tap, and its drift per degree C
NOMINAL = (np.array([[0.988, -0.080, 0.020], [0.040, 0.0, 0.0], [-0.491, 0.060, -0.020],
                     [0.0, 0.0, 0.0], [0.148, -0.030, 0.0], [0.010, 0.0, 0.0],
                     [0.017, 0.0, 0.0]])
           + 1j * np.array([[0.0, 0.030, -0.010], [0.020, 0.010, 0.0], [0.316, -0.040, 0.0],
                            [-0.030, 0.0, 0.0], [-0.336, 0.0, 0.0], [0.0, 0.0, 0.0],
                            [0.138, 0.0, 0.0]]))
GAIN = np.array([-0.0015] + [0.005] * 6)
CURVE = np.array([0.0] + [2.0e-5] * 6)
PHASE = np.deg2rad(np.array([0.2] + [0.4] * 6))
ENV_SHIFT = 3
TIKH = 16


def amplifier(drive, delta):
    factor = (1.0 + GAIN * delta + CURVE * delta * delta) * np.exp(1j * PHASE * delta)
    output = np.zeros_like(drive)
    for tap in range(3):
        past = np.concatenate([np.zeros(tap, complex), drive[:drive.size - tap]])
        for order in range(7):
            output += NOMINAL[order, tap] * factor[order] * past * np.abs(past) ** order
    return output


def learn(columns, x, delta, weights, steps):
    """Direct learning in double precision with the solver's Tikhonov term."""
    gram = columns.conj().T @ columns
    load = np.max(gram.diagonal().real) * 2.0 ** -TIKH * np.eye(columns.shape[1])
    for _ in range(steps):
        y = amplifier(columns @ weights, delta)
        error = x - y / (np.vdot(x, y) / np.vdot(x, x))
        weights = weights + np.linalg.solve(gram + load, columns.conj().T @ error)
    return weights


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--samples", type=int, default=40000)
    parser.add_argument("--steps", type=int, default=4)
    args = parser.parse_args()

    i, q = ofdm.quantize(ofdm.waveform(args.seed, 4, 1), -15.0)
    samples = (i[0] + 1j * q[0])[:args.samples].astype(complex)
    zero = np.zeros_like(samples)
    columns = basis(samples, zero, zero, ENV_SHIFT)
    x = samples / FULL_SCALE
    identity = np.zeros(columns.shape[1], complex)
    identity[0] = 1.0

    bypass = aclr_db(amplifier(columns @ identity, 0.0)[8:])
    learned = learn(columns, x, 0.0, identity, args.steps)
    own = aclr_db(amplifier(columns @ learned, 0.0)[8:])
    print(f"bypass {bypass:.1f} dBc, set learned at the reference {own:.1f} dBc")
    print("degrees C away  ACLR  lost")
    for delta in (8, 16, 24, 32, 40):
        value = aclr_db(amplifier(columns @ learned, float(delta))[8:])
        print(f"{delta:14d}  {value:5.1f}  {value - own:4.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
