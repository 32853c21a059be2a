"""Spectrum and amplitude statistics shared by the checks."""

import numpy as np
from scipy import signal

import ofdm


class CheckError(Exception):
    pass


def aclr_db(samples, channel_offset=100e6):
    """Worse of the two adjacent 100 MHz channels, relative to the carrier, in dB."""
    samples = np.asarray(samples, complex)
    if samples.size < 4096:
        raise CheckError(f"{samples.size} samples are too few for a spectrum")
    freq, psd = signal.welch(samples, fs=ofdm.SAMPLE_RATE, window="blackmanharris", nperseg=4096,
                             noverlap=2048, return_onesided=False, detrend=False)
    half = ofdm.CHANNEL_BANDWIDTH / 2

    def band(center):
        return psd[np.abs(freq - center) <= half].sum()

    carrier = band(0.0)
    if carrier <= 0.0:
        raise CheckError("no power in the carrier")
    adjacent = max(band(channel_offset), band(-channel_offset))
    return 10.0 * np.log10(max(adjacent, 1e-30) / carrier)


def papr_db(samples, probability=1e-4):
    """Peak-to-average power ratio at the CCDF probability given, in dB."""
    power = np.abs(np.asarray(samples, complex)) ** 2
    if power.size * probability < 5:
        raise CheckError(f"{power.size} samples are too few for a CCDF point at {probability:g}")
    return 10.0 * np.log10(np.quantile(power, 1.0 - probability) / power.mean())


def read_table(path, columns=None):
    """Whitespace-separated numbers; a missing file, a short line or text is an error."""
    try:
        table = np.loadtxt(path, ndmin=2)
    except (OSError, ValueError) as error:
        raise CheckError(f"{path}: {error}") from error
    if table.size == 0:
        raise CheckError(f"{path}: no samples")
    if columns is not None and table.shape[1] != columns:
        raise CheckError(f"{path}: {table.shape[1]} columns, expected {columns}")
    return table
