#!/usr/bin/env python3
# =============================================================================
# stolt_float.py : float64 steered f-k migration on the 2N source grid
# =============================================================================
"""Float64 model of the steered f-k migration of one record.

The source spectrum is sampled on 2N bins, the time origin is the record
centre shifted by TIME_OFFSET, and the Stolt mapping is the steered
exploding-reflector mapping sqrt(a F^2 + m^2 B). Every parameter is given in
its register or descriptor encoding. Run with --check to migrate point
targets at several angles and report how far each peak lands from its true
position.
"""

import argparse
from dataclasses import dataclass

import numpy as np

LAT = 128
ELEMENTS = 64
SINC_TAPS = 6


# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
@dataclass
class Job:
    angle: int = 0              # 2^-16 turn
    sound_speed: int = 1540     # m/s
    rec_len: int = 64           # output samples
    demod: int = 16384          # 2^-16 of the ADC rate
    band_lo: int = -64          # bins of the 2N grid
    band_hi: int = 63
    time_offset: int = 0        # 2^-6 output samples
    sinc: bool = False
    pitch: int = 5033           # ARRAY_PITCH, 2^-24 m
    rate: int = 19531           # ADC_RATE, 2^10 Hz

    @property
    def size(self):
        return max(64, 1 << int(np.ceil(np.log2(self.rec_len))))

    @property
    def theta(self):
        return 2 * np.pi * self.angle / 65536

    @property
    def pitch_m(self):
        return self.pitch / 2 ** 24

    @property
    def baseband_rate(self):
        return self.rate * 1024 / 4

    @property
    def rho(self):
        return self.pitch_m * self.baseband_rate / self.sound_speed

    @property
    def pixel_depth(self):
        return self.sound_speed / (2 * self.baseband_rate)


def erm_constants(theta):
    """Return (a, 1 / (1 + cos + sin^2), lateral slope) of the steered model."""
    cs, sn = np.cos(theta), np.sin(theta)
    a = 4.0 * (2.0 - cs) / (1.0 + cs) ** 2
    return a, 1.0 / (1.0 + cs + sn * sn), sn / (2.0 - cs)


def sinc_weights(mu):
    """Six Kaiser-windowed sinc weights for rows r0-2 .. r0+3 at fraction mu."""
    d = np.arange(-2, 4)[None, :] - np.asarray(mu, float)[..., None]
    w = np.sinc(d) * np.i0(5 * np.sqrt(1 - (d / 3) ** 2)) / np.i0(5)
    return w / np.sum(w, axis=-1, keepdims=True)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def synth(job, scatterers, cycles=2.0, delay=0.0):
    """Baseband record (ELEMENTS x L) after an fs/4 DDC.

    scatterers holds (x, z, amplitude) in metres. delay adds a time offset in
    output samples to every echo, as the FIR and the transmitter do.
    """
    fb = job.baseband_rate
    f0 = fb
    t = np.arange(job.rec_len) / fb
    theta = job.theta
    x_ref = 0.0 if theta >= 0 else (ELEMENTS - 1) * job.pitch_m
    sigma = cycles / f0 / 2.0
    xe = np.arange(ELEMENTS) * job.pitch_m
    data = np.zeros((ELEMENTS, job.rec_len), complex)
    for xs, zs, amp in scatterers:
        tof = (zs * np.cos(theta) + (xs - x_ref) * np.sin(theta)
               + np.hypot(xe - xs, zs)) / job.sound_speed + delay / fb
        env = np.exp(-0.5 * ((t[None, :] - tof[:, None]) / sigma) ** 2)
        data += amp * env * np.exp(-2j * np.pi * f0 * tof)[:, None]
    return data


def quantize(data, full_scale=12000):
    peak = max(np.max(np.abs(data.real)), np.max(np.abs(data.imag)))
    data = data / peak * full_scale
    return np.round(data.real) + 1j * np.round(data.imag)


# -----------------------------------------------------------------------------
# Migration
# -----------------------------------------------------------------------------
def source_spectrum(job, record):
    """Passes 1 and 2: band window of the 2N grid, steering, lateral FFT.

    Returns the B x 128 k-space matrix, row c holding 2N-grid bin BAND_LO + c.
    """
    n = job.size
    theta = job.theta
    spec = np.fft.fft(record, 2 * n, axis=1)
    bins = np.arange(job.band_lo, job.band_hi + 1)
    spec = spec[:, bins % (2 * n)]

    # Per-channel delay, centring and time offset, bin j at 2N DEMOD / 16384 + j
    f2 = 2 * n * job.demod / 16384 + bins
    x_ref = 0 if theta >= 0 else ELEMENTS - 1
    advance = ((np.arange(ELEMENTS) - x_ref) * job.rho * np.sin(theta)
               + job.rec_len / 2 + job.time_offset / 64)
    spec = spec * np.exp(2j * np.pi * f2[None, :] * advance[:, None] / (2 * n))
    return np.fft.fft(spec, LAT, axis=0).T


def stolt(job, kspace):
    """Pass 3 before the inverse FFT: N output bins of every kx column."""
    n = job.size
    a, s2, _ = erm_constants(job.theta)
    big_b = (n / (LAT * job.rho)) ** 2 * s2
    m = np.fft.fftfreq(LAT, 1.0 / LAT)
    f_out = n * job.demod / 16384 - n / 2 + np.arange(n)
    width = job.band_hi - job.band_lo + 1
    out = np.zeros((LAT, n), complex)
    for col in range(LAT):
        f_src = np.sqrt(a * f_out ** 2 + m[col] ** 2 * big_b)
        pos = 2 * f_src - 2 * n * job.demod / 16384 - job.band_lo
        j0 = np.floor(pos).astype(int)
        mu = pos - j0
        valid = (f_out > 0) & (j0 >= 0) & (j0 < width)
        column = np.concatenate([np.zeros(3, complex), kspace[:, col], np.zeros(4, complex)])
        if job.sinc:
            taps = np.clip(j0[:, None] + np.arange(-2, 4)[None, :], -3, width + 3) + 3
            value = np.sum(sinc_weights(mu) * column[taps], axis=1)
        else:
            low = np.clip(j0, -3, width + 2) + 3
            value = (1 - mu) * column[low] + mu * column[low + 1]
        weight = f_out / np.maximum(f_src, 1e-12)
        value = value * weight * np.exp(-2j * np.pi * f_src * job.rec_len / (2 * n))
        out[col] = np.where(valid, value, 0)
    return out


def migrate(job, record):
    """Complex image (N x 128) of one record, inverse transforms with 1/N."""
    n = job.size
    out = stolt(job, source_spectrum(job, record))
    rows = np.arange(n)
    image = np.fft.ifft(out, axis=1) * ((-1.0) ** rows)[None, :]

    # Lateral correction, inverse lateral FFT
    _, _, lateral = erm_constants(job.theta)
    slope = lateral / (2 * LAT * job.rho)
    m = np.fft.fftfreq(LAT, 1.0 / LAT)
    image = image * np.exp(2j * np.pi * m[:, None] * rows[None, :] * slope)
    return np.fft.ifft(image, axis=0).T


# -----------------------------------------------------------------------------
# Metrics
# -----------------------------------------------------------------------------
def true_pixel(job, x, z):
    """(row, column) of a scatterer in the image, as reals."""
    return z / job.pixel_depth, x / job.pitch_m


def peak_near(image, row, col, reach=4):
    r0, c0 = max(0, int(round(row)) - reach), max(0, int(round(col)) - reach)
    window = np.abs(image[r0:int(round(row)) + reach + 1, c0:int(round(col)) + reach + 1])
    r, c = np.unravel_index(np.argmax(window), window.shape)
    return r0 + r, c0 + c


def check(args):
    worst = 0.0
    for deg in args.angles:
        job = Job(angle=int(round(deg / 360 * 65536)), rec_len=args.length,
                  band_lo=-args.length, band_hi=args.length - 1)
        dz = job.pixel_depth
        targets = [(20 * job.pitch_m, 0.2 * args.length * dz, 1.0),
                   (40 * job.pitch_m, 0.55 * args.length * dz, 1.0),
                   (30 * job.pitch_m, 0.9 * args.length * dz, 1.0)]
        for sinc in (False, True):
            job.sinc = sinc
            image = migrate(job, synth(job, targets))
            for xs, zs, _ in targets:
                row, col = true_pixel(job, xs, zs)
                r, c = peak_near(image, row, col)
                error = max(abs(r - row), abs(c - col))
                worst = max(worst, error)
                print(f"{deg:6.1f} deg {'sinc' if sinc else 'linear':6s} target ({col:5.1f}, "
                      f"{row:6.1f}) peak ({c}, {r}) error {error:.1f} pixel")
    print(f"largest error {worst:.1f} pixel")
    return 0 if worst <= 1.0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--length", type=int, default=512)
    parser.add_argument("--angles", type=float, nargs="+", default=[0, 10, -20, 20, 30])
    args = parser.parse_args()
    if args.check:
        raise SystemExit(check(args))
    parser.print_help()


if __name__ == "__main__":
    main()
