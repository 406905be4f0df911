#!/usr/bin/env python3
# =============================================================================
# gen_health_cases.py : faulty-channel AFE streams and clean float images
# =============================================================================
"""Writes an AFE stream with dead, hot and impulsive channels planted.

The scene (point targets or speckle) is synthesized at the ADC on the
register-encoded geometry. Dead channels carry only a few LSB of noise, hot
channels carry broadband noise far above the median channel energy, and a
fraction of all samples carry single-sample spikes. The float64 image of the
same scene without faults, through the float DDC and migration, is written
beside the stream for the robustness comparison.
"""

import argparse
import pathlib
import sys

import numpy as np

import planewave as pw
import stolt_float as sf

PITCH = 5033 / 2 ** 24
ADC_RATE = 19531 * 2 ** 10
SOUND_SPEED = 1540
DEMOD = 16384

DEAD = (5, 22, 41, 58)
HOT = (13, 47)
IMPULSE_RATE = 0.01
HOT_FACTOR = 64.0
DEAD_NOISE = 2


# -----------------------------------------------------------------------------
# Scene
# -----------------------------------------------------------------------------
def geometry(length, degrees):
    return pw.Geometry(pitch=PITCH, sound_speed=SOUND_SPEED, adc_rate=ADC_RATE,
                       angle_deg=degrees, record_len=length)


def scene(kind, geo, rng):
    dz = SOUND_SPEED / (2 * geo.baseband_rate)
    depth = geo.record_len * dz
    if kind == "points":
        rows = (0.3, 0.5, 0.7)
        cols = (20, 40, 30)
        return pw.points([(c * PITCH, r * depth) for c, r in zip(cols, rows)])
    return pw.speckle(geo, 4 * geo.record_len, rng)


def branch_deviation(adc):
    """Largest departure of a mixed sample from its same-branch neighbours."""
    n = np.arange(adc.shape[0])
    sign = np.where(n % 4 < 2, 1, -1)[:, None]
    z = adc * sign
    mean = (z[:-4] + z[4:]) / 2
    return np.max(np.abs(z[2:-2] - mean))


# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
def plant(clean, taps, rng, kinds):
    """Returns the faulty stream and the impulse threshold that the test sets."""
    adc = clean.copy()
    samples = adc.shape[0]
    limit = 2 ** (pw.ADC_BITS - 1)

    for ch in DEAD if "channels" in kinds else ():
        adc[:, ch] = rng.integers(-DEAD_NOISE, DEAD_NOISE + 1, samples)

    # Hot noise scaled to a multiple of the median clean channel energy
    energy = np.sum(np.abs(pw.ddc(clean.astype(float), taps)) ** 2, axis=0)
    reference = np.median(energy)
    noise = rng.normal(size=(samples, len(HOT)))
    noise_energy = np.sum(np.abs(pw.ddc(noise, taps)) ** 2, axis=0)
    for i, ch in enumerate(HOT if "channels" in kinds else ()):
        gain = np.sqrt(HOT_FACTOR * reference / noise_energy[i])
        adc[:, ch] = np.clip(np.round(clean[:, ch] + gain * noise[:, i]), -limit, limit - 1)

    # The threshold clears the largest residual of the clean echoes under the
    # detector's median of five branch predictions,
    # taken on the whole record without blanking and with nothing replaced
    n = np.arange(samples)
    z = clean * np.where(n % 4 < 2, 1, -1)[:, None]

    def branch(offset):
        m = n + offset
        inside = (m >= 0) & (m < samples)
        return np.where(inside[:, None], z[np.clip(m, 0, samples - 1)], 0), inside

    h1, have_h1 = branch(-2)
    h2, have_h2 = branch(-4)
    h3, have_h3 = branch(-6)
    later = []
    for k in (1, 2, 3, 4):
        f, have_f = branch(2 * k)
        later.append(np.where(have_f[:, None], f, np.where(have_h1[:, None], h1, 0)))
    f1, f2, f3, _ = later
    # The first sample of a branch takes the middle of itself and four later inputs
    fill = np.sort(np.stack([z] + later), axis=0)[2]
    h1 = np.where(have_h1[:, None], h1, fill)
    h2 = np.where(have_h2[:, None], h2, h1)
    h3 = np.where(have_h3[:, None], h3, h2)
    predictions = np.stack([11 * h3 - 23 * h2 + 28 * h1, -8 * h2 + 24 * h1,
                            -6 * h2 + 15 * h1 + 7 * f1, -9 * h2 + 20 * h1 + 5 * f2,
                            -9 * h2 + 22 * h1 + 3 * f3])
    residual = np.abs(16 * z - np.sort(predictions, axis=0)[2]).max() / 16
    threshold = int(1.25 * residual) + 64

    count = int(round(IMPULSE_RATE * adc.size)) if "impulses" in kinds else 0
    flat = rng.choice(adc.size, count, replace=False)
    rows, cols = np.unravel_index(flat, adc.shape)
    size = rng.integers(threshold + 900, limit, count) * rng.choice((-1, 1), count)
    adc[rows, cols] = np.clip(adc[rows, cols] + size, -limit, limit - 1)
    return adc.astype(np.int64), threshold, count


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write_case(name, kind, length, degrees, seed, out_dir, kinds=("channels", "impulses")):
    rng = np.random.default_rng(seed)
    geo = geometry(length, degrees)
    taps = pw.fir_taps()
    clean = pw.quantize(pw.rf_channels(geo, scene(kind, geo, rng)))
    faulty, threshold, count = plant(clean, taps, rng, kinds)
    dead, hot = (DEAD, HOT) if "channels" in kinds else ((), ())

    # Clean image of the job that the test runs, half the 2N grid as its band
    baseband = pw.ddc(clean.astype(float), taps)
    job = sf.Job(angle=round(degrees / 360 * 65536), sound_speed=SOUND_SPEED, rec_len=length, demod=DEMOD)
    job.band_lo, job.band_hi = -job.size // 2, job.size // 2 - 1
    image = sf.migrate(job, baseband.T)
    size = job.size

    mask = (1 << pw.ADC_BITS) - 1
    lines = ["// Generated by dv/py/gen_health_cases.py, do not edit\n"]
    lines += [f"{int(v) & mask:04x}\n" for v in faulty.reshape(-1)]
    lines += [f"{int(t) & 0xFFFF:04x}\n" for t in taps]
    tmp = out_dir / f"{name}_afe.hex.tmp"
    tmp.write_text("".join(lines))
    tmp.replace(out_dir / f"{name}_afe.hex")

    lines = ["# Generated by dv/py/gen_health_cases.py, do not edit\n",
             f"{round(degrees / 360 * 65536)} {length} {size} {threshold} {count}"
             f" {len(dead)} {len(hot)}\n",
             " ".join(str(ch) for ch in dead + hot) + "\n"]
    for z in range(size):
        for x in range(sf.LAT):
            value = image[z, x]
            lines.append(f"{value.real:.9e} {value.imag:.9e}\n")
    tmp = out_dir / f"{name}_image.txt.tmp"
    tmp.write_text("".join(lines))
    tmp.replace(out_dir / f"{name}_image.txt")
    return threshold, count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name")
    parser.add_argument("--scene", choices=("points", "speckle"), default="points")
    parser.add_argument("--length", type=int, default=64)
    parser.add_argument("--angle", type=float, default=0.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build/cases"))
    parser.add_argument("--plant", choices=("all", "channels", "impulses", "none"), default="all",
                        help="faults to plant")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    kinds = ("channels", "impulses") if args.plant == "all" else (args.plant,)
    threshold, count = write_case(args.name, args.scene, args.length, args.angle, args.seed, args.out, kinds)
    print(f"{args.name}: {args.scene} at {args.angle} deg, L = {args.length}, impulse threshold "
          f"{threshold}, {count} spikes, {args.plant} planted")
    return 0


if __name__ == "__main__":
    sys.exit(main())
