#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True  # keep the source folder clean
sys.path.insert(0, str(Path(__file__).resolve().parent))
import est_model as M  # noqa: E402
import gen_tables  # noqa: E402

OUT_LAT = 308  # front output of dump j reaches the buffer in cycle 300 j + OUT_LAT
PHASE0 = 3  # first input sample in cycle 3 after the clear
THRESH = 1283  # 14.0 dB, UQ8.8


def edge_midpoint(n, sign):
    """Carrier offset whose squared line sits at the bin midpoint nearest 400 kHz."""
    bin_hz = M.F_OUT / n
    k = np.floor(400e3 / bin_hz - 0.5) + 0.5
    return sign * k * bin_hz / 2


# Each case: rate, dlog2, log2n, fd, signal, seed, collect cycle (-1 = never), start cycle, lead,
# and for an onset out of noise its cycle, Eb/N0 and AGC time constant
CASES = [
    dict(name="r4_edge_pos", rate=4e6, dlog2=4, log2n=11, fd=edge_midpoint(2048, 1), signal=True,
         seed=1, collect=150 + 300 * 6, start=150 + 300 * 300, lead=256),
    dict(name="r1_edge_neg", rate=1e6, dlog2=6, log2n=11, fd=edge_midpoint(2048, -1), signal=True,
         seed=2, collect=-1, start=150 + 300 * 3, lead=256),
    dict(name="r10_mid", rate=10e6, dlog2=3, log2n=10, fd=-73.1e3, signal=True,
         seed=3, collect=150 + 300 * 4, start=OUT_LAT + 300 * 53, lead=100),
    dict(name="noise_r4", rate=4e6, dlog2=4, log2n=10, fd=0.0, signal=False,
         seed=101, collect=150 + 300 * 4, start=150 + 300 * 20, lead=0, bins=(-4095, 4095)),
    dict(name="r4_edge_neg", rate=4e6, dlog2=4, log2n=11, fd=edge_midpoint(2048, -1), signal=True,
         seed=4, collect=-1, start=150 + 300 * 3, lead=0),
    dict(name="r1_edge_pos", rate=1e6, dlog2=6, log2n=11, fd=edge_midpoint(2048, 1), signal=True,
         seed=5, collect=150 + 300 * 4, start=150 + 300 * 2500, lead=2047),
    dict(name="noise_r1", rate=1e6, dlog2=6, log2n=11, fd=0.0, signal=False,
         seed=102, collect=-1, start=150 + 300 * 3, lead=0),
    dict(name="silence", rate=10e6, dlog2=3, log2n=10, fd=0.0, signal=False, zero=True,
         seed=7, collect=-1, start=150 + 300 * 3, lead=0),
    dict(name="narrow_range", rate=10e6, dlog2=3, log2n=10, fd=50.2e3, signal=True,
         seed=8, collect=-1, start=150 + 300 * 3, lead=0, bins=(80, 90)),
    dict(name="range_misses", rate=10e6, dlog2=3, log2n=10, fd=50.2e3, signal=True, miss=True,
         seed=9, collect=-1, start=150 + 300 * 3, lead=0, bins=(-300, -100)),
    dict(name="range_empty", rate=10e6, dlog2=3, log2n=10, fd=50.2e3, signal=True, miss=True,
         seed=10, collect=-1, start=150 + 300 * 3, lead=0, bins=(600, 700)),
    dict(name="r10_4096", rate=10e6, dlog2=3, log2n=12, fd=151.3e3, signal=True,
         seed=6, collect=-1, start=150 + 300 * 3, lead=0),
    # The line sits in bin 0, which only the replay of bins 0 and 1 after the negative half searches.
    dict(name="zero_offset", rate=10e6, dlog2=3, log2n=10, fd=0.0, signal=True,
         seed=11, collect=-1, start=150 + 300 * 3, lead=0),
    # A 30 dB onset 17 us before the start, with the AGC still clipping at the start and the lead
    # reaching 90 us back into noise. The clipped samples must be left out of the window.
    dict(name="r1_clipped_onset", rate=1e6, dlog2=6, log2n=10, fd=143.7e3, signal=True,
         seed=12, collect=150 + 300 * 4, start=150 + 300 * 420, lead=128,
         onset=150 + 300 * 400, ebn0=30.0, tau=14e-6),
]


def run_case(c):
    n = 1 << c["log2n"]
    d = 1 << c["dlog2"]
    j_start = -((OUT_LAT - c["start"]) // 300)  # first dump written at or after the start
    if c["collect"] < 0:
        lead = 0
    else:
        j_first = max(2, (c["collect"] - OUT_LAT + 299) // 300)
        lead = min(c["lead"], j_start - j_first, n - 1)
    j0 = j_start - lead
    n_clk = (j0 + n + 1) * 300 + 16
    n_smp = (n_clk - PHASE0) // d + 1
    if "onset" in c:
        onset = (c["onset"] - PHASE0) // d
        i_q, q_q, ovr = M.agc_onset(c["rate"], c["dlog2"], n_smp, onset, c["fd"], 3e3, c["ebn0"], c["tau"],
                                    c["seed"])
    else:
        i_q, q_q = M.agc_input(c["rate"], c["dlog2"], n_smp, c["fd"], 3e3, 5.0, c["seed"], c["signal"])
        ovr = np.zeros(n_smp, bool)
    if c.get("zero"):  # every metric ties, so the lowest position must win
        i_q = np.zeros_like(i_q)
        q_q = np.zeros_like(q_q)
    ic, qc, v = M.per_clock(i_q, q_q, c["dlog2"], PHASE0)
    ovr_clk = np.zeros(len(v), bool)
    ovr_clk[PHASE0::d] = ovr[: len(ovr_clk[PHASE0::d])]
    y_r, y_i = M.front(ic, qc, v, M.shift_word(c["rate"]), c["dlog2"], ovr_clk)
    assert len(y_r) >= j0 + n
    lo, hi = c.get("bins", M.bins_for(n))
    r = M.estimate(y_r[j0 : j0 + n], y_i[j0 : j0 + n], lo, hi, THRESH)
    if "onset" in c:
        # The case is only of use while the clipped samples would spoil the estimate.
        assert ovr[onset:].any() and r["valid"], c["name"]
        raw_r, raw_i = M.front(ic, qc, v, M.shift_word(c["rate"]), c["dlog2"])
        assert not M.estimate(raw_r[j0 : j0 + n], raw_i[j0 : j0 + n], lo, hi, THRESH)["valid"], c["name"]
    t_mid = (j0 + n / 2) * 300 / M.F_CLK
    f_true = c["fd"] + 3e3 * t_mid if c["signal"] else 0.0
    return i_q, q_q, ovr, r, f_true, lead, lo, hi


def fft_cases(out):
    rng = np.random.default_rng(7)
    lines = []
    for log2n in (10, 11, 12):
        n = 1 << log2n
        x_r = rng.integers(-11000, 11001, n)
        x_i = rng.integers(-11000, 11001, n)
        if log2n == 11:  # a strong tone on top, to exercise the top of the range
            t = np.arange(n)
            x_r = (x_r // 4 + np.round(8000 * np.cos(2 * np.pi * 300.3 * t / n))).astype(np.int64)
            x_i = (x_i // 4 + np.round(8000 * np.sin(2 * np.pi * 300.3 * t / n))).astype(np.int64)
        base = int(rng.integers(0, n))
        window_r = np.roll(x_r, -base)
        window_i = np.roll(x_i, -base)
        X_r, X_i = M.fft_fixed(window_r, window_i)
        with open(out / f"fft{log2n}_in.txt", "w") as f:
            for a, b in zip(x_r, x_i):
                f.write(f"{a} {b}\n")
        with open(out / f"fft{log2n}_out.txt", "w") as f:
            for k in range(n // 2):
                f.write(f"{X_r[k]} {X_i[k]} {X_r[k + n // 2]} {X_i[k + n // 2]}\n")
        lines.append(f"{log2n} {base}\n")
    (out / "fft_cases.txt").write_text("".join(lines))


def check_tables():
    """The RTL tables must be the ones the model uses."""
    root = Path(__file__).resolve().parents[3]
    for name, text in gen_tables.render().items():
        committed = (root / name).read_text()
        if committed != text:
            sys.exit(f"{name} differs from gen_tables.py output")


def main():
    check_tables()
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    fft_cases(out)
    lines = []
    for idx, c in enumerate(CASES):
        i_q, q_q, ovr, r, f_true, lead, lo, hi = run_case(c)
        with open(out / f"case{idx}_in.txt", "w") as f:
            for a, b, o in zip(i_q, q_q, ovr):
                f.write(f"{a & 0xFFF:03x} {b & 0xFFF:03x} {int(o)}\n")
        lines.append(
            f"{idx} {1 << c['dlog2']} {c['dlog2']} {c['log2n'] - 10} {M.shift_word(c['rate'])} "
            f"{c['collect']} {c['start']} {c['lead']} {lo} {hi} {THRESH} {PHASE0} {len(i_q)} "
            f"{r['freq']} {r['peak']} {r['mean']} {int(r['valid'])} {int(round(f_true))} "
            f"{int(c['signal'] and not c.get('miss'))}\n"
        )
        print(
            f"{c['name']}: lead {lead} f_true {f_true:.0f} est {M.freq_hz(r['freq']):.0f} "
            f"peak {r['peak']} mean {r['mean']} valid {r['valid']}"
        )
    (out / "cases.txt").write_text("".join(lines))


if __name__ == "__main__":
    main()
