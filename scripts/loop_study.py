#!/usr/bin/env python3
"""Loop ACLR solved again in double precision under other settings, from a loop test run."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "dv" / "py"))
from check_loop import (CAPTURE_LENGTH, COLUMNS, ENVELOPE_MAX, FULL_SCALE, LAGS,  # noqa: E402
                        SOLVE_WINDOW, Capture, align, basis, figure, load, neighbors,
                        swap_cycles)
from measure import CheckError  # noqa: E402

# other ways to share 40 columns: the neighbor terms given to orders 6 and 7 of taps 1 and 2 and
# to two more lagged envelopes, and orders 6 and 7 on every tap with lagged envelopes of order 3
NO_NEIGHBOR = ([column for column in COLUMNS if column[0] < 12]
               + [(3, 6), (3, 7), (6, 6), (6, 7), (1, 7), (2, 5)])
DEEP_TAPS = ([(b, k) for b in (0, 3, 6, 9) for k in range(1, 8)]
             + [(b, 3) for b in (1, 4, 7, 10, 2, 5)]
             + [(12, 1), (12, 3), (13, 1), (14, 1), (14, 3), (15, 1)])
LAYOUTS = {"spec": COLUMNS, "no_neighbor": NO_NEIGHBOR, "deep_taps": DEEP_TAPS}


class Setting:
    def __init__(self, name, env_shift=3, tikh=16, relative=False, layout="spec", gain="ls",
                 length=None, updates=2):
        self.name = name
        self.env_shift = env_shift
        self.tikh = tikh
        self.relative = relative
        self.layout = LAYOUTS[layout]
        self.gain = gain
        self.length = length
        self.updates = updates


def settings():
    rows = [Setting("ENV_SHIFT 3 with maxdiag * 2^-16")]
    rows += [Setting(f"maxdiag * 2^-{t}", tikh=t) for t in (12, 20, 24, 28)]
    rows += [Setting(f"G_jj * 2^-{t}", tikh=t, relative=True) for t in (8, 10, 12, 16, 20)]
    rows += [Setting(f"ENV_SHIFT {shift}", env_shift=shift) for shift in (2, 1, 0)]
    rows += [Setting(f"ENV_SHIFT 2 and G_jj * 2^-{t}", env_shift=2, tikh=t, relative=True)
             for t in (10, 12)]
    rows += [Setting(f"basis {name}", layout=name) for name in ("no_neighbor", "deep_taps")]
    rows += [Setting("gain from the first update held", gain="held"),
             Setting("gain from samples below the rms", gain="small")]
    rows += [Setting("window of 16384 samples in made captures", length=16384)]
    rows += [Setting("six updates", updates=6),
             Setting("six updates with ENV_SHIFT 2", env_shift=2, updates=6)]
    return rows


def envelope_top(x, env_shift, hit=None, limit=ENVELOPE_MAX):
    power = np.minimum(x.real.astype(np.int64) ** 2 + x.imag.astype(np.int64) ** 2, ENVELOPE_MAX)
    if hit is not None:
        power = np.where(hit, limit, power)
    return np.count_nonzero(np.minimum(power << env_shift, 2 ** 31 - 1) >> 25 == 63)


class Study:
    def __init__(self, folder, chains=None):
        self.folder = folder
        (self.plant, self.events, self.names, self.windows, self.actuator,
         self.hits) = load(folder)
        self.chains = self.plant.chains
        self.clip_level = self.events.get("clip_level", 0)
        self.limit = (min(self.clip_level ** 2, ENVELOPE_MAX) if self.clip_level
                      else ENVELOPE_MAX)
        self.pairs = [neighbors(self.events["env"][c], c, self.chains)
                      for c in range(self.chains)]
        self.rx_gain, self.noise = self.receiver()
        # chains left out keep the identity set
        self.studied = list(range(self.chains)) if chains is None else chains
        self.captures = {c: self.exported(c) for c in self.studied}

    def receiver(self):
        gain = sigma = None
        for line in (self.folder / "plant.txt").read_text().splitlines():
            words = line.split()
            if words[0] == "rx_gain":
                gain = complex(float(words[1]), float(words[2]))
            elif words[0] == "noise_sigma":
                sigma = float(words[1])
        return gain, sigma

    def exported(self, chain):
        """The run's captures of the chain before each swap: (capture, start index, cycle)."""
        swaps = swap_cycles(self.events, chain)
        found = []
        for update in range(1, len(swaps) + 1):
            earlier = swaps[update - 2] if update > 1 else 0
            used = [entry for entry in self.events["captures"]
                    if entry[2] == chain and earlier < entry[3] < swaps[update - 1]]
            name, _, _, fall, _ = used[-1]
            capture = Capture(self.folder / f"{name}.txt", self.events["trailers"][name])
            starts = [start for start in np.nonzero(self.actuator[chain] == capture.x[0])[0]
                      if np.all(self.actuator[chain, (start + np.arange(CAPTURE_LENGTH))
                                                  % self.actuator.shape[1]] == capture.x)]
            found.append((capture, starts[0], fall - CAPTURE_LENGTH))
        return found

    def columns(self, setting, chain, index):
        a, b = self.pairs[chain]
        size = self.actuator.shape[1]
        return basis(self.actuator[chain, index % size], self.actuator[a, index % size],
                     self.actuator[b, index % size], setting.env_shift,
                     self.hits[chain, index % size], self.limit, setting.layout)

    def made_capture(self, setting, weights, chain, start, cycle, length):
        """Sample indices and the aligned observation made by the PA mirror and the receiver."""
        index = start + np.arange(length)
        dac = self.dac(setting, weights, index)
        pa = self.plant.outputs(dac, cycle + np.arange(length),
                                temperatures=[None] * self.chains)[chain]
        noise = self.noise * (self.random.standard_normal(length)
                              + 1j * self.random.standard_normal(length))
        return index, FULL_SCALE * (self.rx_gain * pa + noise)

    def dac(self, setting, weights, index):
        dac = self.actuator[:, index % self.actuator.shape[1]] / FULL_SCALE
        for chain in self.studied:
            dac[chain] = self.columns(setting, chain, index) @ weights[chain]
        return dac

    def solve(self, setting, columns, x, y, gain):
        if setting.gain == "small":
            small = np.abs(x) < np.sqrt(np.mean(np.abs(x) ** 2))
            gain = np.vdot(x[small], y[small]) / np.vdot(x[small], x[small])
        elif gain is None or setting.gain == "ls":
            gain = np.vdot(x, y) / np.vdot(x, x)
        error = x - y / gain
        gram = columns.conj().T @ columns
        diagonal = gram.diagonal().real
        load = (diagonal if setting.relative else diagonal.max()) * 2.0 ** -setting.tikh
        return np.linalg.solve(gram + load * np.eye(len(diagonal)), columns.conj().T @ error), gain

    def run(self, setting):
        """ACLR improvement of every chain after the setting's updates, each chain's in turn."""
        self.random = np.random.default_rng(1)
        weights = [np.zeros(len(setting.layout), complex) for _ in range(self.chains)]
        for w in weights:
            w[setting.layout.index((0, 1))] = 1.0
        gains = [None] * self.chains
        for update in range(setting.updates):
            for chain in self.studied:
                exported = self.captures[chain]
                capture, start, cycle = exported[min(update, len(exported) - 1)]
                # The identity set makes the first capture the same under every setting. A later
                # capture of the run came from the run's own set, so the PA mirror makes one.
                if setting.length is None and update == 0:
                    index = start + np.arange(CAPTURE_LENGTH)
                    observed, _ = align(capture.observed, capture.y, SOLVE_WINDOW, LAGS)
                    window = SOLVE_WINDOW
                else:
                    length = setting.length or CAPTURE_LENGTH
                    index, observed = self.made_capture(setting, weights, chain, start, cycle,
                                                        length)
                    window = (SOLVE_WINDOW if setting.length is None
                              else slice(SOLVE_WINDOW.start, length - SOLVE_WINDOW.start))
                columns = self.columns(setting, chain, index)[window]
                x = self.actuator[chain, index[window] % self.actuator.shape[1]] / FULL_SCALE
                step, gain = self.solve(setting, columns, x, observed[window],
                                        gains[chain] if setting.gain == "held" else None)
                gains[chain] = gains[chain] if gains[chain] is not None else gain
                weights[chain] = weights[chain] + step
        last = self.windows[self.names[-1]]
        pa = self.plant.outputs(self.dac(setting, weights, last.index), last.cycles)
        bypass = self.windows["loop_bypass"]
        return [figure(bypass.pa[c], bypass, c, self.clip_level)
                - figure(pa[c], last, c, self.clip_level) for c in self.studied]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folders", nargs="+", type=pathlib.Path, help="run folders of loop tests")
    parser.add_argument("--only", help="comma-separated setting names to run")
    parser.add_argument("--chains", help="comma-separated chains to study, the others left at "
                        "the identity set")
    args = parser.parse_args()
    chosen = settings()
    if args.only:
        chosen = [s for s in chosen if s.name in args.only.split(",")]
    try:
        chains = [int(chain) for chain in args.chains.split(",")] if args.chains else None
        studies = [Study(folder, chains) for folder in args.folders]
    except (CheckError, OSError, IndexError) as error:
        print(f"error: {error}")
        return 1
    for study in studies:
        print(f"{study.folder}: samples at the top LUT entry in the first capture, "
              "ENV_SHIFT 3 and 2, by chain")
        for chain in study.studied:
            capture = study.captures[chain][0][0]
            counts = [envelope_top(capture.x[SOLVE_WINDOW], shift, capture.hit[SOLVE_WINDOW],
                                   study.limit) for shift in (3, 2)]
            print(f"  chain {chain}: {counts[0]} and {counts[1]} of {3840}")
    print("improvement over bypass, dB, by run folder and chain")
    for setting in chosen:
        figures = []
        for study in studies:
            figures += [f"{value:5.1f}" for value in study.run(setting)]
        print(f"{setting.name:<48} {' '.join(figures)}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
