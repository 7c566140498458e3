#!/usr/bin/env python3
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.dont_write_bytecode = True  # keep the source tree clean of __pycache__
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "agc"))
import agc_model  # noqa: E402
import presence_model  # noqa: E402

SEED = 9090
EBN0_DB = 5.0
NOISE_RMS = 3000  # FE LSB at the AGC input
FE_MAX = 32767

AGC = dict(target=512, attack=2, decay=4)
PRES = dict(pres_window=10, pres_floor=4, thresh=22, hyst=3)

LEAD = 12000  # noise before the onset: eight warm-up windows plus margin
SIGNAL_LEN = 9000
TAIL = 6000
NOISE_LEN = 45000  # 2 ms at 22.5 MS/s after the lead
SIGNAL_SPS = (4.0, 4.5, 5.625, 8.0)
SIGNAL_SEEDS = 3
NOISE_SEEDS = 16


def make_run(rng, sps, with_signal):
    total = LEAD + (SIGNAL_LEN + TAIL if with_signal else NOISE_LEN)
    noise = presence_model.band_noise(rng, total) * np.sqrt(sps / 10 ** (EBN0_DB / 10))
    x = noise.copy()
    onset = 0
    if with_signal:
        onset = LEAD + int(rng.integers(0, 1024))
        nbits = int(SIGNAL_LEN / sps) + 8
        x[onset:onset + SIGNAL_LEN] += presence_model.gmsk(rng, nbits, sps)[:SIGNAL_LEN]
    x *= NOISE_RMS / np.sqrt(np.mean(np.abs(noise) ** 2))
    i = np.clip(np.round(x.real), -FE_MAX - 1, FE_MAX).astype(int)
    q = np.clip(np.round(x.imag), -FE_MAX - 1, FE_MAX).astype(int)
    return onset, list(zip(i.tolist(), q.tolist()))


def make_ramp(rng):
    """Noise whose power grows by 4 % a window after the lead, for a run with the AGC held."""
    total = LEAD + 30000
    x = presence_model.band_noise(rng, total) * 300
    growth = np.ones(total)
    growth[LEAD:] = 1.04 ** (np.arange(total - LEAD) / 2048)
    x *= growth
    i = np.clip(np.round(x.real), -FE_MAX - 1, FE_MAX).astype(int)
    q = np.clip(np.round(x.imag), -FE_MAX - 1, FE_MAX).astype(int)
    return list(zip(i.tolist(), q.tolist()))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    latency = presence_model.latency(PRES["pres_window"])
    runs = [(sps, True) for sps in SIGNAL_SPS for _ in range(SIGNAL_SEEDS)]
    runs += [(5.625, False)] * NOISE_SEEDS
    runs.append((0.0, None))
    summary = []
    noise_ratios = []
    for k, (sps, with_signal) in enumerate(runs):
        hold = with_signal is None
        if hold:
            onset, smp = 0, make_ramp(rng)
        else:
            onset, smp = make_run(rng, sps, with_signal)
        stim = np.zeros((len(smp), 4), dtype=np.int64)
        stim[:, :2] = smp
        stim[:, 3] = int(hold)
        agc_out, _ = agc_model.agc(stim, **AGC)
        ratios = []
        changes = presence_model.presence(agc_out[:, :2], **PRES, ratios=ratios)
        with open(os.path.join(out, f"run_{k}.txt"), "w") as f:
            kind = 2 if hold else int(with_signal)
            f.write(f"{kind} {onset} {len(smp)} {len(changes)}\n")
            for n, state in changes:
                f.write(f"{n} {int(state)}\n")
            f.write("\n".join(f"{i} {q}" for i, q in smp) + "\n")

        # the model itself must meet the stated latency and false-alarm figures
        if hold:
            if not changes:
                sys.exit("presence model: the floor outran a 4 % per window ramp")
            summary.append(f"run {k:2d} AGC held, noise ramp, changes {changes}")
        elif with_signal:
            rise = [n for n, s in changes if s]
            full = min(r for n, r in ratios if onset + 1024 <= n < onset + SIGNAL_LEN)
            if not rise or rise[0] < onset or rise[0] + 1 - onset > latency:
                sys.exit(f"presence model: run {k} sps {sps} missed, changes {changes}")
            summary.append(f"run {k:2d} sps {sps:5.3f} onset {onset} delay {rise[0] + 1 - onset} "
                           f"lowest full-window ratio {full:.3f}")
        else:
            if changes:
                sys.exit(f"presence model: false alarm in noise run {k}: {changes}")
            noise_ratios += [r for _, r in ratios]
            summary.append(f"run {k:2d} noise only, {len(ratios)} decisions, no alarm, "
                           f"highest ratio {max(r for _, r in ratios):.3f}")

    with open(os.path.join(out, "runs.txt"), "w") as f:
        f.write(f"{len(runs)} {AGC['target']} {AGC['attack']} {AGC['decay']} "
                f"{PRES['pres_window']} {PRES['pres_floor']} {PRES['thresh']} {PRES['hyst']} "
                f"{latency}\n")
    spread = np.std(noise_ratios)
    summary.append(f"noise-only ratio mean {np.mean(noise_ratios):.3f} std {spread:.4f}, "
                   f"threshold {PRES['thresh'] / 16:.4f} is "
                   f"{(PRES['thresh'] / 16 - np.mean(noise_ratios)) / spread:.1f} std above the mean")
    with open(os.path.join(out, "summary.txt"), "w") as f:
        f.write("\n".join(summary) + "\n")


if __name__ == "__main__":
    main()
