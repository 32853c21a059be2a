#!/usr/bin/env python3
"""Crest factor and EVM of the CFR output against the uncut OFDM input."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ofdm  # noqa: E402
from measure import CheckError, aclr_db, papr_db, read_table  # noqa: E402

PAPR_TARGET_DB = 7.5
EVM_TARGET_PERCENT = 3.0
LATENCY = 96


def load(folder):
    meta_path = folder / "ofdm.json"
    try:
        meta = json.loads(meta_path.read_text())
    except (OSError, ValueError) as error:
        raise CheckError(f"{meta_path}: {error}") from error
    chains = int(meta["chains"])
    inputs = read_table(folder / "cfr_in.txt", 2 + 2 * chains)
    outputs = read_table(folder / "cfr_out.txt", 1 + 2 * chains)

    # pair the input of cycle k with the output of cycle k + 96
    rows = {int(cycle): row for cycle, row in zip(outputs[:, 0], range(len(outputs)))}
    picked = [rows.get(int(cycle) + LATENCY, -1) for cycle in inputs[:, 0]]
    if min(picked) < 0:
        raise CheckError("the output dump does not cover every input sample 96 cycles later")
    index = inputs[:, 1].astype(np.int64)
    if np.any(np.diff(index) != 1):
        raise CheckError("the input dump is not one run of consecutive sample indices")
    x = inputs[:, 2::2] + 1j * inputs[:, 3::2]
    y = outputs[picked][:, 1::2] + 1j * outputs[picked][:, 2::2]
    return meta, index, x.T, y.T


def in_band_evm(index, x, y):
    bins = ofdm.active_bins() % ofdm.FFT_SIZE
    error = reference = 0.0
    starts = ofdm.fft_starts(int(index[0]), int(index[-1]))
    if starts.size == 0:
        raise CheckError("no whole symbol in the dump")
    for start in starts - index[0]:
        reference_bins = np.fft.fft(x[start:start + ofdm.FFT_SIZE])[bins]
        output_bins = np.fft.fft(y[start:start + ofdm.FFT_SIZE])[bins]
        error += np.sum(np.abs(output_bins - reference_bins) ** 2)
        reference += np.sum(np.abs(reference_bins) ** 2)
    return 100.0 * np.sqrt(error / reference), starts.size


def main():
    if len(sys.argv) != 2:
        print(f"usage: {sys.argv[0]} RUN_FOLDER")
        return 2
    folder = pathlib.Path(sys.argv[1])
    try:
        meta, index, x, y = load(folder)
        print(f"signal: seed {meta['seed']}, {meta['symbols']} symbols, "
              f"{meta['rms_dbfs']:.2f} dBFS rms, {index.size} samples per chain")

        # the output must line up with its input at the stated latency
        for chain in range(len(x)):
            lags = list(range(-4, 5))
            scores = [abs(np.vdot(x[chain][8:-8], np.roll(y[chain], -lag)[8:-8])) for lag in lags]
            best = lags[int(np.argmax(scores))]
            if best != 0:
                raise CheckError(f"chain {chain}: output best aligned {best} cycles away from the "
                                 "stated latency")

        print("chain  PAPR in  PAPR out  EVM in-band  error wideband  ACLR out")
        worst_papr = worst_evm = -np.inf
        for chain in range(len(x)):
            papr_in = papr_db(x[chain])
            papr_out = papr_db(y[chain])
            evm, symbols = in_band_evm(index, x[chain], y[chain])
            wideband = 100.0 * np.linalg.norm(y[chain] - x[chain]) / np.linalg.norm(x[chain])
            aclr = aclr_db(y[chain])
            worst_papr = max(worst_papr, papr_out)
            worst_evm = max(worst_evm, evm)
            print(f"{chain:5d}  {papr_in:6.2f}   {papr_out:6.2f}    {evm:6.2f} %      "
                  f"{wideband:6.2f} %      {aclr:6.1f} dB")
        print(f"EVM over {symbols} whole symbols per chain")
    except CheckError as error:
        print(f"error: {error}")
        print("FAIL")
        return 1

    print(f"PAPR at 0.01 % CCDF: {worst_papr:.2f} dB (target {PAPR_TARGET_DB} dB or less)")
    print(f"EVM: {worst_evm:.2f} % (target {EVM_TARGET_PERCENT} % or less)")
    passed = worst_papr <= PAPR_TARGET_DB and worst_evm <= EVM_TARGET_PERCENT
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
