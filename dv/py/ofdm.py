#!/usr/bin/env python3
"""OFDM test signals at 368.64 Msps for the CFR and DPD tests.

The default is one 100 MHz carrier. The signal nr40x2 holds two 40 MHz carriers
centred at -60 and +60 MHz with a gap between them.
"""

import argparse
import json
import pathlib
import sys

import numpy as np

SAMPLE_RATE = 368.64e6
SUBCARRIER_SPACING = 30e3
FFT_SIZE = 12288
ACTIVE_SUBCARRIERS = 3276
CYCLIC_PREFIX = 864
TAPER = 256
SYMBOL_LENGTH = FFT_SIZE + CYCLIC_PREFIX
FFT_OFFSET = CYCLIC_PREFIX - TAPER // 2
CHANNEL_BANDWIDTH = ACTIVE_SUBCARRIERS * SUBCARRIER_SPACING
FULL_SCALE = 32768.0

# two 40 MHz NR carriers of 106 resource blocks, 2,000 subcarriers (60 MHz) either side
NR40_SUBCARRIERS = 1272
NR40_CENTERS = (-2000, 2000)
NR40_ORDERS = ((64, 256), (4, 16))


def active_bins(subcarriers=ACTIVE_SUBCARRIERS, center=0):
    half = subcarriers // 2
    return np.arange(-half, subcarriers - half) + center


def qam(rng, count, order):
    side = int(round(np.sqrt(order)))
    levels = 2 * np.arange(side) - (side - 1)
    points = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    return points / np.sqrt(2.0 * (side * side - 1) / 3.0)


def symbol_grid(rng):
    # modulation drawn per resource block of 12 subcarriers
    blocks = ACTIVE_SUBCARRIERS // 12
    orders = rng.choice([4, 16, 64], blocks)
    values = np.concatenate([qam(rng, 12, order) for order in orders])
    grid = np.zeros(FFT_SIZE, complex)
    grid[active_bins() % FFT_SIZE] = values
    return grid


def two_carrier_grid(rng):
    # equal power per carrier; the first carries the higher orders
    grid = np.zeros(FFT_SIZE, complex)
    for center, choices in zip(NR40_CENTERS, NR40_ORDERS):
        orders = rng.choice(choices, NR40_SUBCARRIERS // 12)
        values = np.concatenate([qam(rng, 12, order) for order in orders])
        grid[active_bins(NR40_SUBCARRIERS, center) % FFT_SIZE] = values
    return grid


def carriers(kind):
    """Occupied subcarriers and centre bin of every carrier of the signal."""
    if kind == "nr40x2":
        return [{"subcarriers": NR40_SUBCARRIERS, "center_bin": center} for center in NR40_CENTERS]
    return [{"subcarriers": ACTIVE_SUBCARRIERS, "center_bin": 0}]


def waveform(seed, symbols, chains, kind="nr100"):
    """Complex baseband of each chain, unit RMS, periodic in SYMBOL_LENGTH * symbols."""
    rng = np.random.default_rng(seed)
    length = symbols * SYMBOL_LENGTH
    ramp = 0.5 - 0.5 * np.cos(np.pi * (np.arange(TAPER) + 0.5) / TAPER)
    window = np.concatenate([ramp, np.ones(SYMBOL_LENGTH - TAPER), ramp[::-1]])
    signal = np.zeros((chains, length), complex)
    for chain in range(chains):
        for symbol in range(symbols):
            grid = two_carrier_grid(rng) if kind == "nr40x2" else symbol_grid(rng)
            body = np.fft.ifft(grid) * np.sqrt(FFT_SIZE)

            # cyclic prefix and suffix, raised-cosine edges overlapping the neighbors
            extended = np.concatenate([body[-(CYCLIC_PREFIX + TAPER // 2):], body,
                                       body[:TAPER // 2]])
            start = symbol * SYMBOL_LENGTH - TAPER // 2
            index = (start + np.arange(extended.size)) % length
            np.add.at(signal[chain], index, extended * window)
        signal[chain] /= np.sqrt(np.mean(np.abs(signal[chain]) ** 2))
    return signal


def quantize(signal, rms_dbfs):
    scaled = signal * FULL_SCALE * 10.0 ** (rms_dbfs / 20.0)
    i = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return i, q


def fft_starts(first, last):
    """Signal indices in first..last at which a whole FFT window of a symbol starts.

    The window sits half a taper early in the cyclic prefix, clear of both edge ramps.
    """
    start = first - (first - FFT_OFFSET) % SYMBOL_LENGTH
    if start < first:
        start += SYMBOL_LENGTH
    return np.arange(start, last - FFT_SIZE + 2, SYMBOL_LENGTH)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--symbols", type=int, default=8)
    parser.add_argument("--chains", type=int, default=4)
    parser.add_argument("--rms-dbfs", type=float, default=-15.0)
    parser.add_argument("--signal", choices=("nr100", "nr40x2"), default="nr100")
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    signal = waveform(args.seed, args.symbols, args.chains, args.signal)
    i, q = quantize(signal, args.rms_dbfs)
    columns = np.empty((i.shape[1], 2 * args.chains), np.int64)
    columns[:, 0::2] = i.T
    columns[:, 1::2] = q.T
    np.savetxt(args.out, columns, fmt="%d")

    # the sample file holds numbers only, so the simulator can read it with one format
    power = np.mean(i.astype(float) ** 2 + q.astype(float) ** 2) / FULL_SCALE ** 2
    meta = {
        "seed": args.seed,
        "symbols": args.symbols,
        "chains": args.chains,
        "samples": int(i.shape[1]),
        "rms_dbfs": 10.0 * np.log10(power),
        "sample_rate": SAMPLE_RATE,
        "fft_size": FFT_SIZE,
        "cyclic_prefix": CYCLIC_PREFIX,
        "active_subcarriers": ACTIVE_SUBCARRIERS,
        "signal": args.signal,
        "carriers": carriers(args.signal),
    }
    args.out.with_suffix(".json").write_text(json.dumps(meta, indent=1) + "\n")
    print(f"{args.out}: {i.shape[1]} samples x {args.chains} chains, "
          f"{meta['rms_dbfs']:.2f} dBFS rms")
    return 0


if __name__ == "__main__":
    sys.exit(main())
