#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.dont_write_bytecode = True  # keep the source tree clean of __pycache__
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import decim_coef  # noqa: E402
import decim_model  # noqa: E402

SEED = 20261220
FULL = 32767


def stimulus(rng, dlog2):
    d = 1 << dlog2
    n = max(1500, 200 * d)
    i = np.zeros(n, np.int64)
    q = np.zeros(n, np.int64)
    ovr = np.zeros(n, np.int64)

    # impulse on I, negative impulse on Q, placed after the chain has filled
    i[10 * d + 3] = 20000
    q[10 * d + 4] = -12000
    start = 60 * d + 20

    # tones and noise
    t = np.arange(n - start)
    fs_out = 360.0 / d
    tone = 9000 * np.cos(2 * np.pi * 0.07 * fs_out / 360.0 * t)
    tone += 6000 * np.cos(2 * np.pi * 0.7 * fs_out / 360.0 * t + 1.0)
    i[start:] = np.round(tone + rng.normal(0, 3000, t.size))
    q[start:] = np.round(6000 * np.sin(2 * np.pi * 0.05 * fs_out / 360.0 * t)
                         + rng.normal(0, 3000, t.size))

    # full-scale stretch to exercise saturation
    burst = slice(n - 30 * d - 40, n - 10 * d)
    i[burst] = rng.choice([-FULL - 1, FULL], size=burst.stop - burst.start)
    q[burst] = rng.choice([-FULL - 1, FULL], size=burst.stop - burst.start)
    i = np.clip(i, -FULL - 1, FULL)
    q = np.clip(q, -FULL - 1, FULL)
    ovr[start:] = rng.random(n - start) < 0.002
    return list(zip(i.tolist(), q.tolist(), ovr.tolist()))


def write(path, rows, head):
    with open(path, "w") as f:
        f.write(" ".join(str(v) for v in head) + "\n")
        for row in rows:
            f.write(" ".join(str(int(v)) for v in row) + "\n")


def check_response():
    """Passband ripple and alias rejection of the quantized chain at each D."""
    report = []
    for dlog2 in range(1, 7):
        fs_out = 360.0 / 2**dlog2
        fp = decim_coef.pass_edge(dlog2)
        mag = decim_model.chain_response(dlog2, np.linspace(0, fp, 400))
        ripple = 20 * np.log10(mag.max() / mag.min())
        worst = -999.0
        k = 1
        while k * fs_out - fp < 180.0:
            band = np.linspace(k * fs_out - fp, min(k * fs_out + fp, 180.0), 400)
            worst = max(worst, 20 * np.log10(decim_model.chain_response(dlog2, band).max()))
            k += 1
        report.append((dlog2, fp, ripple, worst))
        if ripple > 0.01 or worst > -75.0:
            sys.exit(f"decim D=2^{dlog2}: ripple {ripple:.4f} dB, alias {worst:.1f} dB")
    return report


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    for dlog2 in range(7):
        stim = stimulus(rng, dlog2)
        exp = decim_model.decimate(stim, dlog2)
        write(os.path.join(out, f"stim_{dlog2}.txt"), stim, (dlog2, len(stim)))
        write(os.path.join(out, f"exp_{dlog2}.txt"), exp, (dlog2, len(exp)))
    with open(os.path.join(out, "response.txt"), "w") as f:
        for dlog2, fp, ripple, worst in check_response():
            f.write(f"D={2**dlog2:2d} edge {fp:7.3f} MHz ripple {ripple:.4f} dB "
                    f"alias {worst:.1f} dB\n")


if __name__ == "__main__":
    main()
