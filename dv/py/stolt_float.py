#!/usr/bin/env python3
# =============================================================================
# stolt_float.py : float64 steered f-k migration on the 2N source grid
# =============================================================================
"""Float64 model of the steered f-k migration of one record.

The source spectrum is sampled on 2N bins, the time origin is the record
centre shifted by TIME_OFFSET, and the Stolt mapping is the exact mapping of
a steered plane wave, F_src = (F_out^2 + K^2) / (F_out cos + K sin) with
K = m N / (256 rho). Every parameter is given in its register or descriptor
encoding. Run with --check to migrate single point targets at several angles
and report how far each peak lands from its true position.
"""

import argparse
from dataclasses import dataclass

import numpy as np

LAT = 128
ELEMENTS = 64
SINC_TAPS = 6

# FIR group delay of the DDC in output samples, removed by TIME_OFFSET 200
FIR_DELAY = 12.5 / 4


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


def sinc_weights(mu):
    """Six Kaiser-windowed sinc weights for rows r0-2 .. r0+3 at fraction mu."""
    d = np.arange(-2, 4)[None, :] - np.asarray(mu, float)[..., None]
    w = np.sinc(d) * np.i0(5 * np.sqrt(1 - (d / 3) ** 2)) / np.i0(5)
    return w / np.sum(w, axis=-1, keepdims=True)


def mapping(job, m, f_out):
    """Source frequency, weight and propagation mask of column m.

    f_out and the result are absolute frequencies in bins of fb / N.
    """
    cs, sn = np.cos(job.theta), np.sin(job.theta)
    lateral = m * job.size / (2 * LAT * job.rho)
    den = f_out * cs + lateral * sn
    safe = np.where(den > 0, den, 1.0)
    f_src = (f_out ** 2 + lateral ** 2) / safe
    slope = 2 * f_out - cs * f_src
    propagating = (f_out > 0) & (den > 0) & (slope >= 0)
    return f_src, slope / safe, propagating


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
    m = np.fft.fftfreq(LAT, 1.0 / LAT)
    f_out = n * job.demod / 16384 - n / 2 + np.arange(n)
    width = job.band_hi - job.band_lo + 1
    out = np.zeros((LAT, n), complex)
    for col in range(LAT):
        f_src, weight, propagating = mapping(job, m[col], f_out)
        pos = 2 * f_src - 2 * n * job.demod / 16384 - job.band_lo
        pos = np.where(propagating, pos, -1.0)
        j0 = np.floor(pos).astype(int)
        mu = pos - j0
        valid = propagating & (j0 >= 0) & (j0 < width)
        column = np.concatenate([np.zeros(3, complex), kspace[:, col], np.zeros(4, complex)])
        if job.sinc:
            taps = np.clip(j0[:, None] + np.arange(-2, 4)[None, :], -3, width + 3) + 3
            value = np.sum(sinc_weights(mu) * column[taps], axis=1)
        else:
            low = np.clip(j0, -3, width + 2) + 3
            value = (1 - mu) * column[low] + mu * column[low + 1]
        value = value * weight * np.exp(-2j * np.pi * f_src * job.rec_len / (2 * n))
        out[col] = np.where(valid, value, 0)
    return out


def finish(job, out):
    """Inverse axial FFT with the (-1)^n sign, then the inverse lateral FFT."""
    rows = np.arange(job.size)
    image = np.fft.ifft(out, axis=1) * ((-1.0) ** rows)[None, :]
    return np.fft.ifft(image, axis=0).T


def migrate(job, record):
    """Complex image (N x 128) of one record, inverse transforms with 1/N."""
    return finish(job, stolt(job, source_spectrum(job, record)))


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


def refine(image, r, c):
    """Peak position to a fraction of a pixel by a parabola on each axis."""
    mag = np.abs(image)

    def vertex(a, b, d):
        den = a - 2 * b + d
        return 0.0 if den == 0 else 0.5 * (a - d) / den

    dr = vertex(mag[r - 1, c], mag[r, c], mag[r + 1, c]) if 0 < r < mag.shape[0] - 1 else 0.0
    dc = vertex(mag[r, c - 1], mag[r, c], mag[r, c + 1]) if 0 < c < mag.shape[1] - 1 else 0.0
    return r + dr, c + dc


def apex_sample(job, x, z, delay):
    """Record sample of the echo at the element above the scatterer."""
    x_ref = 0.0 if job.theta >= 0 else (ELEMENTS - 1) * job.pitch_m
    path = z * np.cos(job.theta) + (x - x_ref) * np.sin(job.theta) + z
    return path / job.sound_speed * job.baseband_rate + delay


def check_scenes(job):
    """Single points at quarter columns 16..48.75 and rows 40 to L - 10.

    A point is drawn again until the apex of its echo lies at least four
    samples inside the record.
    """
    rng = np.random.default_rng(job.rec_len)
    deepest = 118 if job.rec_len == 128 else job.rec_len - 10
    scenes = []
    while len(scenes) < 16:
        col = 16 + 0.25 * rng.integers(0, 132)
        row = rng.uniform(40, deepest)
        if apex_sample(job, col * job.pitch_m, row * job.pixel_depth, FIR_DELAY) <= job.rec_len - 4:
            scenes.append((col, row))
    return scenes


def check(args):
    worst = 0.0
    worst_fine = 0.0
    for length in args.lengths:
        size = max(64, 1 << int(np.ceil(np.log2(length))))
        band = min(size, 3 * size // 4 if length == 128 else size)
        for deg in args.angles:
            job = Job(angle=int(round(deg / 360 * 65536)), rec_len=length, band_lo=-band,
                      band_hi=band - 1, time_offset=int(round(FIR_DELAY * 64)))
            for sinc in (False, True):
                job.sinc = sinc
                misses = 0
                largest = 0.0
                for col, row in check_scenes(job):
                    target = [(col * job.pitch_m, row * job.pixel_depth, 1.0)]
                    image = migrate(job, quantize(synth(job, target, delay=FIR_DELAY)))
                    r, c = peak_near(image, row, col)
                    fr, fc = refine(image, r, c)
                    error = max(abs(r - row), abs(c - col))
                    misses += error > 1.0
                    largest = max(largest, error)
                    worst_fine = max(worst_fine, abs(fr - row), abs(fc - col))
                    if args.verbose or error > 1.0:
                        print(f"  L {length} {deg:+5.1f} deg {'sinc' if sinc else 'linear':6s} target "
                              f"({col:6.2f}, {row:6.2f}) peak ({c}, {r}) fitted ({fc:6.2f}, {fr:6.2f}) "
                              f"error {error:.2f} pixel")
                worst = max(worst, largest)
                print(f"L {length} band {-band}..{band - 1} {deg:+5.1f} deg "
                      f"{'sinc' if sinc else 'linear':6s}: 16 points, largest peak error "
                      f"{largest:.2f} pixel, {misses} beyond one pixel")
    print(f"largest peak error {worst:.2f} pixel, largest fitted error {worst_fine:.2f} pixel")
    return 0 if worst <= 1.0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--lengths", type=int, nargs="+", default=[128, 512])
    parser.add_argument("--angles", type=float, nargs="+", default=[30, -30, 20, -20, 10, 0])
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()
    if args.check:
        raise SystemExit(check(args))
    parser.print_help()


if __name__ == "__main__":
    main()
