#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.dont_write_bytecode = True  # keep the source tree clean of __pycache__
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import agc_model  # noqa: E402

SEED = 4242
TARGET = 512
ATTACK = 2
DECAY = 4
FE_MAX = 32767

# (rms of the complex input in FE LSB, samples, freeze code: 1 i_freeze, 2 agc_hold, 4 a freeze
# pulse in the gap before the sample)
STEPS = [
    (2000, 4000, 0),
    (200, 5000, 0),
    (8000, 3000, 0),
    (20000, 1500, 1),
    (2000, 3000, 0),
    (600, 1500, 2),
    (600, 3000, 0),
]


def noise(rng, n):
    """Complex Gaussian noise, low-passed to resemble a decimator output."""
    taps = np.sinc(0.6 * (np.arange(21) - 10)) * np.hamming(21)
    taps /= np.sqrt(np.sum(taps**2))
    w = rng.normal(size=n + 20) + 1j * rng.normal(size=n + 20)
    return np.convolve(w, taps, "valid") / np.sqrt(2)


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    rows = []
    spans = []
    for rms, n, freeze in STEPS:
        x = noise(rng, n) * rms
        i = np.clip(np.round(x.real), -FE_MAX - 1, FE_MAX).astype(int)
        q = np.clip(np.round(x.imag), -FE_MAX - 1, FE_MAX).astype(int)
        ovr = (rng.random(n) < 0.001).astype(int)
        spans.append((len(rows), len(rows) + n, rms, freeze))
        rows += list(zip(i.tolist(), q.tolist(), ovr.tolist(), [freeze] * n))
    # single freeze pulses between samples of the last step, one on a block's last sample
    last_first = spans[-1][0]
    for k in (last_first + 200, last_first + 1055, last_first + 1056, last_first + 31 - last_first % 32):
        rows[k] = rows[k][:3] + (4,)
    exp, final_gain = agc_model.agc(rows, TARGET, ATTACK, DECAY)

    with open(os.path.join(out, "stim.txt"), "w") as f:
        f.write(f"{TARGET} {ATTACK} {DECAY} {len(rows)} {final_gain}\n")
        for row in rows:
            f.write(" ".join(str(v) for v in row) + "\n")
    with open(os.path.join(out, "exp.txt"), "w") as f:
        for row in exp:
            f.write(" ".join(str(v) for v in row) + "\n")

    # step response of the model against the specification
    y = np.array([complex(r[0], r[1]) for r in exp])
    gains = np.array([r[3] for r in exp])
    with open(os.path.join(out, "steps.txt"), "w") as f:
        for first, last, rms, freeze in spans:
            seg = y[first:last]
            settled = np.sqrt(np.mean(np.abs(seg[-1000:]) ** 2))
            level = np.sqrt(np.convolve(np.abs(seg) ** 2, np.ones(64) / 64, "valid"))
            inside = np.abs(20 * np.log10(level / TARGET)) < 1.0
            settle = int(np.argmax(inside)) + 64 if inside.any() else -1
            f.write(f"rms_in {rms:6d} freeze {freeze} settled_rms {settled:7.1f} "
                    f"settle_samples {settle}\n")
            if freeze:
                if np.any(gains[first:last] != gains[first]):
                    sys.exit("agc model: gain moved while frozen")
            elif abs(settled / TARGET - 1) > 0.1:
                sys.exit(f"agc model: settled RMS {settled:.1f} misses target {TARGET}")


if __name__ == "__main__":
    main()
