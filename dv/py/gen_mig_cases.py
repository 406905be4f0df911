#!/usr/bin/env python3
# =============================================================================
# gen_mig_cases.py : migration records and float64 reference images
# =============================================================================
"""Writes one baseband record and its float64 migrated image.

A case is named KIND_DEGREES_INTERP_LENGTH with an optional _toff suffix, for
example points_30_sinc_512 or speckle_10_linear_128. KIND is points (targets
spread over the whole record, the last eighth included), offgrid or speckle,
INTERP is linear or sinc, and _toff delays every echo by the DDC's FIR group
delay and sets TIME_OFFSET to match. An offgrid case holds six points at
quarter columns from 16 to 48.75 and at fractional rows from 40 to 118 (to
L - 10 for L other than 128), one in each sixth of that range, each with the
apex of its echo at least four samples inside the record. It takes the band
window -3N/4 .. 3N/4 - 1 of the 2N grid, the other kinds the whole grid. The
record is synthesized on the register-encoded geometry (ARRAY_PITCH and
ADC_RATE at their reset values), and the image is the float64 migration of
exactly that integer record. The testbench tb_model migrates the record with
the bit-exact model and compares the two images.
"""

import argparse
import pathlib
import sys

import numpy as np

import stolt_float as sf

# Point targets as fractions of the record depth and element columns
POINTS = [(12, 0.10), (50, 0.25), (22, 0.40), (40, 0.55), (16, 0.70),
          (46, 0.82), (30, 0.93)]


def parse(name):
    fields = name.split("_")
    toff = fields[-1] == "toff"
    if toff:
        fields = fields[:-1]
    if len(fields) != 4 or fields[0] not in ("points", "offgrid", "speckle") or \
            fields[2] not in ("linear", "sinc"):
        raise SystemExit(f"error: cannot parse case name {name}")
    return fields[0], float(fields[1]), fields[2] == "sinc", int(fields[3]), toff


def offgrid(job, rng, delay):
    deepest = 118 if job.rec_len == 128 else job.rec_len - 10
    stride = (deepest - 40) / 6
    points = []
    for layer in range(6):
        while True:
            col = 16 + 0.25 * rng.integers(0, 132)
            row = 40 + stride * (layer + rng.uniform(0.3, 0.7))
            x, z = col * job.pitch_m, row * job.pixel_depth
            if sf.apex_sample(job, x, z, delay) <= job.rec_len - 4:
                points.append((x, z, 1.0))
                break
    return points


def scene(kind, job, rng, delay):
    dz = job.pixel_depth
    pitch = job.pitch_m
    if kind == "points":
        return [(col * pitch, frac * job.rec_len * dz, 1.0) for col, frac in POINTS]
    if kind == "offgrid":
        return offgrid(job, rng, delay)
    count = job.rec_len * 3
    return list(zip(rng.uniform(0, 63 * pitch, count),
                    rng.uniform(0.05 * job.rec_len * dz, 0.9 * job.rec_len * dz, count),
                    rng.normal(size=count)))


def write_case(name, out_dir):
    kind, degrees, sinc, length, toff = parse(name)
    delay = sf.FIR_DELAY if toff else 0.0
    job = sf.Job(angle=int(round(degrees / 360 * 65536)), rec_len=length, sinc=sinc,
                 time_offset=int(round(delay * 64)))
    half = 3 * job.size // 4 if kind == "offgrid" else job.size
    job.band_lo, job.band_hi = -half, half - 1
    rng = np.random.default_rng(length + int(degrees))
    scatterers = scene(kind, job, rng, delay)
    record = sf.quantize(sf.synth(job, scatterers, delay=delay))
    image = sf.migrate(job, record)

    words = []
    for ch in range(sf.ELEMENTS):
        for m in range(length):
            re = int(record[ch, m].real) & 0xFFFF
            im = int(record[ch, m].imag) & 0xFFFF
            words.append(f"{im:04x}{re:04x}\n")
    (out_dir / f"{name}_record.hex").write_text("".join(words))

    targets = [sf.true_pixel(job, x, z) for x, z, _ in scatterers] if kind != "speckle" else []
    lines = [f"{job.angle} {job.sound_speed} {job.demod} {length} {job.size} {job.band_lo} "
             f"{job.band_hi} {job.time_offset} {int(sinc)} {len(targets)}\n"]
    lines += [f"{col:.3f} {row:.3f}\n" for row, col in targets]
    lines += [f"{v.real:.9e} {v.imag:.9e}\n" for v in image.reshape(-1)]
    (out_dir / f"{name}_float.txt").write_text("".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build/cases"))
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for name in args.cases:
        write_case(name, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
