#!/usr/bin/env python3
"""Failed guard verdicts of a loop or loop_case run: the new and the last-good set on the PA as it
was at the verdict, from the plant windows dumped before and after each rollback. A verdict that
rolled back a set with a better ACLR than the set it restored fails the run."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from check_loop import (ENVELOPE_MAX, FULL_SCALE, LAGS, SETTLE_SAMPLES, Plant, Window,  # noqa: E402
                        align, basis, clip, delayed, figure, neighbors, read_events)
from error_code import code_value  # noqa: E402
from measure import CheckError, read_table  # noqa: E402

MARGIN_SCALE = 64.0
DEFAULT_MARGIN = 0x60
SETTLE = 1024
IDENTIFIED = 1e-2


def chain_output(plant, dac, cycles, chain, gain=None):
    """PA output of one chain; GAIN replaces the drift by a real gain."""
    lower, upper = plant.couple[chain]
    drive = dac[chain].copy()
    if chain > 0:
        drive = drive + lower * dac[chain - 1]
    if chain < plant.chains - 1:
        drive = drive + upper * dac[chain + 1]
    drive = drive * (plant.drift_at(chain, cycles) if gain is None else gain)
    output = np.zeros_like(drive)
    for tap in range(3):
        past = delayed(drive, tap)
        magnitude = np.abs(past)
        for order in range(1, 8):
            output += plant.coefficient(chain, order, tap) * past * magnitude ** (order - 1)
    return output


def error_metric(pa, applied, x):
    """The aligner's E on the PA output itself, without the receiver. The PA output is aligned
    to the actuator output with the fractional delay of the aligner, because the loop learns
    the set against that alignment and E at a whole-sample lag is far larger."""
    window = slice(128, pa.size - 128)
    aligned, _ = align(pa, applied, window, LAGS)
    y, x = aligned[window], x[window]
    cross = np.vdot(x, y)
    return 1.0 - abs(cross) ** 2 / (np.vdot(y, y).real * np.vdot(x, x).real)


class Verdict:
    """One failed verdict with the two windows and the sets identified in them."""

    def __init__(self, folder, plant, events, actuator, hits, limit, number):
        entry = events["verdicts"][number]
        self.number = number
        self.chain = chain = entry["chain"]
        self.entry = entry
        self.offset = entry["cycle"] - entry["plant_cycle"]
        env = events["env"].get(chain, 0x001f0100)
        self.shift = env & 7
        self.pair = neighbors(env, chain, plant.chains)
        self.windows = {}
        self.sets = {}
        self.fits = {}
        for kind in ("new", "old"):
            name = f"verdict_{number}_{kind}"
            if name not in events["verdict_windows"]:
                raise CheckError(f"{name}: not dumped")
            window = Window(folder / f"{name}.txt", plant.chains)
            window.actuator = actuator[:, window.index % actuator.shape[1]]
            window.hit = hits[:, window.index % actuator.shape[1]]
            columns = self.columns(window, limit)
            applied = window.dac[chain] / FULL_SCALE
            weights = np.linalg.lstsq(columns[SETTLE_SAMPLES:], applied[SETTLE_SAMPLES:],
                                      rcond=None)[0]
            self.fits[kind] = (np.linalg.norm(columns @ weights - applied)
                               / np.linalg.norm(applied))
            self.windows[kind] = window
            self.sets[kind] = weights
        # the rollback must land after the window of the new set, and before the other window
        counts = events["verdict_counts"].get(f"verdict_{number}_new")
        later = events["verdict_counts"].get(f"verdict_{number}_old")
        self.rolled_in_window = counts is None or not counts[1] == counts[3] == counts[4]
        self.not_rolled = later is None or not later[1] == later[3] > later[4]
        self.limit = limit

    def columns(self, window, limit):
        a, b = self.pair
        return basis(window.actuator[self.chain], window.actuator[a], window.actuator[b],
                     self.shift, window.hit[self.chain], limit)

    def applied(self, kind):
        """Actuator output of the chain with set KIND on the samples of the new window."""
        return self.columns(self.windows["new"], self.limit) @ self.sets[kind]

    def output(self, plant, kind, cycles=None, gain=None):
        """PA output of the chain with set KIND in place of the one on air in the new window."""
        window = self.windows["new"]
        dac = window.dac / FULL_SCALE
        dac[self.chain] = self.applied(kind)
        return chain_output(plant, dac, window.cycles if cycles is None else cycles, self.chain,
                            gain)

    def metric(self, plant, kind, cycles=None, gain=None):
        return error_metric(self.output(plant, kind, cycles, gain), self.applied(kind), self.x())

    def x(self):
        return self.windows["new"].actuator[self.chain] / FULL_SCALE


def capture_cycles(events, verdict):
    """Plant cycles of the capture judged and of the capture before it, from the picks."""
    picks = [pick for pick in events["picks"]
             if pick[1] == verdict.chain and pick[3] <= verdict.entry["cycle"]]
    if len(picks) < 2:
        return None, None
    return tuple(pick[3] - 4096 - verdict.offset for pick in picks[-2:])


def intervals(events):
    """Longest time between two swaps seen of each chain, and the last cycle polled."""
    seen, longest = {}, {}
    last = 0
    for cycle, chain, _, swaps, _ in events["status"]:
        last = max(last, cycle)
        if chain in seen and swaps > seen[chain][1]:
            longest[chain] = max(longest.get(chain, 0), cycle - seen[chain][0])
        if chain not in seen or swaps > seen[chain][1]:
            seen[chain] = (cycle, swaps)
    return longest, last


def main():
    if len(sys.argv) != 2:
        print(f"usage: {sys.argv[0]} RUN_FOLDER")
        return 2
    folder = pathlib.Path(sys.argv[1])
    try:
        plant = Plant(folder / "plant.txt")
        events = read_events(folder / "loop_events.txt")
        signal = read_table(folder / "ofdm.txt", 2 * plant.chains)
        inputs = (signal[:, 0::2] + 1j * signal[:, 1::2]).T
        clip_level = events.get("clip_level", 0)
        if clip_level:
            actuator, hits = clip(inputs, clip_level)
            limit = min(clip_level * clip_level, ENVELOPE_MAX)
        else:
            actuator, hits = inputs.copy(), np.zeros(inputs.shape, bool)
            limit = ENVELOPE_MAX
        verdicts = [Verdict(folder, plant, events, actuator, hits, limit, number)
                    for number in sorted(events["verdicts"])]
    except CheckError as error:
        print(f"error: {error}")
        print("FAIL")
        return 1

    longest, last = intervals(events)
    if longest:
        chain = max(longest, key=longest.get)
        print(f"longest time between two swaps seen: {longest[chain]} cycles (chain {chain}), "
              f"polls up to cycle {last}")
    margin = events.get("guard_margin", DEFAULT_MARGIN)
    print(f"{len(verdicts)} failed verdicts (CH_STATUS.RESULT 6), GUARD_MARGIN 0x{margin:04x}")
    if not verdicts:
        print("PASS")
        return 0
    depth = plant.gain_depth
    print("ACLR in dBc of the set rolled back (new) and the set restored (old) on the PA at the "
          "verdict. E: NumPy on the PA output without the receiver (new set at the verdict, "
          "last-good set at the verdict and at the capture before, where its metric was "
          "stored), and the values of the CH_ERR codes as read after the verdict")
    print("verdict  chain  plant cycle  interval  ACLR new  ACLR old  loss dB  E new     E old     "
          "E old before  NumPy ratio  E_last    E_stored  CH_ERR ratio  swept ratio")
    worst = 0.0
    needed = 0.0
    failures = []
    for verdict in verdicts:
        chain = verdict.chain
        window = verdict.windows["new"]
        aclr_new = figure(verdict.output(plant, "new"), window, chain, clip_level)
        aclr_old = figure(verdict.output(plant, "old"), window, chain, clip_level)
        e_new, e_old = verdict.metric(plant, "new"), verdict.metric(plant, "old")
        stored, judged = capture_cycles(events, verdict)
        if stored is not None:
            cycles = stored + np.arange(window.cycles.size)
            e_store = verdict.metric(plant, "old", cycles)
            interval = judged - stored
        else:
            e_store, interval = float("nan"), -1

        # the drift's gain over its full swing, for the set that failed and the one it replaced
        gains = 1.0 + depth * np.linspace(-1.0, 1.0, 9)
        swept_new = [verdict.metric(plant, "new", gain=g) for g in gains]
        swept_old = [verdict.metric(plant, "old", gain=g) for g in gains]
        swept = max(swept_new) / min(swept_old)
        worst = max(worst, swept)
        last = float(code_value(verdict.entry["last"]))
        kept = float(code_value(verdict.entry["stored"]))
        needed = max(needed, last / kept)
        ratio = e_new / e_store if e_store == e_store else float("nan")
        print(f"{verdict.number:7d}  {chain:5d}  {window.cycles[0]:11.0f}  {interval:8d}  "
              f"{aclr_new:8.2f}  {aclr_old:8.2f}  {aclr_new - aclr_old:7.2f}  {e_new:.2e}  "
              f"{e_old:.2e}  {e_store:12.2e}  {ratio:11.2f}  {last:.2e}  {kept:.2e}  "
              f"{last / kept:12.2f}  {swept:11.2f}")
        if verdict.rolled_in_window:
            failures.append(f"verdict {verdict.number}: the rollback did not wait for the end of "
                            "the window of the new set, so the set rolled back is not known")
        elif verdict.not_rolled:
            failures.append(f"verdict {verdict.number}: the window of the restored set was not "
                            "dumped after the rollback alone")
        elif aclr_new < aclr_old:
            failures.append(f"verdict {verdict.number}: chain {chain} rolled back a set "
                            f"{aclr_old - aclr_new:.2f} dB better than the one restored")
    print(f"swept ratio: largest E of the new set over the smallest E of the last-good set with "
          f"the drift gain swept over 1 +- {depth}, largest {worst:.2f}")
    print(f"largest CH_ERR ratio {needed:.2f} against the margin {(margin & 0xff) / MARGIN_SCALE:.3f}")
    bad = [v for v in verdicts if max(v.fits.values()) > IDENTIFIED]
    if bad:
        failures.append(f"sets not identified to {IDENTIFIED} in verdicts "
                        f"{', '.join(str(v.number) for v in bad)}")
    for failure in failures:
        print(failure)
    print("FAIL" if failures else "PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
