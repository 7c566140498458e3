#!/usr/bin/env python3
import os
import sys

import numpy as np

SEED = 7001
IN_MAX = 2047
IN_MIN = -2048
DC_FRAC = 16
FE_W = 16


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def model(samples, dc_shift, dc_bypass, burst_count, burst_window):
    """Returns (i, q, ovr, burst, event) per sample."""
    shift = max(dc_shift, 1)
    dc = [0, 0]
    inc = [0, 0]
    enabled = burst_count != 0 and burst_window != 0
    window_open = False
    pos = count = hold = 0
    burst = False
    out = []
    for i, q, ovr in samples:
        flag = int(ovr or i in (IN_MAX, IN_MIN) or q in (IN_MAX, IN_MIN))
        y = []
        for rail, x in enumerate((i, q)):
            y.append(saturate((x << 4) - (dc[rail] >> (DC_FRAC - 4)), FE_W))
            new_inc = ((x << DC_FRAC) - dc[rail]) >> shift
            dc[rail] += inc[rail]
            inc[rail] = new_inc
            if dc_bypass:
                dc[rail] = inc[rail] = 0

        event = False
        if enabled:
            if window_open:
                pos += 1
                count += flag
            elif flag:
                window_open = True
                pos = count = 1
            met = window_open and count >= burst_count
            if window_open and pos == burst_window:
                window_open = False
            was = burst
            if met:
                burst = True
                hold = burst_window
            elif burst:
                burst = hold != 1
                hold -= 1
            event = burst and not was
        out.append((y[0], y[1], flag, int(burst), int(event)))
    return out


def segments(rng):
    seg = []

    # DC offset with a tone and noise
    n = 3000
    t = np.arange(n)
    i = 300 + 700 * np.cos(2 * np.pi * 0.013 * t) + rng.normal(0, 40, n)
    q = -200 + 700 * np.sin(2 * np.pi * 0.013 * t) + rng.normal(0, 40, n)
    ovr = np.zeros(n, int)
    seg.append(((6, 0, 0, 0), i, q, ovr))

    # isolated clips, a dense clipping burst, an overrange burst, then a sparse pattern
    n = 2400
    i = rng.normal(0, 500, n)
    q = rng.normal(0, 500, n)
    ovr = np.zeros(n, int)
    for k in (50, 120, 121, 300):
        i[k] = IN_MAX
    i[600:800] = np.where(rng.random(200) < 0.6, IN_MAX, IN_MIN)
    ovr[1200:1260] = 1
    ovr[1600:2000:3] = 1
    q[2100:2110] = IN_MIN
    seg.append(((10, 0, 20, 64), i, q, ovr))

    # bypass with full-scale values
    n = 800
    i = rng.integers(IN_MIN, IN_MAX + 1, n)
    q = rng.integers(IN_MIN, IN_MAX + 1, n)
    ovr = (rng.random(n) < 0.05).astype(int)
    seg.append(((3, 1, 0, 64), i, q, ovr))

    # fastest tracker on a full-scale square wave saturates the output; burst window of 1
    n = 600
    t = np.arange(n)
    i = np.where((t // 40) % 2 == 0, IN_MAX - 1, IN_MIN + 1) + 0.0
    q = np.where((t // 25) % 2 == 0, 1500, -1500) + 0.0
    ovr = (rng.random(n) < 0.02).astype(int)
    seg.append(((0, 0, 1, 1), i, q, ovr))

    # slow tracker with a burst needing three windows of flags in a row
    n = 1500
    i = rng.normal(-900, 300, n)
    q = rng.normal(800, 300, n)
    ovr = np.zeros(n, int)
    ovr[200:1100] = rng.random(900) < 0.5
    seg.append(((15, 0, 100, 256), i, q, ovr))
    return seg


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    segs = segments(rng)
    with open(os.path.join(out, "segments.txt"), "w") as f:
        f.write(f"{len(segs)}\n")
    for k, (cfg, i, q, ovr) in enumerate(segs):
        i = np.clip(np.round(i), IN_MIN, IN_MAX).astype(int)
        q = np.clip(np.round(q), IN_MIN, IN_MAX).astype(int)
        stim = list(zip(i.tolist(), q.tolist(), ovr.tolist()))
        exp = model(stim, *cfg)
        with open(os.path.join(out, f"stim_{k}.txt"), "w") as f:
            f.write(" ".join(str(v) for v in cfg) + f" {len(stim)}\n")
            for row in stim:
                f.write(" ".join(str(v) for v in row) + "\n")
        with open(os.path.join(out, f"exp_{k}.txt"), "w") as f:
            for row in exp:
                f.write(" ".join(str(v) for v in row) + "\n")
        if k == 0:
            # the tracker must have removed the offset by the end of the segment
            tail = np.array(exp[-1000:])
            if abs(tail[:, 0].mean()) > 16 * 3 or abs(tail[:, 1].mean()) > 16 * 3:
                sys.exit("cond_front: DC not removed in the model")
        bursts = sum(r[4] for r in exp)
        print(f"segment {k}: cfg {cfg}, {len(stim)} samples, {bursts} burst events")


if __name__ == "__main__":
    main()
