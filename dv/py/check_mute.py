#!/usr/bin/env python3
"""Neighbor A terms of the set that was updated while neighbor A was muted."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from check_loop import FULL_SCALE, SOLVE_WINDOW, Capture, basis  # noqa: E402
from measure import CheckError  # noqa: E402

CHAIN = 0
NEIGHBOR_A = slice(34, 37)
NEIGHBOR_B = slice(37, 40)
# a plain update moves the neighbor A terms by about the plant's coupling of -30 dB
LIMIT = 0.005


def read_events(path):
    envs, captures, unmuted = {}, [], None
    try:
        lines = pathlib.Path(path).read_text().splitlines()
    except OSError as error:
        raise CheckError(f"{path}: {error}") from error
    for number, line in enumerate(lines, 1):
        words = line.split()
        try:
            if words[0] == "env":
                envs[int(words[1])] = int(words[2])
            elif words[0] == "unmuted":
                unmuted = int(words[1])
            elif words[0] == "capture":
                captures.append((words[1], int(words[3]), int(words[4])))
        except (IndexError, ValueError) as error:
            raise CheckError(f"{path}:{number}: {error}") from error
    if unmuted is None or CHAIN not in envs:
        raise CheckError(f"{path}: no unmute or no CH_ENV of chain {CHAIN}")
    names = [name for name, chain, fall in captures if chain == CHAIN and fall > unmuted]
    if not names:
        raise CheckError(f"{path}: no capture of chain {CHAIN} after the unmute")
    return envs[CHAIN], names[0]


def main():
    if len(sys.argv) != 2:
        print(f"usage: {sys.argv[0]} RUN_FOLDER")
        return 2
    folder = pathlib.Path(sys.argv[1])
    try:
        env, name = read_events(folder / "loop_events.txt")
        capture = Capture(folder / f"{name}.txt")
        if not np.any(capture.a[SOLVE_WINDOW]):
            raise CheckError(f"{name}: neighbor A is silent, its terms cannot be seen")
        columns = basis(capture.x, capture.a, capture.b, env & 7)[SOLVE_WINDOW]
        applied = capture.y[SOLVE_WINDOW] / FULL_SCALE
        weights = np.linalg.lstsq(columns, applied, rcond=None)[0]
        residual = np.linalg.norm(columns @ weights - applied) / np.linalg.norm(applied)
        if residual > 1e-2:
            raise CheckError(f"{name}: the 40 columns leave {residual:.1e} of the actuator output")
    except CheckError as error:
        print(f"error: {error}")
        print("FAIL")
        return 1
    largest_a = np.abs(weights[NEIGHBOR_A]).max()
    largest_b = np.abs(weights[NEIGHBOR_B]).max()
    print(f"{name}: set in use identified to {residual:.1e}, largest neighbor A term "
          f"{largest_a:.2e}, largest neighbor B term {largest_b:.2e}, limit {LIMIT} for A")
    passed = largest_a <= LIMIT
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
