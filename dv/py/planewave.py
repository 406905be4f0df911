# =============================================================================
# planewave.py : plane-wave channel data and float DDC
# =============================================================================
"""Channel data of a 64-element linear array for one steered plane wave."""

from dataclasses import dataclass, field

import numpy as np
from scipy import signal

# -----------------------------------------------------------------------------
# Geometry and sampling
# -----------------------------------------------------------------------------
NUM_CH = 64
ADC_BITS = 14
FIR_TAPS = 32
DECIMATION = 4


@dataclass
class Geometry:
    pitch: float = 0.3e-3          # element pitch (m)
    sound_speed: float = 1540.0    # m/s
    adc_rate: float = 20e6         # ADC sample rate (Hz), a quarter of the clock
    center_freq: float = 5e6       # transmit pulse centre (Hz)
    bandwidth: float = 0.6         # fractional bandwidth of the pulse
    angle_deg: float = 0.0         # steering angle, positive fires element 0 first
    record_len: int = 64           # output samples after decimation
    demod: float = 5e6             # demodulation frequency (Hz), fs/4 for the DDC

    @property
    def baseband_rate(self):
        return self.adc_rate / DECIMATION

    @property
    def angle(self):
        return np.deg2rad(self.angle_deg)

    def element_x(self):
        return np.arange(NUM_CH) * self.pitch


@dataclass
class Scatterers:
    x: np.ndarray = field(default_factory=lambda: np.zeros(0))
    z: np.ndarray = field(default_factory=lambda: np.zeros(0))
    amplitude: np.ndarray = field(default_factory=lambda: np.zeros(0))


def points(xz, amplitude=1.0):
    xz = np.asarray(xz, dtype=float)
    return Scatterers(xz[:, 0], xz[:, 1], np.full(len(xz), amplitude))


def speckle(geo, count, rng):
    x_max = (NUM_CH - 1) * geo.pitch
    z_max = geo.record_len * geo.sound_speed / (2 * geo.baseband_rate)
    return Scatterers(rng.uniform(0, x_max, count),
                      rng.uniform(0.1 * z_max, 0.9 * z_max, count),
                      rng.normal(size=count))


# -----------------------------------------------------------------------------
# RF synthesis
# -----------------------------------------------------------------------------
def pulse(geo, t):
    sigma = 1.0 / (np.pi * geo.bandwidth * geo.center_freq)
    return np.exp(-0.5 * (t / sigma) ** 2) * np.cos(2 * np.pi * geo.center_freq * t)


def rf_channels(geo, scat):
    """ADC samples (4 L x 64) of one transmission, time 0 at the first firing."""
    samples = DECIMATION * geo.record_len
    t = np.arange(samples) / geo.adc_rate
    xe = geo.element_x()
    sin_a, cos_a = np.sin(geo.angle), np.cos(geo.angle)
    # Steered firing delays start at zero on the first element to fire
    x_ref = 0.0 if sin_a >= 0 else xe[-1]
    rf = np.zeros((samples, NUM_CH))
    for xs, zs, amp in zip(scat.x, scat.z, scat.amplitude):
        t_tx = (zs * cos_a + (xs - x_ref) * sin_a) / geo.sound_speed
        t_rx = np.hypot(xs - xe, zs) / geo.sound_speed
        rf += amp * pulse(geo, t[:, None] - (t_tx + t_rx)[None, :])
    return rf


def quantize(rf, full_scale=0.7):
    peak = np.max(np.abs(rf)) or 1.0
    limit = 2 ** (ADC_BITS - 1)
    return np.clip(np.round(rf / peak * full_scale * limit), -limit, limit - 1).astype(np.int64)


# -----------------------------------------------------------------------------
# DDC in float
# -----------------------------------------------------------------------------
def fir_taps(cutoff=0.2):
    """Integer taps with unit DC gain (sum 2^15), cutoff in units of fs."""
    taps = signal.firwin(FIR_TAPS, cutoff * 2)
    taps = np.round(taps / taps.sum() * 2 ** 15).astype(np.int64)
    taps[FIR_TAPS // 2] += 2 ** 15 - taps.sum()
    return taps


def ddc(adc, taps):
    """fs/4 mixing, FIR and decimation by 4, scaled as the hardware (1/2^13)."""
    n = np.arange(adc.shape[0])
    mixed = adc * ((-1j) ** n)[:, None]
    filtered = signal.lfilter(taps.astype(float), [1.0], mixed, axis=0)
    return filtered[DECIMATION - 1::DECIMATION] / 2.0 ** 13


def ddc_delay(geo):
    """Group delay of the FIR in seconds."""
    return (FIR_TAPS - 1) / 2 / geo.adc_rate
