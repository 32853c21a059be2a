#!/usr/bin/env python3
"""ACLR of the temperature step on the plant, against the set it replaced and a NumPy solution."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from check_loop import (FULL_SCALE, SETTLE_SAMPLES, Capture, Reference, figure, load,  # noqa: E402
                        locate, neighbors)
from measure import CheckError  # noqa: E402

WINDOWS = ("loop_first", "loop_second", "loop_replaced", "loop_step")


def read_temperature_events(path):
    events = {"points": None, "generation": {}, "chain": {}}
    try:
        lines = pathlib.Path(path).read_text().splitlines()
    except OSError as error:
        raise CheckError(f"{path}: {error}") from error
    for number, line in enumerate(lines, 1):
        words = line.split()
        try:
            if words[0] == "points":
                events["points"] = [int(word) for word in words[1:6]]
            elif words[0] == "generation":
                events["generation"][(words[1], int(words[2]))] = (int(words[3]), int(words[4]))
            elif words[0] == "chain":
                events["chain"][(words[1], int(words[2]))] = [int(word) for word in words[3:7]]
            elif words[0] != "temperature":
                raise ValueError(f"unknown entry {words[0]}")
        except (IndexError, ValueError) as error:
            raise CheckError(f"{path}:{number}: {error}") from error
    if events["points"] is None:
        raise CheckError(f"{path}: no temperatures")
    return events


def weights_in_use(reference, window, chain):
    """The coefficient set behind the chain's DAC samples of a window, by least squares."""
    a, b = neighbors(reference.envs[chain], chain, reference.plant.chains)
    columns = reference.columns(chain, window.actuator[chain], window.actuator[a],
                                window.actuator[b], window.hit[chain])[SETTLE_SAMPLES:]
    applied = window.dac[chain][SETTLE_SAMPLES:] / FULL_SCALE
    weights = np.linalg.lstsq(columns, applied, rcond=None)[0]
    reference.residuals.append(np.linalg.norm(columns @ weights - applied)
                               / np.linalg.norm(applied))
    return weights


def capture_after(folder, events, actuator, hits, reference, chain, cycle):
    """First complete capture of the chain exported after the cycle.

    The chain is taken from the trailer, because with two inputs an export can wait for the
    other input's export while its own buffer takes the next capture.
    """
    pair = neighbors(events["env"][chain], chain, reference.plant.chains)
    for name, _, _, fall, _ in events["captures"]:
        if fall <= cycle:
            continue
        if name not in events["trailers"]:
            raise CheckError(f"{name}: no trailer in the events")
        capture = Capture(folder / f"{name}.txt", events["trailers"][name])
        if capture.chain != chain or not capture.complete:
            continue
        if capture.live != (True, True):
            raise CheckError(f"{name}: neighbors live {capture.live}")
        locate(capture, actuator, hits, chain, pair, name)
        return name, capture
    raise CheckError(f"chain {chain}: no complete capture exported after the step")


def main():
    if len(sys.argv) != 2:
        print(f"usage: {sys.argv[0]} RUN_FOLDER")
        return 2
    folder = pathlib.Path(sys.argv[1])
    try:
        plant, events, names, windows, actuator, hits = load(folder)
        temperature = read_temperature_events(folder / "temp_events.txt")
        missing = [name for name in WINDOWS if name not in windows]
        if missing:
            raise CheckError(f"windows {missing} not dumped")
        if plant.reference is None:
            raise CheckError("the plant wrote no temperature drift")
        first, second, middle, first_point, second_point = temperature["points"]
        reference = Reference(plant, events["env"], events["solve_ctrl"], 0)
        step_window = windows["loop_step"]
        rows = []
        for chain in range(plant.chains):
            for name in ("loop_replaced", "loop_step"):
                earlier, later = temperature["generation"].get((name, chain), (-1, -2))
                if earlier != later:
                    raise CheckError(f"{name}: chain {chain} from bank generations {earlier} "
                                     f"to {later}")
            for name, value in (("loop_first", first), ("loop_second", second),
                                ("loop_replaced", middle), ("loop_step", middle)):
                held = plant.temperature(chain, windows[name].cycles)
                if held != value:
                    raise CheckError(f"{name}: chain {chain} at {held}, expected {value}")
            measured = {name: figure(windows[name].pa[chain], windows[name], chain, 0)
                        for name in ("loop_bypass",) + WINDOWS}
            first_set = weights_in_use(reference, windows["loop_first"], chain)
            second_set = weights_in_use(reference, windows["loop_second"], chain)
            stepped = weights_in_use(reference, step_window, chain)
            fraction = (middle - first) / (second - first)
            interpolated = first_set + fraction * (second_set - first_set)
            name, capture = capture_after(folder, events, actuator, hits, reference, chain,
                                          step_window.cycles[-1])
            start, step = reference.solve(capture, chain)
            rows.append({
                "chain": chain,
                "measured": measured,
                "first_at_second": reference.aclr(windows["loop_second"], chain, first_set),
                "first_at_middle": reference.aclr(step_window, chain, first_set),
                "interpolated": reference.aclr(step_window, chain, interpolated),
                "numpy": reference.aclr(step_window, chain, start + step),
                "distance": np.abs(stepped - interpolated).max() / np.abs(interpolated).max(),
                "in_use": np.abs(start - stepped).max() / np.abs(stepped).max(),
                "capture": name,
            })
        if max(reference.residuals) > 1e-2:
            raise CheckError("the 40 columns do not explain the DAC samples of a window")
    except CheckError as error:
        print(f"error: {error}")
        print("FAIL")
        return 1

    def degrees(value):
        return f"{value / 8:g} degrees C"

    print(f"points {first_point} and {second_point} saved at {degrees(first)} and "
          f"{degrees(second)}, step at {degrees(middle)}; SOLVE_CTRL "
          f"0x{events['solve_ctrl']:08x}, slot strobe period {events['slot_period']} cycles")
    print("ACLR at the PA output, dBc")
    print("chain  bypass  first  second  first at  replaced   step  step gain  interpolated  "
          "NumPy  step less")
    print("                              second                                              "
          "       NumPy")
    passed = True
    for row in rows:
        measured = row["measured"]
        gain = measured["loop_replaced"] - measured["loop_step"]
        passed &= gain > 0.0
        print(f"{row['chain']:5d}  {measured['loop_bypass']:6.1f}  {measured['loop_first']:5.1f}"
              f"  {measured['loop_second']:6.1f}  {row['first_at_second']:8.1f}"
              f"  {measured['loop_replaced']:8.1f}  {measured['loop_step']:5.1f}  {gain:9.1f}"
              f"  {row['interpolated']:12.1f}  {row['numpy']:5.1f}"
              f"  {measured['loop_step'] - row['numpy']:9.1f}")
    print(f"bypass, first and second are measured at {degrees(first)}, {degrees(first)} and "
          f"{degrees(second)}, replaced (the second set) and step at {degrees(middle)}. "
          f"first at second is the first set on the PA at {degrees(second)}. interpolated is "
          f"the table set c(T) of the two saved sets at {degrees(middle)} and NumPy the stepped "
          "set plus a full least-squares step from the first capture after the step ("
          + ", ".join(row["capture"] for row in rows) + "), both through the plant mirror with "
          "the other chains as measured.")
    print("coefficient sets identified from the windows, largest difference relative to the "
          "largest coefficient: stepped set against c(T) "
          + ", ".join(f"{row['distance']:.1e}" for row in rows)
          + ", set of the capture against the stepped set "
          + ", ".join(f"{row['in_use']:.1e}" for row in rows)
          + " (the identification is loose in the weak directions of the basis)")
    print("pass: every chain stepped, each step window from one bank generation, and the "
          "stepped set below the replaced set in ACLR at the step temperature")
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
