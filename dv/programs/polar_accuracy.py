#!/usr/bin/env python3
"""Magnitude, phase, natural log and dB of the polar program against NumPy."""

import argparse
import pathlib
import sys

import numpy as np

Q31 = 2.0 ** -31
LN_FRACTION = 2.0 ** -25
DB_FRACTION = 2.0 ** -21

# Circular results must be within 2^-24 of full scale (phase in turns, full scale one turn)
CIRCULAR_BOUND = 2.0 ** -24
# The specification gives VLN no figure of its own, so we hold it to 2^-24 like the model's
# rotator check. VLN of a magnitude m also carries the magnitude's error divided by m.
LN_BOUND = 2.0 ** -24


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder with polar_db.txt")
    folder = pathlib.Path(parser.parse_args().folder)

    rows = np.loadtxt(folder / "polar_db.txt", dtype=np.int64)
    x, y = rows[:, 0] * Q31, rows[:, 1] * Q31
    magnitude = rows[:, 2] * Q31
    phase = (rows[:, 3] & 0xFFFFFFFF) * 2.0 ** -32
    log = rows[:, 4] * LN_FRACTION
    decibel = rows[:, 5] * DB_FRACTION

    exact = np.hypot(x, y)
    magnitude_error = np.max(np.abs(magnitude - exact / 2))
    turn = np.mod(np.arctan2(y, x) / (2 * np.pi), 1.0)
    phase_error = np.max(np.abs(np.mod(phase - turn + 0.5, 1.0) - 0.5))

    # The log and dB see the rounded magnitude, so they are held to it plus the log's bound
    log_error = np.abs(log - np.log(exact / 2))
    log_allowed = CIRCULAR_BOUND / (exact / 2) + LN_BOUND
    db_error = np.abs(decibel - 20 * np.log10(exact))
    db_allowed = 20 / np.log(10) * log_allowed + 2 * DB_FRACTION

    print(f"{len(rows)} values, magnitudes from {20 * np.log10(exact.min()):.1f} dB to "
          f"{20 * np.log10(exact.max()):.1f} dB full scale")
    print(f"magnitude worst error {magnitude_error / Q31:.1f} LSB, bound "
          f"{CIRCULAR_BOUND / Q31:.0f} LSB")
    print(f"phase worst error {phase_error * 2 ** 32:.1f} turn LSB, bound "
          f"{CIRCULAR_BOUND * 2 ** 32:.0f} turn LSB")
    print(f"ln worst error {np.max(log_error):.3g}, worst against its bound "
          f"{np.max(log_error / log_allowed):.3f}")
    print(f"dB worst error {np.max(db_error):.3g} dB, worst against its bound "
          f"{np.max(db_error / db_allowed):.3f}")

    failed = (magnitude_error > CIRCULAR_BOUND or phase_error > CIRCULAR_BOUND
              or np.any(log_error > log_allowed) or np.any(db_error > db_allowed))
    print("polar accuracy FAILED" if failed else "polar accuracy PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
