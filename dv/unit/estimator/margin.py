#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True  # keep the source folder clean
sys.path.insert(0, str(Path(__file__).resolve().parent))
import est_model as M  # noqa: E402

SEEDS = 16
LOG2N = int(sys.argv[1]) if len(sys.argv) > 1 else 11
RATES = [(1e6, 6), (4e6, 4), (10e6, 3)]
VARIANTS = ["bins", "bins+eq", "half", "half+eq"]


def window(rate, dlog2, fd, seed, signal, shift):
    n = 1 << LOG2N
    n_smp = (n + 4) * 300 // (1 << dlog2) + 4
    i_q, q_q = M.agc_input(rate, dlog2, n_smp, fd, 3e3, 5.0, seed, signal)
    ic, qc, v = M.per_clock(i_q, q_q, dlog2)
    y_r, y_i = M.front(ic, qc, v, shift, dlog2)
    return M.fft_fixed(y_r[2 : 2 + n], y_i[2 : 2 + n])


def ratios(X_r, X_i, lo, hi):
    out = {}
    for name in VARIANTS:
        r = M.peak_search(X_r, X_i, lo, hi, 0, equalize=name.endswith("eq"))
        if name.startswith("bins"):
            n = len(X_r)
            k = np.arange(lo, hi + 1)
            g = M.DT[M.droop_index(k, LOG2N)] if name.endswith("eq") else 256
            m = (M.mag(X_r[k % n], X_i[k % n]) * g) >> 8
            out[name] = 20 * np.log10(m.max() * 16 / r["mean"])
        else:
            out[name] = 20 * np.log10(r["peak"] / r["mean"])
            out[name + "_err"] = M.freq_hz(r["freq"])
    return out


def two_line(rate, dlog2, fd, seed, signal, lo, hi):
    """Float check of combining both lines: two transforms, magnitudes added."""
    n = 1 << LOG2N
    k = np.arange(lo, hi + 1)
    total = 0
    for shift in (M.shift_word(rate), -M.shift_word(rate)):
        X_r, X_i = window(rate, dlog2, fd, seed, signal, shift)
        total = total + np.abs(X_r[k % n] + 1j * X_i[k % n])
    return 20 * np.log10(total.max() / total.mean())


def main():
    n = 1 << LOG2N
    lo, hi = M.bins_for(n)
    bin_hz = M.F_OUT / n
    fd_edge = (np.floor(400e3 / bin_hz - 0.5) + 0.5) * bin_hz / 2
    print(f"N = {n}, bins {lo}..{hi}, edge offset {fd_edge:.1f} Hz, {SEEDS} seeds")
    for rate, dlog2 in RATES:
        sig = []
        err = []
        two_sig = []
        two_noise = []
        for s in range(SEEDS):
            fd = fd_edge if s % 2 == 0 else -fd_edge
            r = ratios(*window(rate, dlog2, fd, s, True, M.shift_word(rate)), lo, hi)
            sig.append(r)
            t_mid = (2 + n / 2) * 300 / M.F_CLK
            err.append(r["half+eq_err"] - (fd + 3e3 * t_mid))
            if rate == 1e6:
                two_sig.append(two_line(rate, dlog2, fd, s, True, lo, hi))
        noise = [ratios(*window(rate, dlog2, 0, 1000 + s, False, M.shift_word(rate)), lo, hi)
                 for s in range(SEEDS)]
        if rate == 1e6:
            two_noise = [two_line(rate, dlog2, 0, 1000 + s, False, lo, hi) for s in range(SEEDS)]
        print(f"{rate / 1e6:g} Mbps, D = {1 << dlog2}")
        for v in VARIANTS:
            smin = min(x[v] for x in sig)
            nmax = max(x[v] for x in noise)
            print(f"  {v:8s} signal min {smin:6.2f} dB  noise max {nmax:6.2f} dB  margin {smin - nmax:5.2f} dB")
        print(f"  frequency error max {max(abs(e) for e in err):.1f} Hz")
        if two_sig:
            print(f"  two lines (float) signal min {min(two_sig):6.2f} dB  noise max {max(two_noise):6.2f} dB")
    print("offset sweep, 21 offsets from -200 kHz to +200 kHz, 3 kHz/s ramp, 2 seeds each")
    for rate, dlog2 in RATES:
        worst = 0.0
        weakest = 99.0
        for step, fd in enumerate(np.linspace(-200e3, 200e3, 21)):
            for s in range(2):
                X_r, X_i = window(rate, dlog2, fd, 500 + 2 * step + s, True, M.shift_word(rate))
                r = M.peak_search(X_r, X_i, lo, hi, 0)
                t_mid = (2 + n / 2) * 300 / M.F_CLK
                worst = max(worst, abs(M.freq_hz(r["freq"]) - (fd + 3e3 * t_mid)))
                weakest = min(weakest, 20 * np.log10(r["peak"] / r["mean"]))
        print(f"  {rate / 1e6:g} Mbps: error max {worst:.1f} Hz, peak-to-mean min {weakest:.2f} dB")


if __name__ == "__main__":
    main()
