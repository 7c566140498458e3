#!/usr/bin/env python3
import os
import sys

import numpy as np

SEED = 7001
IN_MAX = 2047
IN_MIN = -2048
DC_FRAC = 18
FE_W = 16
SLOW_DLOG2 = 4
SLOW_STEP = 2
MAX_DLOG2 = 6
STEP_AT = 2000
STEP = 400


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def gears(dc_shift, dlog2):
    """Fast shift, slow shift and the number of samples the fast one runs after a clear."""
    fast = max(dc_shift, 1)
    slow = fast + (min(dlog2, MAX_DLOG2) - SLOW_STEP if dlog2 > SLOW_DLOG2 else 0)
    slow = min(slow, DC_FRAC)
    return fast, slow, 1 << (fast + 2)


def model(samples, dc_shift, dc_bypass, burst_count, burst_window, dlog2):
    """Returns (i, q, ovr, burst, event) per sample."""
    fast, slow, gear_len = gears(dc_shift, dlog2)
    dc = [0, 0]
    inc = [0, 0]
    enabled = burst_count != 0 and burst_window != 0
    window_open = False
    pos = count = hold = 0
    burst = False
    out = []
    for n, (i, q, ovr) in enumerate(samples):
        flag = int(ovr or i in (IN_MAX, IN_MIN) or q in (IN_MAX, IN_MIN))
        shift = fast if dc_bypass or n < gear_len else slow
        y = []
        for rail, x in enumerate((i, q)):
            y.append(saturate((x << 4) - (dc[rail] >> (DC_FRAC - 4)), FE_W))
            new_inc = ((x << DC_FRAC) + (1 << (shift - 1)) - dc[rail]) >> shift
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


def tracker(samples, dc_shift, dc_bypass, dlog2):
    """Float DC tracker from the loop equations, without the fixed-point floors."""
    fast, slow, gear_len = gears(dc_shift, dlog2)
    x = np.array([[i, q] for i, q, _ in samples], float)
    if dc_bypass:
        return 16.0 * x
    dc = np.zeros(2)
    inc = np.zeros(2)
    y = np.zeros_like(x)
    for n in range(len(x)):
        k = 2.0 ** -(fast if n < gear_len else slow)
        y[n] = 16.0 * (x[n] - dc)
        dc, inc = dc + inc, k * (x[n] - dc)
    return np.clip(y, -(1 << (FE_W - 1)), (1 << (FE_W - 1)) - 1)


def tone_gain(exp, stim, omega, start):
    """Gain of the complex tone at omega from input to output, in dB, over samples from start."""
    n = np.arange(start, len(stim))
    basis = np.exp(-1j * omega * n)
    x = np.array([complex(r[0], r[1]) for r in stim[start:]])
    y = np.array([complex(r[0], r[1]) for r in exp[start:]]) / 16.0
    return 20 * np.log10(abs(np.dot(y, basis)) / abs(np.dot(x, basis)))


def response(k, omega):
    z = np.exp(1j * omega)
    return 20 * np.log10(abs((z * z - z) / (z * z - z + k)))


def segments(rng):
    seg = []

    # DC offset with a tone and noise
    n = 3000
    t = np.arange(n)
    i = 300 + 700 * np.cos(2 * np.pi * 0.013 * t) + rng.normal(0, 40, n)
    q = -200 + 700 * np.sin(2 * np.pi * 0.013 * t) + rng.normal(0, 40, n)
    ovr = np.zeros(n, int)
    seg.append(((6, 0, 0, 0, 0), i, q, ovr))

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
    seg.append(((10, 0, 20, 64, 3), i, q, ovr))

    # bypass with full-scale values
    n = 800
    i = rng.integers(IN_MIN, IN_MAX + 1, n)
    q = rng.integers(IN_MIN, IN_MAX + 1, n)
    ovr = (rng.random(n) < 0.05).astype(int)
    seg.append(((3, 1, 0, 64, 6), i, q, ovr))

    # fastest tracker on a full-scale square wave saturates the output; burst window of 1
    n = 600
    t = np.arange(n)
    i = np.where((t // 40) % 2 == 0, IN_MAX - 1, IN_MIN + 1) + 0.0
    q = np.where((t // 25) % 2 == 0, 1500, -1500) + 0.0
    ovr = (rng.random(n) < 0.02).astype(int)
    seg.append(((0, 0, 1, 1, 0), i, q, ovr))

    # slow tracker with a burst needing three windows of flags in a row
    n = 1500
    i = rng.normal(-900, 300, n)
    q = rng.normal(800, 300, n)
    ovr = np.zeros(n, int)
    ovr[200:1100] = rng.random(900) < 0.5
    seg.append(((15, 0, 100, 256, 0), i, q, ovr))

    # a tone at the slow corner, D = 32 and D = 64
    for dlog2, n in ((5, 25000), (6, 50000)):
        omega = 2.0 ** -gears(6, dlog2)[1]
        t = np.arange(n)
        i = 250 + 1200 * np.cos(omega * t) + rng.normal(0, 3, n)
        q = -150 + 1200 * np.sin(omega * t) + rng.normal(0, 3, n)
        seg.append(((6, 0, 0, 0, dlog2), i, q, np.zeros(n, int)))

    # a static offset from the clear, then a step of DC in the slow gear
    n = 4000
    i = 700 + rng.normal(0, 2, n)
    q = -500 + rng.normal(0, 2, n)
    i[STEP_AT:] += STEP
    seg.append(((5, 0, 0, 0, 6), i, q, np.zeros(n, int)))

    # slowest shift, past the end of its fast gear, with dlog2 7 acting as 6
    n = (1 << 17) + 9000
    i = rng.normal(-900, 300, n)
    q = rng.normal(800, 300, n)
    seg.append(((15, 0, 0, 0, 7), i, q, np.zeros(n, int)))
    return seg


def check_corner(k, cfg, stim, exp):
    """The tone sits at the slow corner, 2^-slow rad per sample."""
    slow = gears(cfg[0], cfg[4])[1]
    omega = 2.0 ** -slow
    period = 2.0 * np.pi / omega
    whole = int(round(int(0.75 * len(stim) / period) * period))
    measured = tone_gain(exp, stim, omega, len(stim) - whole)
    expected = response(omega, omega)
    print(f"segment {k}: D = {1 << cfg[4]}, corner 2^-{slow} rad, gain {measured:.3f} dB, "
          f"transfer function {expected:.3f} dB")
    if abs(measured - expected) > 0.1 or abs(expected + 3.0) > 0.3:
        sys.exit(f"cond_front: segment {k} corner off")


def check_settle(k, cfg, exp):
    """Residual of the static offset at the end of the fast gear, then the slow time constant."""
    fast, slow, gear_len = gears(cfg[0], cfg[4])
    y = np.array(exp)[:, :2] / 16.0
    residual = np.abs(y[gear_len - 8:gear_len + 8].mean(axis=0)) / np.array([700.0, 500.0])
    step = (y[STEP_AT + (1 << slow)] - y[STEP_AT - 1])[0] / STEP
    print(f"segment {k}: offset left after the fast gear {residual[0]:.4f} {residual[1]:.4f}, "
          f"step left after 2^{slow} samples {step:.3f}")
    if residual.max() > 0.03 or not 0.33 < step < 0.41:
        sys.exit(f"cond_front: segment {k} settles wrongly")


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

        # the fixed-point model against the float loop
        gap = np.abs(np.array(exp)[:, :2] - tracker(stim, cfg[0], cfg[1], cfg[4])).max()
        if gap > 1.5:
            sys.exit(f"cond_front: segment {k} is {gap} LSB from the float tracker")
        if k == 0:
            # the tracker must have removed the offset by the end of the segment
            tail = np.array(exp[-1000:])
            if abs(tail[:, 0].mean()) > 16 * 3 or abs(tail[:, 1].mean()) > 16 * 3:
                sys.exit("cond_front: DC not removed in the model")
        if cfg[0] == 6 and cfg[4] > SLOW_DLOG2:
            check_corner(k, cfg, stim, exp)
        if cfg[0] == 5:
            check_settle(k, cfg, exp)
        bursts = sum(r[4] for r in exp)
        print(f"segment {k}: cfg {cfg}, {len(stim)} samples, {bursts} burst events, "
              f"{gap:.2f} LSB from the float tracker")


if __name__ == "__main__":
    main()
