#!/usr/bin/env python3
"""Error of the design's biquad cascade against scipy.signal.sosfilt in double precision."""

import argparse
import math
import pathlib
import sys

import numpy as np
from scipy import signal

Q31 = 2.0 ** -31
SECTIONS = 8

# Each section rounds y to Q31 and s1 and s2 to its own format (LSB q = 2^-f), each by at
# most half an LSB with variance q^2/12. The coefficients, input and starting states are read
# from the files, so the reference uses exactly the quantized values and these roundings are
# the only error. Each reaches the cascade output through 1/A(z) of its own section and the
# sections after it, s1 one sample and s2 two samples later than y. The block is short next to
# the decay of a low-frequency pole, so we count only the roundings made inside the block:
# output n carries the squared impulse response summed up to lag n, and the worst error at
# most q/2 times the summed magnitudes. We allow the SNR 3 dB below the prediction.
MARGIN_DB = 3.0


def error_gains(sos, fractions, samples):
    """Noise power, averaged over the block, and the largest error, both in Q31 LSBs."""
    impulse = np.zeros(samples)
    impulse[0] = 1.0
    power = np.zeros(samples)
    magnitude = np.zeros(samples)
    for k in range(SECTIONS):
        tail = sos[k:].copy()
        tail[0, :3] = [1.0, 0.0, 0.0]
        response = signal.sosfilt(tail, impulse)
        squares = np.cumsum(response ** 2)
        sizes = np.cumsum(np.abs(response))
        state_lsb = 2.0 ** (31 - fractions[k])
        for delay, lsb in ((0, 1.0), (1, state_lsb), (2, state_lsb)):
            power[delay:] += lsb ** 2 / 12 * squares[:samples - delay]
            magnitude[delay:] += lsb / 2 * sizes[:samples - delay]
    return np.mean(power), np.max(magnitude)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", nargs="?", default="build/top",
                        help="folder with the <prefix>_*.txt files of the top-level case")
    parser.add_argument("--prefix", default="biquad",
                        help="biquad for the Q31 kernel, biquad_eq for the equalizer")
    arguments = parser.parse_args()
    folder = pathlib.Path(arguments.folder)
    prefix = arguments.prefix

    fractions = np.loadtxt(folder / f"{prefix}_fractions.txt", dtype=np.int64, ndmin=1)
    if fractions.shape != (SECTIONS,) or np.any(fractions < 1) or np.any(fractions > 31):
        print(f"{prefix}_fractions.txt does not hold {SECTIONS} formats")
        return 1
    coefficients = np.loadtxt(folder / f"{prefix}_sections.txt", dtype=np.int64, ndmin=2) \
        * np.repeat(2.0 ** -fractions, 5)
    states = np.loadtxt(folder / f"{prefix}_states.txt", dtype=np.int64, ndmin=2) \
        * np.repeat(2.0 ** -fractions, 2)
    x = np.loadtxt(folder / f"{prefix}_input.txt", dtype=np.int64, ndmin=2) * Q31
    y = np.loadtxt(folder / f"{prefix}_output.txt", dtype=np.int64, ndmin=2) * Q31
    channels = x.shape[1]
    if coefficients.shape != (channels, 5 * SECTIONS) or states.shape != (channels, 2 * SECTIONS) \
            or y.shape != x.shape:
        print(f"{prefix} files do not match in shape")
        return 1

    reference = np.zeros_like(x)
    noise_power = 0.0
    worst_bound = 0.0
    widest = 0.0
    for channel in range(channels):
        b_and_a = coefficients[channel].reshape(SECTIONS, 5)
        widest = max(widest, np.max(np.abs(b_and_a)))
        sos = np.column_stack([b_and_a[:, :3], np.ones(SECTIONS), b_and_a[:, 3:]])
        zi = states[channel].reshape(SECTIONS, 2)
        reference[:, channel], _ = signal.sosfilt(sos, x[:, channel], zi=zi)
        power, magnitude = error_gains(sos, fractions, x.shape[0])
        noise_power += power * Q31 ** 2 / channels
        worst_bound = max(worst_bound, magnitude)

    error = y - reference
    signal_power = np.mean(reference ** 2)
    snr = 10 * math.log10(signal_power / np.mean(error ** 2))
    predicted = 10 * math.log10(signal_power / noise_power)
    bound = predicted - MARGIN_DB
    worst = np.max(np.abs(error)) / Q31

    formats = " ".join(f"Q{32 - f}.{f}" if f < 31 else "Q31" for f in fractions)
    print(f"{prefix}: sections in {formats}, largest coefficient magnitude {widest:.4f}")
    print(f"{prefix} SNR {snr:.2f} dB, predicted from its roundings {predicted:.2f} dB, "
          f"bound {bound:.2f} dB")
    print(f"worst error {worst:.3f} LSB over {y.size} outputs, bound {worst_bound:.3f} LSB")
    if snr < bound or worst > worst_bound:
        print(f"{prefix} accuracy FAILED")
        return 1
    print(f"{prefix} accuracy PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
