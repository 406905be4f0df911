# =============================================================================
# fkmig.py : float64 f-k migration and image metrics
# =============================================================================
"""Steered plane-wave f-k (Stolt) migration of baseband channel data."""

import numpy as np

LATERAL = 128


def axial_size(record_len):
    return max(64, 1 << int(np.ceil(np.log2(record_len))))


def migrate(geo, baseband, t0=0.0, band=None):
    """Complex image (N x 128) of one angle.

    baseband holds L x 64 samples at the baseband rate, demodulated at
    geo.demod, with t0 the time of its first sample after the first firing.
    band is the window of baseband bins (lo, hi) of the N-point axis.
    """
    c = geo.sound_speed
    fs = geo.baseband_rate
    sin_a, cos_a = np.sin(geo.angle), np.cos(geo.angle)
    rows, cols = baseband.shape
    n = axial_size(rows)

    # Axial FFT in increasing frequency order, on a source grid four times
    # finer than the output grid. Linear interpolation then meets at most a
    # quarter turn of phase per source bin, even for the last echo of a record
    # that fills its transform.
    fine = 4 * n
    spec = np.fft.fftshift(np.fft.fft(baseband, fine, axis=0), axes=0)
    bins = np.arange(fine) - fine // 2
    freq = geo.demod + bins * fs / fine
    if band is not None:
        spec[(bins < 4 * band[0]) | (bins > 4 * band[1]), :] = 0

    # Transmit delays and record start
    xe = np.arange(cols) * geo.pitch
    x_ref = 0.0 if sin_a >= 0 else xe[-1]
    delay = (xe - x_ref) * sin_a / c - t0
    spec = spec * np.exp(-2j * np.pi * freq[:, None] * (-delay[None, :]))

    # Lateral FFT with the aperture padded to 128
    spec = np.fft.fft(spec, LATERAL, axis=1)
    kx = np.fft.fftfreq(LATERAL, geo.pitch)

    # Exact Stolt mapping of the steered plane wave, kz = 2 f / c on output
    f_out = geo.demod + (np.arange(n) - n // 2) * fs / n
    out = np.zeros((n, LATERAL), complex)
    for col in range(LATERAL):
        lateral = c * kx[col] / 2
        den = f_out * cos_a + lateral * sin_a
        safe = np.where(den > 0, den, 1.0)
        f_src = (f_out ** 2 + lateral ** 2) / safe
        slope = 2 * f_out - cos_a * f_src
        pos = (f_src - geo.demod) * fine / fs + fine // 2
        valid = (f_out > 0) & (den > 0) & (slope >= 0) & (pos >= 0) & (pos <= fine - 1)
        low = np.clip(np.floor(np.where(valid, pos, 0)).astype(int), 0, fine - 2)
        frac = pos - low
        column = spec[:, col]
        value = (1 - frac) * column[low] + frac * column[low + 1]
        out[:, col] = np.where(valid, value * slope / safe, 0)

    # Inverse axial FFT, depth z = i c / (2 fs), inverse lateral FFT
    image_kx = np.fft.ifft(np.fft.ifftshift(out, axes=0), axis=0)
    return np.fft.ifft(image_kx, axis=1)


def compound(images):
    return np.sum(images, axis=0)


# -----------------------------------------------------------------------------
# Metrics
# -----------------------------------------------------------------------------
def error_db(image, reference):
    """Largest error magnitude in dB below the reference peak."""
    peak = np.max(np.abs(reference))
    worst = np.max(np.abs(image - reference))
    return np.inf if worst == 0 else 20 * np.log10(peak / worst)


def peak_offsets(image, reference, targets, window=3):
    """Pixel offsets between the peaks of two images near each target pixel."""
    offsets = []
    for z, x in targets:
        z0, z1 = max(0, z - window), z + window + 1
        x0, x1 = max(0, x - window), x + window + 1
        a = np.unravel_index(np.argmax(np.abs(image[z0:z1, x0:x1])), (z1 - z0, x1 - x0))
        b = np.unravel_index(np.argmax(np.abs(reference[z0:z1, x0:x1])), (z1 - z0, x1 - x0))
        offsets.append(max(abs(a[0] - b[0]), abs(a[1] - b[1])))
    return offsets


def pixel_of(geo, x, z):
    fs = geo.baseband_rate
    row = int(round(z * 2 * fs / geo.sound_speed))
    col = int(round(x / geo.pitch))
    return row, col
