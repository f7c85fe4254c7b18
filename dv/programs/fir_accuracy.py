#!/usr/bin/env python3
"""SNR of the model's Q31 FIR against a double-precision scipy filter."""

import argparse
import math
import pathlib
import sys

import numpy as np
from scipy import signal

Q31 = 2.0 ** -31

# The 80-bit accumulator holds every 62-bit product exactly, so the only error is one
# half-even rounding of the sum to Q31: uniform over half an LSB either side, q^2/12.
# We allow twice that power (3 dB) before calling the output wrong.
MARGIN_DB = 3.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", nargs="?", default="build/model",
                        help="folder with fir_taps.txt, fir_input.txt and fir_output.txt")
    folder = pathlib.Path(parser.parse_args().folder)

    taps = np.loadtxt(folder / "fir_taps.txt", dtype=np.int64) * Q31
    x = np.loadtxt(folder / "fir_input.txt", dtype=np.int64) * Q31
    y = np.loadtxt(folder / "fir_output.txt", dtype=np.int64) * Q31

    # Rows are samples, columns are channels. The input starts with the delay line's history,
    # so only the last rows line up with the model's block.
    reference = signal.lfilter(taps, [1.0], x, axis=0)[-y.shape[0]:]
    error = y - reference

    signal_power = np.mean(reference ** 2)
    noise_power = np.mean(error ** 2)
    snr = 10 * math.log10(signal_power / noise_power)
    ideal = 10 * math.log10(signal_power / (Q31 ** 2 / 12))
    bound = ideal - MARGIN_DB
    worst = np.max(np.abs(error)) / Q31

    print(f"FIR SNR {snr:.2f} dB, one Q31 rounding gives {ideal:.2f} dB, bound {bound:.2f} dB")
    print(f"worst error {worst:.4f} LSB over {y.size} outputs")
    if snr < bound or worst > 0.5 + 1e-3:
        print("FIR accuracy FAILED")
        return 1
    print("FIR accuracy PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
