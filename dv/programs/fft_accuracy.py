#!/usr/bin/env python3
"""SNR of the Q31 FFT programs' output against numpy.fft in double precision."""

import argparse
import math
import pathlib
import sys

import numpy as np

Q31 = 2.0 ** -31

# Design review R8: a 1,024-point FFT must reach 120 dB. Larger sizes are reported only.
TARGET_DB = 120.0
TARGET_POINTS = 1024


def snr_db(folder, name):
    x = np.loadtxt(folder / f"{name}_input.txt", dtype=np.int64) * Q31
    y = np.loadtxt(folder / f"{name}_output.txt", dtype=np.int64) * Q31
    points = x.shape[0]
    stages = points.bit_length() - 1

    # Halving at every stage and once more before the first non-trivial twiddle
    reference = np.fft.fft(x[:, 0] + 1j * x[:, 1]) / 2.0 ** (stages + 1)
    error = (y[:, 0] + 1j * y[:, 1]) - reference
    snr = 10 * math.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))
    worst = np.max(np.maximum(np.abs(error.real), np.abs(error.imag))) / Q31
    return points, snr, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder with NAME_input.txt and NAME_output.txt files")
    folder = pathlib.Path(parser.parse_args().folder)

    names = sorted(path.name[:-len("_input.txt")] for path in folder.glob("fft*_input.txt"))
    if not names:
        print(f"no FFT output in {folder}")
        print("FFT accuracy FAILED")
        return 1

    met = []
    for name in names:
        points, snr, worst = snr_db(folder, name)
        if points == TARGET_POINTS:
            verdict = "met" if snr >= TARGET_DB else "MISSED"
            met.append(snr >= TARGET_DB)
            target = f", target {TARGET_DB:.0f} dB {verdict}"
        else:
            target = ", reported only"
        print(f"{name}: SNR {snr:.2f} dB, worst component error {worst:.1f} LSB{target}")
    if not met:
        print(f"no {TARGET_POINTS}-point FFT output")
    failed = not met or not all(met)
    print("FFT accuracy FAILED" if failed else "FFT accuracy PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
