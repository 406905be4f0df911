#!/usr/bin/env python3
# =============================================================================
# stage_error.py : split the model's image error by stage
# =============================================================================
"""Splits the image error of the bit-exact model by stage.

Reads a case written by gen_mig_cases.py and the matrices that tb_model dumps
with +DUMP_STAGES=FILE, then finishes the float64 migration from the model's
M2 (after passes 1 and 2) and from its M3 (after pass 3). Each line gives the
worst pixel error of the image so obtained, in dB below the float image peak,
so the stage where the error arises is the first line that falls short.
"""

import argparse
import pathlib
import sys

import numpy as np

import stolt_float as sf


def read_case(base):
    lines = pathlib.Path(f"{base}_float.txt").read_text().split("\n")
    head = [int(v) for v in lines[0].split()]
    job = sf.Job(angle=head[0], sound_speed=head[1], demod=head[2], rec_len=head[3],
                 band_lo=head[5], band_hi=head[6], time_offset=head[7], sinc=bool(head[8]))
    words = [int(w, 16) for w in pathlib.Path(f"{base}_record.hex").read_text().split()]
    words = np.array(words, dtype=np.int64).reshape(sf.ELEMENTS, job.rec_len)
    re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return job, re + 1j * im


def read_dump(path):
    values = pathlib.Path(path).read_text().split()
    width, size, out_exp = (int(v) for v in values[:3])
    pos = 3

    def take(count, pairs):
        nonlocal pos
        data = np.array(values[pos:pos + count * (2 if pairs else 1)], dtype=float)
        pos += count * (2 if pairs else 1)
        return data[0::2] + 1j * data[1::2] if pairs else data

    # Exponents count from the halved record of pass 1, so one more is added
    exp2 = take(width, False) + 1
    m2 = take(width * sf.LAT, True).reshape(width, sf.LAT) * 2.0 ** exp2[:, None]
    exp3 = take(sf.LAT, False) + 1
    m3 = take(sf.LAT * size, True).reshape(sf.LAT, size) * 2.0 ** exp3[:, None]
    image = take(size * sf.LAT, True).reshape(size, sf.LAT)
    return m2, m3, image, out_exp + 1


def finish(out):
    """Float pass 4 from the rows after pass 3: the inverse lateral FFT."""
    return np.fft.ifft(out, axis=0).T


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case base name, e.g. build/cases/points_10_linear_512")
    parser.add_argument("dump", help="file written by tb_model +DUMP_STAGES")
    args = parser.parse_args()
    job, record = read_case(args.case)
    m2, m3, image, out_exp = read_dump(args.dump)
    n = job.size
    half = job.band_hi - job.band_lo + 1
    order = np.argsort([2 * c if c < half // 2 else 2 * (c - half // 2) + 1 for c in range(half)])

    kspace = sf.source_spectrum(job, record)
    reference = sf.migrate(job, record)
    peak = np.max(np.abs(reference))

    def db(candidate):
        return 20 * np.log10(peak / np.max(np.abs(candidate - reference)))

    def from_kspace(ks):
        return sf.finish(job, sf.stolt(job, ks))

    print(f"k-space after pass 2: {20 * np.log10(np.max(np.abs(kspace)) / np.max(np.abs(m2[order] - kspace))):.1f} dB")
    print(f"image from the model's M2 (passes 1 and 2): {db(from_kspace(m2[order])):.1f} dB")
    print(f"image from the model's M3 (passes 1 to 3): {db(finish(m3 * 2.0 / n)):.1f} dB")
    print(f"model image (passes 1 to 4): {db(image * 4.0 / (n * sf.LAT) * 2.0 ** out_exp):.1f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
