#!/usr/bin/env python3
# =============================================================================
# cordic_widths.py : stage widths of the repair's CORDIC units
# =============================================================================
"""Find the stage widths of REP_TURN_W and REP_SLOPE_W in rdg_health_pkg.

The rotation angle is run for all 4096 phases and the vectoring y for every
16-bit element, with the arithmetic of doc/arith_health.rst sections 9.2 and
9.3. Each width is the fewest signed bits that hold every value of its stage.
With --check the widths in rtl/health/rdg_health_pkg.sv are compared with the
ones found, and the exit status is 1 when they differ.
"""

import argparse
import pathlib
import re
import sys

import numpy as np

ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]
STEPS = len(ATAN)
ANGLE_W = 16
GUARD = 4
PACKAGE = pathlib.Path(__file__).resolve().parent.parent / "rtl/health/rdg_health_pkg.sv"


def signed_width(low, high):
    width = 1
    while low < -(1 << (width - 1)) or high > (1 << (width - 1)) - 1:
        width += 1
    return width


def wrap(value):
    value &= (1 << ANGLE_W) - 1
    return value - (1 << ANGLE_W) if value >> (ANGLE_W - 1) else value


def turn_widths():
    low = [0] * (STEPS + 1)
    high = [0] * (STEPS + 1)
    for phase in range(4096):
        flip = ((phase >> 11) ^ (phase >> 10)) & 1
        rest = ((((phase >> 11) ^ flip) & 1) << 11) | (phase & 0x7FF)
        z = wrap(rest << GUARD)
        for step in range(STEPS + 1):
            low[step] = min(low[step], z)
            high[step] = max(high[step], z)
            if step < STEPS:
                z = wrap(z - ATAN[step] if z >= 0 else z + ATAN[step])
    return [signed_width(low[s], high[s]) for s in range(STEPS + 1)]


def slope_widths():
    low = [0] * (STEPS + 1)
    high = [0] * (STEPS + 1)
    imag = np.arange(-32768, 32768, dtype=np.int32)[np.newaxis, :]
    block = 64
    for first in range(-32768, 32768, block):
        real = np.arange(first, first + block, dtype=np.int32)[:, np.newaxis]

        # Right half-plane
        negative = real < 0
        x = np.broadcast_to(np.where(negative, -real, real) << GUARD, (block, imag.size))
        y = np.where(negative, -imag, imag) << GUARD
        for step in range(STEPS + 1):
            low[step] = min(low[step], int(y.min()))
            high[step] = max(high[step], int(y.max()))
            if step < STEPS:
                below = y < 0
                x, y = (np.where(below, x - (y >> step), x + (y >> step)),
                        np.where(below, y + (x >> step), y - (x >> step)))
    return [signed_width(low[s], high[s]) for s in range(STEPS + 1)]


def package_widths(name):
    text = PACKAGE.read_text()
    match = re.search(name + r"\[REP_STEPS\+1\]\s*=\s*'\{([^}]*)\}", text)
    if not match:
        sys.exit(f"cordic_widths.py: {name} not found in {PACKAGE}")
    return [int(value) for value in match.group(1).split(",")]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="compare with the package")
    args = parser.parse_args()

    found = {"REP_TURN_W": turn_widths(), "REP_SLOPE_W": slope_widths()}
    status = 0
    for name, widths in found.items():
        print(f"{name} = {widths}")
        if args.check and package_widths(name) != widths:
            print(f"cordic_widths.py: {name} in the package differs", file=sys.stderr)
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
