#!/usr/bin/env python3
import sys

import numpy as np

import gmsk_model as gm

KD_CLEAN = 9050  # per-bit slope at the clean envelope, LSB per radian
AMP_CLEAN = 4096 / np.sqrt(1.04)
ANGLES = np.arange(-8, 9, 2)  # degrees


def slope(ebn0_db, nbits, seed):
    """Mean every-sample error against a fixed phase error in K_D, fitted over +-8 degrees and
    taken between -2 and +2 degrees."""
    rng = np.random.default_rng(seed)
    _, x = gm.gmsk(nbits, rng, ebn0_db)
    taps = np.array(gm.c0_q15(), float) / 2 ** 15
    means = []
    for deg in ANGLES:
        y = np.convolve(x * np.exp(1j * np.radians(deg)) * AMP_CLEAN, taps)[:x.size]
        err = y.imag * np.sign(y.real) - y.real * np.sign(y.imag)
        means.append(err[100:].mean())
    means = np.array(means)
    centre = (means[ANGLES == 2][0] - means[ANGLES == -2][0]) / np.radians(4)
    return np.polyfit(np.radians(ANGLES), means, 1)[0] / KD_CLEAN, centre / KD_CLEAN


def main():
    nbits = int(sys.argv[1]) if len(sys.argv) > 1 else 20000
    print("every-sample detector slope, share of the per-bit K_D: over +-8 deg, between +-2 deg")
    for ebn0 in (None, 30, 20, 15, 10, 7, 5):
        label = "clean" if ebn0 is None else f"{ebn0} dB"
        wide, centre = slope(ebn0, nbits, 5)
        print(f"{label:>8}: {wide:5.2f} {centre:5.2f}")


if __name__ == "__main__":
    main()
