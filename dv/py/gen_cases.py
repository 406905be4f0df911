#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : write AFE test inputs and float reference images
# =============================================================================
"""Writes plane-wave test inputs for the testbench and checks the float model.

Each case is an AFE stream (one 14-bit sample per line, instant-major,
channel-minor) and the FIR taps (one 16-bit tap per line). The float64 images
of the same migration are written only on request, into a build folder.
"""

import argparse
import pathlib
import sys

import numpy as np

import fkmig
import planewave as pw

CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"

POINTS = [(4.8e-3, 3.0e-3), (9.6e-3, 5.0e-3), (14.4e-3, 7.0e-3)]


def hex_lines(values, bits):
    mask = (1 << bits) - 1
    digits = (bits + 3) // 4
    return "".join(f"{int(v) & mask:0{digits}x}\n" for v in values)


def make_case(name, geo, scat, taps, out_dir, image_dir):
    adc = pw.quantize(pw.rf_channels(geo, scat))
    baseband = pw.ddc(adc.astype(float), taps)
    t0 = 3 / geo.adc_rate - pw.ddc_delay(geo)
    image = fkmig.migrate(geo, baseband, t0)
    (out_dir / f"{name}_afe.hex").write_text(hex_lines(adc.reshape(-1), pw.ADC_BITS))
    if image_dir is not None:
        image_dir.mkdir(parents=True, exist_ok=True)
        np.save(image_dir / f"{name}_image.npy", image)
    return image, t0


def check_points(geo, image):
    """Every point target peaks within one pixel of its geometric position."""
    worst = 0
    for x, z in POINTS:
        row, col = fkmig.pixel_of(geo, x, z)
        r0, c0 = max(0, row - 4), max(0, col - 4)
        window = np.abs(image[r0:row + 5, c0:col + 5])
        r, c = np.unravel_index(np.argmax(window), window.shape)
        worst = max(worst, abs(r0 + r - row), abs(c0 + c - col))
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    parser.add_argument("--images", type=pathlib.Path, help="folder for the float64 images")
    parser.add_argument("--check", action="store_true", help="only run the float self-check")
    args = parser.parse_args()

    taps = pw.fir_taps()
    failures = 0
    images = []
    for angle in (-10.0, 0.0, 10.0):
        geo = pw.Geometry(angle_deg=angle)
        adc = pw.quantize(pw.rf_channels(geo, pw.points(POINTS)))
        baseband = pw.ddc(adc.astype(float), taps)
        t0 = 3 / geo.adc_rate - pw.ddc_delay(geo)
        image = fkmig.migrate(geo, baseband, t0)
        images.append(image)
        worst = check_points(geo, image)
        print(f"points at {angle:+5.1f} deg: worst peak offset {worst} pixel")
        failures += worst > 1
    worst = check_points(pw.Geometry(), fkmig.compound(images))
    print(f"compounded points: worst peak offset {worst} pixel")
    failures += worst > 1

    if not args.check:
        args.out.mkdir(parents=True, exist_ok=True)
        (args.out / "fir_taps.hex").write_text(hex_lines(taps, 16))
        make_case("points_0", pw.Geometry(), pw.points(POINTS), taps, args.out, args.images)
        make_case("points_10", pw.Geometry(angle_deg=10.0), pw.points(POINTS), taps, args.out, args.images)
        rng = np.random.default_rng(1)
        make_case("speckle_0", pw.Geometry(), pw.speckle(pw.Geometry(), 200, rng), taps, args.out, args.images)
        print(f"cases written to {args.out}")

    print(f"{4 - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
