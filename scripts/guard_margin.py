#!/usr/bin/env python3
"""Guard margin needed when the plant PA drifts between two observations of a chain.

A set is learned in double precision at one drift gain and judged at another. The guard's
metric E is taken on the PA output with the receiver noise added as a floor. The drift's phase
turns the whole PA input and output, which the complex gain of the aligner takes out, so only
its gain matters. E is held in Q0.16 and a tracked set sits at one or two LSB, so the margin
must also cover the rounding of both values: a stored value of n LSB can stand for a true
value up to n + 1/2, and the verdict's value is that times the drift ratio, rounded.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "dv" / "py"))
import ofdm  # noqa: E402
from check_loop import FULL_SCALE, Plant, basis  # noqa: E402
from plant_drift import NOMINAL, TIKH  # noqa: E402

ENV_SHIFT = 3
DRIFT_GAIN = 0.0116
RX_GAIN = 0.9
NOISE_DBFS = -70.0
MARGIN_LSB = 1.0 / 64


def amplifier(coefficients, drive):
    output = np.zeros_like(drive)
    for tap in range(3):
        past = np.concatenate([np.zeros(tap, complex), drive[:drive.size - tap]])
        for order in range(7):
            output += coefficients[order, tap] * past * np.abs(past) ** order
    return output


def metric(y, x, floor):
    """E of the aligner for PA output y against x, with a noise floor relative to y."""
    cross = np.vdot(x, y)
    return 1.0 - abs(cross) ** 2 / (np.vdot(y, y).real * np.vdot(x, x).real) + floor


def learn(coefficients, columns, x, gain, steps):
    gram = columns.conj().T @ columns
    load = np.max(gram.diagonal().real) * 2.0 ** -TIKH * np.eye(columns.shape[1])
    weights = np.zeros(columns.shape[1], complex)
    weights[0] = 1.0
    for _ in range(steps):
        y = amplifier(coefficients, gain * (columns @ weights))
        error = x - y / (np.vdot(x, y) / np.vdot(x, x))
        weights = weights + np.linalg.solve(gram + load, columns.conj().T @ error)
    return weights


def worst_ratio(coefficients, columns, x, gains, steps):
    """Largest E at one gain of the set learned at another, over E stored at its own gain."""
    worst = (0.0, 0.0, 0.0, 0.0)
    for learned_at in gains:
        weights = learn(coefficients, columns, x, learned_at, steps)
        drive = columns @ weights
        outputs = {g: amplifier(coefficients, g * drive) for g in gains}
        floors = {g: 10.0 ** (NOISE_DBFS / 10.0) / (RX_GAIN ** 2 * np.mean(np.abs(y) ** 2))
                  for g, y in outputs.items()}
        stored = metric(outputs[learned_at], x, floors[learned_at])
        for g in gains:
            judged = metric(outputs[g], x, floors[g])
            ratio = judged / stored
            if ratio > worst[0]:
                worst = (ratio, stored, judged, g - learned_at)
    return worst


def rounded_margin(ratio, largest=16):
    """Smallest margin in steps of 1/64 that passes every stored value of 1 to LARGEST LSB."""
    needed = 0.0
    for stored in range(1, largest + 1):
        judged = np.floor(ratio * (stored + 0.5) + 0.5)
        needed = max(needed, judged / stored)
    return int(np.ceil(needed / MARGIN_LSB - 1e-9))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--plant", type=pathlib.Path, help="plant.txt of a run, for its chains")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--samples", type=int, default=16384)
    parser.add_argument("--steps", type=int, default=4)
    parser.add_argument("--points", type=int, default=5)
    args = parser.parse_args()

    i, q = ofdm.quantize(ofdm.waveform(args.seed, 4, 1), -15.0)
    samples = (i[0] + 1j * q[0])[:args.samples].astype(complex)
    zero = np.zeros_like(samples)
    columns = basis(samples, zero, zero, ENV_SHIFT)
    x = samples / FULL_SCALE
    gains = list(1.0 + DRIFT_GAIN * np.linspace(-1.0, 1.0, args.points))

    if args.plant:
        plant = Plant(args.plant)
        pas = {chain: np.array([[plant.coefficient(chain, order, tap) for tap in range(3)]
                                for order in range(1, 8)]) for chain in range(plant.chains)}
    else:
        pas = {"nominal": NOMINAL}
    print(f"drift gain 1 +- {DRIFT_GAIN}, receiver noise {NOISE_DBFS} dBFS, {args.steps} "
          "full steps at the first gain")
    print("PA        E stored  E judged  gain moved  ratio")
    overall = 0.0
    for name, coefficients in pas.items():
        ratio, stored, judged, moved = worst_ratio(coefficients, columns, x, gains, args.steps)
        overall = max(overall, ratio)
        print(f"{name!s:8}  {stored:.2e}  {judged:.2e}  {moved:+10.4f}  {ratio:5.2f}")
    exact = int(np.ceil(overall / MARGIN_LSB))
    margin = rounded_margin(overall)
    print(f"largest ratio {overall:.3f}: GUARD_MARGIN 0x{exact:02x} ({exact * MARGIN_LSB:.3f}) "
          f"on exact values, 0x{margin:02x} ({margin * MARGIN_LSB:.3f}) on values rounded to "
          "Q0.16 with a stored value of 1 LSB or more")
    return 0


if __name__ == "__main__":
    sys.exit(main())
