#!/usr/bin/env python3
"""Crest factor, per-carrier EVM and gap noise of the noise-shaped CFR on two carriers."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ofdm  # noqa: E402
from check_cfr import load  # noqa: E402
from measure import CheckError, papr_db  # noqa: E402

PAPR_TARGET_DB = 7.5
EVM_TARGET_PERCENT = (2.0, 4.0)
EVM_RATIO_TOLERANCE_DB = 1.0
GAP_TARGET_DB = 15.0

# the gap is taken this far inside the occupied edges of the two carriers
GAP_MARGIN_HZ = 2e6


def carrier_bins(carrier):
    return ofdm.active_bins(carrier["subcarriers"], carrier["center_bin"]) % ofdm.FFT_SIZE


def carrier_evm(index, x, y, carrier):
    """EVM of one carrier over the whole symbols of the dump, against the uncut signal."""
    bins = carrier_bins(carrier)
    error = reference = 0.0
    starts = ofdm.fft_starts(int(index[0]), int(index[-1]))
    if starts.size == 0:
        raise CheckError("no whole symbol in the dump")
    for start in starts - index[0]:
        reference_bins = np.fft.fft(x[start:start + ofdm.FFT_SIZE])[bins]
        output_bins = np.fft.fft(y[start:start + ofdm.FFT_SIZE])[bins]
        error += np.sum(np.abs(output_bins - reference_bins) ** 2)
        reference += np.sum(np.abs(reference_bins) ** 2)
    return 100.0 * np.sqrt(error / reference)


def gap_ratio_db(index, x, y, carriers):
    """Mean noise power per subcarrier in the gap less that in the carriers, in dB."""
    spacing = ofdm.SAMPLE_RATE / ofdm.FFT_SIZE
    margin = int(round(GAP_MARGIN_HZ / spacing))
    inner_edges = sorted(c["center_bin"] - c["subcarriers"] // 2 for c in carriers)[1:]
    outer_edges = sorted(c["center_bin"] + c["subcarriers"] // 2 for c in carriers)[:-1]
    gap = np.arange(outer_edges[0] + margin, inner_edges[0] - margin) % ofdm.FFT_SIZE
    occupied = np.concatenate([carrier_bins(c) for c in carriers])
    gap_power = carrier_power = 0.0
    for start in ofdm.fft_starts(int(index[0]), int(index[-1])) - index[0]:
        noise = np.abs(np.fft.fft(y[start:start + ofdm.FFT_SIZE] - x[start:start + ofdm.FFT_SIZE]))
        gap_power += np.mean(noise[gap] ** 2)
        carrier_power += np.mean(noise[occupied] ** 2)
    return 10.0 * np.log10(max(gap_power, 1e-30) / carrier_power)


def weight_ratio_db(settings):
    """EVM ratio of the second carrier to the first that the stage weights give, in dB.

    Both carriers use one prototype, so a carrier's share of the noise power goes with the
    square of its weight and its EVM with the weight. The two stages are averaged in power.
    """
    weights = np.array([[w & 0xffff, w >> 16] for w in settings["weights"]], float)
    power = np.mean(weights ** 2, axis=1)
    return 10.0 * np.log10(power[1] / power[0])


def measure(index, x, y, carriers, settings):
    """Worst figures over the chains."""
    figures = {"papr": -np.inf, "evm": [-np.inf, -np.inf], "ratio_error": 0.0, "gap": -np.inf}
    expected_ratio = weight_ratio_db(settings)
    rows = []
    for chain in range(len(x)):
        papr = papr_db(y[chain])
        evm = [carrier_evm(index, x[chain], y[chain], c) for c in carriers]
        ratio = 20.0 * np.log10(evm[1] / evm[0])
        gap = gap_ratio_db(index, x[chain], y[chain], carriers)
        rows.append((chain, papr_db(x[chain]), papr, evm[0], evm[1], ratio, gap))
        figures["papr"] = max(figures["papr"], papr)
        figures["evm"] = [max(a, b) for a, b in zip(figures["evm"], evm)]
        if abs(ratio - expected_ratio) > abs(figures["ratio_error"]):
            figures["ratio_error"] = ratio - expected_ratio
        figures["gap"] = max(figures["gap"], gap)
    return figures, rows, expected_ratio


def main():
    if len(sys.argv) != 2:
        print(f"usage: {sys.argv[0]} RUN_FOLDER")
        return 2
    folder = pathlib.Path(sys.argv[1])
    try:
        meta, index, x, y = load(folder)
        carriers = meta.get("carriers", [])
        if len(carriers) != 2:
            raise CheckError(f"{folder / 'ofdm.json'}: {len(carriers)} carriers, expected 2")
        settings_path = folder / "carriers.json"
        try:
            settings = json.loads(settings_path.read_text())
        except (OSError, ValueError) as error:
            raise CheckError(f"{settings_path}: {error}") from error
        print(f"signal: seed {meta['seed']}, {meta['symbols']} symbols, "
              f"{meta['rms_dbfs']:.2f} dBFS rms, {index.size} samples per chain")
        figures, rows, expected_ratio = measure(index, x, y, carriers, settings)
    except CheckError as error:
        print(f"error: {error}")
        print("FAIL")
        return 1

    print("chain  PAPR in  PAPR out  EVM 1    EVM 2    ratio     gap")
    for chain, papr_in, papr, evm1, evm2, ratio, gap in rows:
        print(f"{chain:5d}  {papr_in:6.2f}   {papr:6.2f}   {evm1:5.2f} %  {evm2:5.2f} %  "
              f"{ratio:5.2f} dB  {gap:6.1f} dB")
    checks = [
        ("PAPR at 0.01 % CCDF", f"{figures['papr']:.2f} dB", f"{PAPR_TARGET_DB} dB or less",
         figures["papr"] <= PAPR_TARGET_DB),
        ("EVM of the protected carrier", f"{figures['evm'][0]:.2f} %",
         f"{EVM_TARGET_PERCENT[0]} % or less", figures["evm"][0] <= EVM_TARGET_PERCENT[0]),
        ("EVM of the other carrier", f"{figures['evm'][1]:.2f} %",
         f"{EVM_TARGET_PERCENT[1]} % or less", figures["evm"][1] <= EVM_TARGET_PERCENT[1]),
        ("EVM ratio against the weights", f"{figures['ratio_error']:+.2f} dB",
         f"within {EVM_RATIO_TOLERANCE_DB} dB of {expected_ratio:.2f} dB",
         abs(figures["ratio_error"]) <= EVM_RATIO_TOLERANCE_DB),
        ("noise in the gap against the carriers", f"{figures['gap']:.1f} dB",
         f"-{GAP_TARGET_DB} dB or less", figures["gap"] <= -GAP_TARGET_DB),
    ]
    for what, seen, target, passed in checks:
        print(f"{what}: {seen} (target {target}){'' if passed else ' MISSED'}")
    passed = all(check[3] for check in checks)
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
