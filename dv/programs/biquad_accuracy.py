#!/usr/bin/env python3
"""Error of the design's Q31 biquad cascade against scipy.signal.sosfilt in double precision."""

import argparse
import math
import pathlib
import sys

import numpy as np
from scipy import signal

Q31 = 2.0 ** -31
SECTIONS = 8

# Each section rounds three values to Q31 (y, s1 and s2), each by at most half an LSB with
# variance q^2/12. All three reach the cascade output through 1/A(z) of their own section and
# the sections after it (s1 one sample and s2 two samples later). The noise power is then
# 3 q^2/12 times the sum of the squared impulse responses, and the worst error at most
# 3 q/2 times the sum of their absolute values. We allow the SNR 3 dB below the prediction.
MARGIN_DB = 3.0
RESPONSE_LENGTH = 4096


def error_gains(sos):
    """Sums of squares and of magnitudes of every rounding point's impulse response."""
    impulse = np.zeros(RESPONSE_LENGTH)
    impulse[0] = 1.0
    power = 0.0
    magnitude = 0.0
    for k in range(SECTIONS):
        tail = sos[k:].copy()
        tail[0, :3] = [1.0, 0.0, 0.0]
        response = signal.sosfilt(tail, impulse)
        power += 3 * np.sum(response ** 2)
        magnitude += 3 * np.sum(np.abs(response))
    return power, magnitude


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", nargs="?", default="build/top",
                        help="folder with the biquad_*.txt files of the top-level biquad case")
    folder = pathlib.Path(parser.parse_args().folder)

    coefficients = np.loadtxt(folder / "biquad_sections.txt", dtype=np.int64, ndmin=2) * Q31
    states = np.loadtxt(folder / "biquad_states.txt", dtype=np.int64, ndmin=2) * Q31
    x = np.loadtxt(folder / "biquad_input.txt", dtype=np.int64, ndmin=2) * Q31
    y = np.loadtxt(folder / "biquad_output.txt", dtype=np.int64, ndmin=2) * Q31
    channels = x.shape[1]
    if coefficients.shape != (channels, 5 * SECTIONS) or states.shape != (channels, 2 * SECTIONS) \
            or y.shape != x.shape:
        print("biquad files do not match in shape")
        return 1

    reference = np.zeros_like(x)
    noise_power = 0.0
    worst_bound = 0.0
    for channel in range(channels):
        b_and_a = coefficients[channel].reshape(SECTIONS, 5)
        sos = np.column_stack([b_and_a[:, :3], np.ones(SECTIONS), b_and_a[:, 3:]])
        zi = states[channel].reshape(SECTIONS, 2)
        reference[:, channel], _ = signal.sosfilt(sos, x[:, channel], zi=zi)
        power, magnitude = error_gains(sos)
        noise_power += power * Q31 ** 2 / 12 / channels
        worst_bound = max(worst_bound, magnitude * 0.5)

    error = y - reference
    signal_power = np.mean(reference ** 2)
    snr = 10 * math.log10(signal_power / np.mean(error ** 2))
    predicted = 10 * math.log10(signal_power / noise_power)
    bound = predicted - MARGIN_DB
    worst = np.max(np.abs(error)) / Q31

    print(f"biquad SNR {snr:.2f} dB, predicted from the Q31 roundings {predicted:.2f} dB, "
          f"bound {bound:.2f} dB")
    print(f"worst error {worst:.3f} LSB over {y.size} outputs, bound {worst_bound:.3f} LSB")
    if snr < bound or worst > worst_bound:
        print("biquad accuracy FAILED")
        return 1
    print("biquad accuracy PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
