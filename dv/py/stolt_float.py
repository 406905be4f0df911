#!/usr/bin/env python3
# =============================================================================
# stolt_float.py : float model of the steered f-k migration
# =============================================================================
"""Float64 model of the steering, Stolt and lateral correction geometry.

Synthesizes baseband channel data of point scatterers under a steered plane
wave, migrates it with the same mapping as the hardware and reports where
each scatterer lands. Run with --check to compare peak positions against the
true positions for a set of angles.
"""

import argparse

import numpy as np

LAT = 128
ELEMENTS = 64


def erm_constants(theta):
    """Return (a, s2, lateral) for steering angle theta in radians."""
    cs, sn = np.cos(theta), np.sin(theta)
    s2 = 1.0 / (1.0 + cs + sn * sn)
    a = 4.0 * (2.0 - cs) / (1.0 + cs) ** 2
    lateral = sn / (2.0 - cs)
    return a, s2, lateral


def synth(scatterers, theta, pitch, c, fs, length, cycles=2.0):
    """Baseband record (ELEMENTS x length) after a fs/4 DDC."""
    fb = fs / 4.0
    f0 = fs / 4.0
    t = np.arange(length) / fb
    x_ref = 0.0 if theta >= 0 else (ELEMENTS - 1) * pitch
    sigma = cycles / f0 / 2.0
    data = np.zeros((ELEMENTS, length), complex)
    for xs, zs, amp in scatterers:
        for e in range(ELEMENTS):
            xe = e * pitch
            tof = (zs * np.cos(theta) + (xs - x_ref) * np.sin(theta)
                   + np.hypot(xe - xs, zs)) / c
            env = np.exp(-0.5 * ((t - tof) / sigma) ** 2)
            data[e] += amp * env * np.exp(-2j * np.pi * f0 * tof)
    return data


def migrate(data, theta, pitch, c, fs, demod=16384, centre=True, a_override=None,
            record=None):
    """Steered f-k migration on the hardware's grid, float64 throughout."""
    length = data.shape[1] if record is None else record
    n = max(64, 1 << int(np.ceil(np.log2(data.shape[1]))))
    fb = fs / 4.0
    df = fb / n
    f_base = n * demod / 16384.0 - n / 2.0
    a, s2, lateral = erm_constants(theta)
    if a_override is not None:
        a = a_override
    rho = pitch * fb / c
    big_b = (n / (LAT * rho)) ** 2 * s2
    x_ref = 0 if theta >= 0 else ELEMENTS - 1
    tau_c = length / 2.0 if centre else 0.0

    # pass 1: axial FFT, increasing frequency, steering ramp
    spec = np.fft.fftshift(np.fft.fft(data, n, axis=1), axes=1)
    rows = np.arange(n)
    f_abs = f_base + rows
    delay = (np.arange(ELEMENTS) - x_ref)[:, None] * rho * np.sin(theta) + tau_c
    spec = spec * np.exp(2j * np.pi * f_abs[None, :] * delay / n)

    # pass 2: lateral FFT over the zero-padded aperture
    kspace = np.fft.fft(spec, LAT, axis=0)

    # pass 3: Stolt mapping, obliquity, restore, inverse axial FFT
    m = np.fft.fftfreq(LAT, 1.0 / LAT)
    out = np.zeros((LAT, n), complex)
    f_out = f_base + rows
    for col in range(LAT):
        f_src = np.sqrt(a * f_out ** 2 + m[col] ** 2 * big_b)
        j = f_src - f_base
        j0 = np.floor(j).astype(int)
        mu = j - j0
        ok = (f_out > 0) & (j0 >= 0) & (j0 <= n - 1)
        x0 = np.where(ok, kspace[col, np.clip(j0, 0, n - 1)], 0)
        nxt = np.clip(j0 + 1, 0, n - 1)
        x1 = np.where(ok & (j0 + 1 <= n - 1), kspace[col, nxt], 0)
        y = (1 - mu) * x0 + mu * x1
        y *= np.where(ok, f_out / np.maximum(f_src, 1e-9), 0)
        y *= np.exp(-2j * np.pi * f_src * tau_c / n)
        out[col] = y
    image = np.fft.ifft(out, axis=1) * ((-1.0) ** rows)[None, :]

    # pass 4: lateral correction, inverse lateral FFT
    slope = lateral * c / (2 * fb) / (LAT * pitch)
    image = image * np.exp(2j * np.pi * m[:, None] * rows[None, :] * slope)
    return np.fft.ifft(image, axis=0)


def check(args):
    pitch, c, fs = 0.3e-3, 1540.0, 20e6
    fb = fs / 4
    dz = c / (2 * fb)
    worst = 0.0
    for deg in args.angles:
        theta = np.deg2rad(deg)
        targets = [(20 * pitch, 120 * dz, 1.0), (40 * pitch, 300 * dz, 1.0)]
        for label, a_fix in (("derived", None), ("alternative", "alt")):
            a_val = None
            if a_fix == "alt":
                cs, sn = np.cos(theta), np.sin(theta)
                a_val = 2 * (1 + cs + sn * sn) ** 2 / (1 + cs) ** 3
            data = synth(targets, theta, pitch, c, fs, args.length)
            img = np.abs(migrate(data, theta, pitch, c, fs, a_override=a_val))
            for xs, zs, _ in targets:
                x0, z0 = xs / pitch, zs / dz
                win = img[int(x0) - 8:int(x0) + 9, int(z0) - 24:int(z0) + 25]
                px, pz = np.unravel_index(np.argmax(win), win.shape)
                ex = int(x0) - 8 + px - x0
                ez = int(z0) - 24 + pz - z0
                if label == "derived":
                    worst = max(worst, abs(ex), abs(ez))
                print(f"{deg:6.1f} deg {label:11s} target ({x0:5.1f},{z0:6.1f})"
                      f" error x {ex:+5.1f} z {ez:+5.1f} pixels")
    print(f"largest error with the derived mapping: {worst:.1f} pixels")
    return 0 if worst <= 1.0 else 1


def centring(args):
    """Peak loss and error of linear interpolation with L = N, with and
    without the centred time origin, against the record padded to 8N."""
    pitch, c, fs = 0.3e-3, 1540.0, 20e6
    dz = c / (2 * fs / 4)
    length = args.length
    for deg in (0.0, 20.0):
        theta = np.deg2rad(deg)
        for depth in (16, length // 4, length // 2, 3 * length // 4, length - 32):
            data = synth([(32 * pitch, depth * dz, 1.0)], theta, pitch, c, fs, length)
            padded = np.pad(data, ((0, 0), (0, 7 * length)))
            ref = np.abs(migrate(padded, theta, pitch, c, fs, record=length))[:, :length]
            line = f"{deg:5.1f} deg echo at {depth:4d}:"
            for centre in (False, True):
                img = np.abs(migrate(data, theta, pitch, c, fs, centre=centre))
                peak = 20 * np.log10(img.max() / ref.max())
                err = 20 * np.log10(np.linalg.norm(img - ref) / ref.max())
                name = "centred" if centre else "plain"
                line += f"  {name} peak {peak:+5.1f} dB error {err:+6.1f} dB"
            print(line)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--centring", action="store_true")
    parser.add_argument("--length", type=int, default=512)
    parser.add_argument("--angles", type=float, nargs="+", default=[0, 10, -20, 20, 30])
    args = parser.parse_args()
    if args.check:
        raise SystemExit(check(args))
    if args.centring:
        raise SystemExit(centring(args))
    parser.print_help()


if __name__ == "__main__":
    main()
