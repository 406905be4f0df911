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

    # Axial FFT in increasing frequency order
    spec = np.fft.fftshift(np.fft.fft(baseband, n, axis=0), axes=0)
    bins = np.arange(n) - n // 2
    freq = geo.demod + bins * fs / n
    if band is not None:
        spec[(bins < band[0]) | (bins > band[1]), :] = 0

    # Transmit delays and record start
    xe = np.arange(cols) * geo.pitch
    x_ref = 0.0 if sin_a >= 0 else xe[-1]
    delay = (xe - x_ref) * sin_a / c - t0
    spec = spec * np.exp(-2j * np.pi * freq[:, None] * (-delay[None, :]))

    # Lateral FFT with the aperture padded to 128
    spec = np.fft.fft(spec, LATERAL, axis=1)
    kx = np.fft.fftfreq(LATERAL, geo.pitch)

    # Stolt mapping with the exploding-reflector velocity
    v = c / np.sqrt(1 + cos_a + sin_a ** 2)
    out = np.zeros_like(spec)
    for col in range(LATERAL):
        f_src = np.sqrt(freq ** 2 + (v * kx[col]) ** 2)
        pos = (f_src - geo.demod) * n / fs + n // 2
        valid = (pos >= 0) & (pos <= n - 1)
        low = np.clip(np.floor(pos).astype(int), 0, n - 2)
        frac = pos - low
        column = spec[:, col]
        value = (1 - frac) * column[low] + frac * column[low + 1]
        out[:, col] = np.where(valid, value * freq / f_src, 0)

    # Inverse axial FFT, depth z = i c / (2 fs)
    image_kx = np.fft.ifft(np.fft.ifftshift(out, axes=0), axis=0)

    # Depth-dependent lateral shift of the steered wave
    z = np.arange(n) * c / (2 * fs)
    gamma = sin_a / (2 - cos_a)
    image_kx = image_kx * np.exp(2j * np.pi * kx[None, :] * (gamma * z)[:, None])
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
