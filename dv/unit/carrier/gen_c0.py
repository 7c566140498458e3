#!/usr/bin/env python3
import numpy as np

import gmsk_model as gm


def main():
    taps = gm.c0_q15()
    c = taps / 32768.0
    print(f"# C0 taps, BT = {gm.BT}, L = {gm.L_TRUNC}, {gm.SPS} samples per bit, centre tap 0.5")
    print(f"# sum of taps {taps.sum()} ({c.sum():.5f}), sum of squares {np.sum(c * c):.5f}")
    for k, t in enumerate(taps):
        print(f"{k:2d} {t:6d} 16'h{int(t) & 0xFFFF:04X} {c[k]:+.6f}")


if __name__ == "__main__":
    main()
