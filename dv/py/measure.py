"""Spectrum and amplitude statistics shared by the checks."""

import numpy as np
from scipy import signal

import ofdm


class CheckError(Exception):
    pass


def spectrum(samples):
    samples = np.asarray(samples, complex)
    if samples.size < 4096:
        raise CheckError(f"{samples.size} samples are too few for a spectrum")
    return signal.welch(samples, fs=ofdm.SAMPLE_RATE, window="blackmanharris", nperseg=4096,
                        noverlap=2048, return_onesided=False, detrend=False)


def band_power(freq, psd, center):
    power = psd[np.abs(freq - center) <= ofdm.CHANNEL_BANDWIDTH / 2].sum()
    if center == 0.0 and power <= 0.0:
        raise CheckError("no power in the carrier")
    return power


def aclr_db(samples, channel_offset=100e6):
    """Worse of the two adjacent 100 MHz channels, relative to the carrier, in dB."""
    freq, psd = spectrum(samples)
    carrier = band_power(freq, psd, 0.0)
    adjacent = max(band_power(freq, psd, channel_offset), band_power(freq, psd, -channel_offset))
    return 10.0 * np.log10(max(adjacent, 1e-30) / carrier)


def distortion_aclr_db(samples, reference, taps=range(-2, 5)):
    """ACLR of what is left of the samples after the best linear filter of the reference.

    The filter takes out the reference's own spectrum, including its regrowth, so that only the
    power that the samples add to it counts in the adjacent channels. The carrier is that of the
    samples themselves.
    """
    samples = np.asarray(samples, complex)
    reference = np.asarray(reference, complex)
    edge = max(abs(tap) for tap in taps)
    shifted = np.stack([np.roll(reference, tap) for tap in taps], axis=1)[edge:-edge]
    target = samples[edge:-edge]
    fit = np.linalg.lstsq(shifted, target, rcond=None)[0]
    residual = target - shifted @ fit
    freq, psd = spectrum(target)
    _, residual_psd = spectrum(residual)
    carrier = band_power(freq, psd, 0.0)
    adjacent = max(band_power(freq, residual_psd, offset) for offset in (-100e6, 100e6))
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
