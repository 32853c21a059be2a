#!/usr/bin/env python3
"""Error metric E of the exported captures of a loop test, step by step from the PA output.

The plant mirror makes the PA output of each capture, and E is taken from it through the
aligner's delay, the interpolator, the receiver noise and a bit model of the aligner.
"""

import argparse
import copy
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "dv" / "py"))
from check_loop import (CAPTURE_LENGTH, ENVELOPE_MAX, FULL_SCALE, LAGS,  # noqa: E402
                        SETTLE_SAMPLES, SOLVE_WINDOW, Capture, Reference, align, basis,
                        lagrange_weights, load, neighbors, step_sequence)
from check_verdicts import chain_output  # noqa: E402
from measure import CheckError  # noqa: E402

LSB = 2.0 ** -16
PAD = 256
SINC_HALF = 64
TAP_FRAC = 16
MU_BITS = 14
FLOOR_STEPS = 4
STEPS = ("floor", "best", "estimate", "lagrange", "noise", "quantized", "fixed", "unrounded",
         "register")
NAMES = {
    "floor": "PA output, set converged on the capture, best delay",
    "best": "PA output, set in use, best delay",
    "estimate": "PA output at the aligner's delay, ideal interpolation",
    "lagrange": "PA output at the aligner's delay, 8-tap Lagrange",
    "noise": "plus receiver noise drawn again, unquantized",
    "quantized": "the capture itself, double precision",
    "fixed": "capture through the fixed-point interpolator, exact sums",
    "unrounded": "the aligner's delay and math unit in fixed point, before rounding",
    "register": "CH_ERR as read",
}


def metric(y, x):
    cross = np.vdot(x, y)
    return 1.0 - abs(cross) ** 2 / (np.vdot(y, y).real * np.vdot(x, x).real)


def sinc_delay(samples, positions):
    """Band-limited value of the samples at fractional positions, Kaiser-windowed sinc."""
    base = np.floor(positions).astype(int)
    frac = positions - base
    offsets = np.arange(-SINC_HALF + 1, SINC_HALF + 1)
    taps = np.sinc(offsets[None, :] - frac[:, None]) * np.kaiser(2 * SINC_HALF, 10.0)[None, :]
    return np.sum(samples[base[:, None] + offsets[None, :]] * taps, axis=1)


def farrow_taps(delay):
    """Taps of the interpolator as the RTL evaluates them: mu truncated to 14 bits, each node
    product rounded to Q.14 and the weight product to Q2.16."""
    quantized = np.floor(delay * 2.0 ** TAP_FRAC) / 2.0 ** TAP_FRAC
    mu = int(np.floor((quantized - np.floor(quantized)) * 2 ** MU_BITS))
    denominators = (5040, 720, 240, 144)
    weights = [-((2 ** 24 + d // 2) // d) if k % 2 == 0 else (2 ** 24 + d // 2) // d
               for k, d in enumerate(denominators)]
    weights = weights + [-w for w in reversed(weights)]
    taps = []
    for index in range(8):
        nodes = [mu + ((3 - j) << MU_BITS) for j in range(8) if j != index]
        value = nodes[0]
        for node in nodes[1:]:
            value = (value * node + (1 << 13)) >> MU_BITS
        taps.append((value * weights[index] + (1 << 21)) >> 22)
    return int(np.floor(quantized)), taps


def reciprocal(value):
    """Mantissa and shift of the restoring divider: floor(2^70 / (value << shift))."""
    shift = 48 - value.bit_length()
    return (1 << 70) // (value << shift), shift


def round_shift(product, shift):
    if shift == 0:
        return product
    return ((product >> (shift - 1)) + 1) >> 1


def clamp(value, width):
    return max(min(value, (1 << (width - 1)) - 1), -(1 << (width - 1)))


def leading(value, signed):
    """Leading zeros of a 48-bit value, or for a signed one the bits below the sign that equal
    it."""
    if not signed:
        return 48 - value.bit_length()
    return 47 - (value if value >= 0 else ~value).bit_length()


def mantissa(value, count):
    return ((value << count) & ((1 << 48) - 1)) >> 24


def signed_mantissa(value, count):
    top = mantissa(value, count)
    return top - (1 << 24) if top >= 1 << 23 else top


def fixed_delay(observed, reference, window):
    """Whole lag and fractional delay as the correlator and the fit compute them."""
    sums = []
    for lag in LAGS:
        total = np.sum(observed[window].astype(complex)
                       * np.conj(reference[window - lag]).astype(complex))
        sums.append((int(total.real), int(total.imag)))
    shift = 0
    while shift < 28 and all(-(1 << 42) <= value < (1 << 42) for pair in sums for value in pair):
        sums = [(re << 1, im << 1) for re, im in sums]
        shift += 1
    power = [(re >> 28) ** 2 + (im >> 28) ** 2 for re, im in sums]
    peak = max(range(len(power)), key=lambda k: (power[k], -k))
    delta = 0
    if 0 < peak < len(power) - 1:
        left, center, right = power[peak - 1:peak + 2]
        denominator = 2 * (2 * center - left - right)
        if denominator > 0:
            recip, count = reciprocal(denominator)
            numerator = (right - left) << count
            numerator = (numerator >> 23) & ((1 << 25) - 1)
            numerator -= (1 << 25) if numerator >= 1 << 24 else 0
            delta = clamp(round_shift(numerator * recip, 31), 17)
    return LAGS[peak] + delta / 2.0 ** 16


def fixed_metric(y, x):
    """E as the aligner's math unit computes it from the exact sums: 24-bit mantissas, the
    restoring reciprocal and one rounding shift, in LSB."""
    y = y.astype(complex)
    x = x.astype(complex)
    sxx = int(np.sum(x.real ** 2 + x.imag ** 2))
    syy = int(np.sum(y.real ** 2 + y.imag ** 2))
    cross = np.sum(y * np.conj(x))
    re, im = int(cross.real), int(cross.imag)
    sxx_zeros, syy_zeros = leading(sxx, False), leading(syy, False)
    signs = min(leading(re, True), leading(im, True))
    sxx_mant, syy_mant = mantissa(sxx, sxx_zeros), mantissa(syy, syy_zeros)
    re_mant, im_mant = signed_mantissa(re, signs), signed_mantissa(im, signs)
    sxx_exp, syy_exp, syx_exp = 24 - sxx_zeros, 24 - syy_zeros, 24 - signs
    denominator = syy_mant * sxx_mant
    magnitude = re_mant ** 2 + im_mant ** 2
    recip, count = reciprocal(denominator)
    product = ((magnitude >> 23) & ((1 << 24) - 1)) * recip
    shift = 31 + syy_exp + sxx_exp - 2 * syx_exp - count
    register = min(max((1 << 16) - clamp(round_shift(product, shift), 20), 0), (1 << 16) - 1)
    return register, 2.0 ** 16 - product / 2.0 ** shift


def fixed_interpolation(observed, delay, index):
    base, taps = farrow_taps(delay)
    total = np.zeros(index.size, complex)
    for k, tap in enumerate(taps):
        total += tap * observed[index + base + k - 3]
    rounded = np.floor((total.real + 2 ** 15) / 2 ** 16) + 1j * np.floor(
        (total.imag + 2 ** 15) / 2 ** 16)
    return np.clip(rounded.real, -32768, 32767) + 1j * np.clip(rounded.imag, -32768, 32767)


def lagrange(samples, position, index):
    base = int(np.floor(position))
    total = np.zeros(index.size, complex)
    for offset, weight in zip(range(-3, 5), lagrange_weights(position - base)):
        total += weight * samples[index + base + offset]
    return total


def best_delay(samples, x, index, start):
    """Delay of the band-limited samples that gives the smallest E, and that E."""
    def value(delay):
        return metric(sinc_delay(samples, index + delay), x)
    grid = start + np.linspace(-0.08, 0.08, 17)
    values = [value(d) for d in grid]
    k = int(np.clip(np.argmin(values), 1, len(grid) - 2))
    left, center, right = values[k - 1:k + 2]
    step = grid[1] - grid[0]
    curve = left - 2 * center + right
    delay = grid[k] + (0.5 * step * (left - right) / curve if curve > 0 else 0.0)
    return delay, value(delay)


class Run:
    def __init__(self, folder):
        self.folder = folder
        (self.plant, self.events, self.names, self.windows, self.actuator,
         self.hits) = load(folder)
        self.chains = self.plant.chains
        clip_level = self.events.get("clip_level", 0)
        self.limit = min(clip_level ** 2, ENVELOPE_MAX) if clip_level else ENVELOPE_MAX
        self.rx_gain, self.sigma = self.receiver()
        lines = (folder / "loop_events.txt").read_text().splitlines()
        self.polls = [tuple(int(w) for w in line.split()[1:7])
                      for line in lines if line.startswith("poll ")]
        self.captures = [(line.split()[1], *(int(w) for w in line.split()[2:8]))
                         for line in lines if line.startswith("capture ")]
        self.sets = self.identify()
        self.uncoupled = copy.copy(self.plant)
        self.uncoupled.couple = {chain: (0j, 0j) for chain in self.plant.couple}

    def receiver(self):
        gain = sigma = None
        for line in (self.folder / "plant.txt").read_text().splitlines():
            words = line.split()
            if words[0] == "rx_gain":
                gain = complex(float(words[1]), float(words[2]))
            elif words[0] == "noise_sigma":
                sigma = float(words[1])
        return gain, sigma

    def columns(self, chain, index):
        a, b = neighbors(self.events["env"][chain], chain, self.chains)
        size = self.actuator.shape[1]
        return basis(self.actuator[chain, index % size], self.actuator[a, index % size],
                     self.actuator[b, index % size], self.events["env"][chain] & 7,
                     self.hits[chain, index % size], self.limit)

    def identify(self):
        """Set of every chain after each count of swaps, fitted to a window's DAC samples."""
        sets = {}
        for name in self.names[1:]:
            window = self.windows[name]
            for chain in range(self.chains):
                count = self.events["window_swaps"][name][chain]
                if (chain, count) in sets:
                    continue
                columns = self.columns(chain, window.index)
                sets[(chain, count)] = np.linalg.lstsq(
                    columns[SETTLE_SAMPLES:], window.dac[chain][SETTLE_SAMPLES:] / FULL_SCALE,
                    rcond=None)[0]
        return sets

    def swaps_at(self, chain, cycle):
        count = 0
        for polled, polled_chain, _, updates, _, _ in self.polls:
            if polled_chain == chain and polled <= cycle:
                count = (updates & 0xffff) - self.events["baseline"][chain]
        return count

    def register(self, chain, fall, observations):
        """Last E of the chain once the capture's verdict is in: the first poll that sees the
        capture counted and comes after the alignment, which takes about 8,150 cycles."""
        for polled, polled_chain, _, _, count, error in self.polls:
            if polled_chain == chain and polled >= fall + 8200 and count & 0xffff == observations:
                return error >> 16
        return None

    def converge(self, plant, weights, columns, dac, cycles, chain, target):
        """PA output after more direct-learning steps in double precision on the capture."""
        window = PAD + np.arange(SOLVE_WINDOW.start, SOLVE_WINDOW.stop)
        gram = columns[window].conj().T @ columns[window]
        tikhonov = (self.events["solve_ctrl"] >> 8) & 0x1f
        regularization = np.max(gram.diagonal().real) * 2.0 ** -tikhonov * np.eye(gram.shape[0])
        target = target[SOLVE_WINDOW] / FULL_SCALE
        trial = dac / FULL_SCALE
        for _ in range(FLOOR_STEPS):
            trial[chain] = columns @ weights
            output = chain_output(plant, trial, cycles, chain)[window]
            error = target - output / (np.vdot(target, output) / np.vdot(target, target))
            weights = weights + np.linalg.solve(gram + regularization,
                                                columns[window].conj().T @ error)
        trial[chain] = columns @ weights
        return chain_output(plant, trial, cycles, chain)

    def study(self, entry, held=None, previous=None):
        name, _, chain, fall = entry[:4]
        observations = entry[5]
        capture = Capture(self.folder / f"{name}.txt", self.events["trailers"][name])
        size = self.actuator.shape[1]
        starts = [s for s in np.nonzero(self.actuator[chain] == capture.x[0])[0]
                  if np.all(self.actuator[chain, (s + np.arange(CAPTURE_LENGTH)) % size]
                            == capture.x)]
        if not starts:
            raise CheckError(f"{name}: not a run of the actuator inputs")
        first = fall - CAPTURE_LENGTH
        span = np.arange(-PAD, CAPTURE_LENGTH + PAD)
        index = starts[0] + span
        cycles = first + span

        # DAC samples of the chain and the two beside it
        dac = np.zeros((self.chains, span.size), complex)
        counts = {}
        for other in range(max(chain - 1, 0), min(chain + 2, self.chains)):
            counts[other] = self.swaps_at(other, first)
            if self.swaps_at(other, fall) != counts[other]:
                return {"name": name, "left_out": f"chain {other} swapped during the capture"}
            values = self.columns(other, index) @ self.sets[(other, counts[other])] * FULL_SCALE
            dac[other] = np.round(values.real) + 1j * np.round(values.imag)
        dac[chain, PAD:PAD + CAPTURE_LENGTH] = capture.y
        pa = chain_output(self.plant, dac / FULL_SCALE, cycles, chain)

        # receiver lag
        window = np.arange(SOLVE_WINDOW.start, SOLVE_WINDOW.stop)
        scale = self.rx_gain * FULL_SCALE
        residuals = {lag: np.std(capture.observed[window] - scale * pa[PAD + window + lag])
                     / np.sqrt(2) for lag in range(-4, 5)}
        lag = min(residuals, key=residuals.get)
        clean = scale * pa
        x = capture.x[window]
        result = {"name": name, "chain": chain, "update": counts[chain],
                  "residual": residuals[lag] / (self.sigma * FULL_SCALE)}

        # floor of the basis, with and without the coupling of the neighbors
        columns = self.columns(chain, index)
        start = np.linalg.lstsq(columns[PAD:PAD + CAPTURE_LENGTH], capture.y / FULL_SCALE,
                                rcond=None)[0]
        for key, plant in (("floor", self.plant), ("uncoupled", self.uncoupled)):
            converged = self.converge(plant, start, columns, dac, cycles, chain, capture.x)
            _, result[key] = best_delay(scale * converged, x, PAD + window, 0.0)

        # set of a double-precision solve
        if previous is not None and counts[chain] > 0:
            reference = Reference(self.plant, self.events["env"], self.events["solve_ctrl"],
                                  self.events.get("clip_level", 0))
            _, step = reference.solve(previous, chain)
            mu = step_sequence(self.events["solve_ctrl"], counts[chain])[-1]
            trial = dac.copy() / FULL_SCALE
            values = columns @ (self.sets[(chain, counts[chain] - 1)] + mu * step) * FULL_SCALE
            trial[chain] = (np.round(values.real) + 1j * np.round(values.imag)) / FULL_SCALE
            double = scale * chain_output(self.plant, trial, cycles, chain)
            _, result["double"] = best_delay(double, x, PAD + window, 0.0)

        # the set in use
        aligned, delay = align(capture.observed, capture.y, SOLVE_WINDOW, LAGS)
        result["delay"] = delay
        best, result["best"] = best_delay(clean, x, PAD + window, delay + lag)
        result["best_delay"] = best - lag
        result["estimate"] = metric(sinc_delay(clean, PAD + window + delay + lag), x)
        result["lagrange"] = metric(lagrange(clean, delay + lag, PAD + window), x)

        # noise, quantization and arithmetic
        random = np.random.default_rng(CAPTURE_LENGTH * chain + observations)
        noise = (self.sigma * FULL_SCALE * (random.standard_normal(clean.size)
                                            + 1j * random.standard_normal(clean.size)))
        noisy = np.roll(clean + noise, -lag)[PAD:PAD + CAPTURE_LENGTH]
        result["noise"] = metric(lagrange(noisy, delay, window), x)
        rounded = np.round(noisy.real) + 1j * np.round(noisy.imag)
        result["noise_quantized"] = metric(lagrange(rounded, delay, window), x)
        result["quantized"] = metric(aligned[window], x)
        result["fixed"] = metric(fixed_interpolation(capture.observed, delay, window), x)
        hardware_delay = fixed_delay(capture.observed, capture.y, window)
        result["hardware_delay"] = hardware_delay
        result["bits"], result["unrounded"] = (
            value * LSB for value in fixed_metric(
                fixed_interpolation(capture.observed, hardware_delay, window), x))
        if held is not None:
            result["held"] = metric(fixed_interpolation(capture.observed, held, window), x)
        read = self.register(chain, fall, observations)
        result["register"] = float("nan") if read is None else read * LSB
        result["capture"] = capture
        return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folders", nargs="+", type=pathlib.Path, help="run folders of loop tests")
    parser.add_argument("--first-update", type=int, default=1,
                        help="leave out captures taken before this many updates of the chain")
    args = parser.parse_args()
    results, left_out = [], []
    try:
        for folder in args.folders:
            run = Run(folder)
            learned, before = {}, {}
            for entry in run.captures:
                chain = entry[2]
                result = run.study(entry, learned.get(chain), before.get(chain))
                result["folder"] = folder.parent.name
                if "left_out" in result:
                    left_out.append(result)
                    continue
                result["learned"] = learned.get(chain, float("nan"))
                learned[chain] = result["delay"]
                before[chain] = result.pop("capture")
                results.append(result)
    except (CheckError, OSError, KeyError) as error:
        print(f"error: {error}")
        return 1

    print("E in LSB of Q0.16 by capture; residual is the std of the capture less the mirror over "
          "the receiver noise sigma")
    print(f"{'run':<20} {'capture':<10} chain update residual  delay  learned  best   "
          + " ".join(f"{step[:9]:>9}" for step in STEPS) + "      held")
    for r in results:
        print(f"{r['folder']:<20} {r['name']:<10} {r['chain']:5d} {r['update']:6d} "
              f"{r['residual']:8.3f} {r['delay']:+.4f} {r['learned']:+.4f} {r['best_delay']:+.4f} "
              + " ".join(f"{r[step] / LSB:9.3f}" for step in STEPS)
              + f" {r.get('held', float('nan')) / LSB:9.3f}")

    for r in left_out:
        print(f"{r['folder']:<20} {r['name']:<10} left out, {r['left_out']}")

    kept = [r for r in results if r["update"] >= args.first_update]
    if not kept:
        print("no capture after the first update")
        return 1
    print(f"\n{len(kept)} captures taken after {args.first_update} or more updates of their "
          "chain, E and its step from the row above in LSB")
    print(f"  {'':<66} {'mean E':>7} {'mean step':>9} {'largest step':>12}")
    previous = np.zeros(len(kept))
    for step in STEPS:
        values = np.array([r[step] for r in kept]) / LSB
        difference = values - previous
        print(f"  {NAMES[step]:<66} {np.nanmean(values):7.3f} {np.nanmean(difference):+9.3f} "
              f"{difference[np.nanargmax(np.abs(difference))]:+12.3f}")
        previous = values
    moved = np.array([[r["delay"] - r["learned"], r["best_delay"] - r["learned"]] for r in kept])
    print(f"  delay of the capture less the delay of the capture the set was learned from: rms "
          f"{np.sqrt(np.mean(moved[:, 0] ** 2)):.4f}, best delay less it: rms "
          f"{np.sqrt(np.mean(moved[:, 1] ** 2)):.4f} samples")
    uncoupled = np.mean([r["uncoupled"] for r in kept]) / LSB
    print(f"  floor with the coupling of the neighbors taken out of the PA mirror: "
          f"{uncoupled:.3f} LSB")
    double = np.mean([r["double"] - r["best"] for r in kept]) / LSB
    print(f"  PA output at the best delay with the set of a double-precision solve, less with the "
          f"set in use: {double:+.3f} LSB")
    held = np.mean([r["held"] - r["fixed"] for r in kept]) / LSB
    print(f"  fixed-point E at the delay the set was learned from, less E at the capture's own "
          f"delay: {held:+.3f} LSB")
    quantization = np.mean([r["noise_quantized"] - r["noise"] for r in kept]) / LSB
    print(f"  quantization alone, drawn noise quantized against unquantized "
          f"{quantization:+.4f} LSB")
    delays = [r["delay"] for r in results]
    worst = max(abs(r["hardware_delay"] - r["delay"]) for r in results)
    residuals = [r["residual"] for r in results]
    print(f"  all {len(results)} captures: delay {min(delays):+.4f} to {max(delays):+.4f}, "
          f"fixed-point fit within {worst:.1e} of it, residual {min(residuals):.3f} to "
          f"{max(residuals):.3f}")
    read = [r for r in results if r["register"] == r["register"]]
    differ = [r["name"] for r in read if r["bits"] != r["register"]]
    print(f"  CH_ERR differs from the bit model of the aligner in {len(differ)} of {len(read)} "
          f"captures {' '.join(differ)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
