#!/usr/bin/env python3
"""Expected rewind step-back and delivery restart phases for tb_nco from integer models."""
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen_sincos_table  # noqa: E402

OUT = Path(sys.argv[1])
OUT.mkdir(parents=True, exist_ok=True)

# The committed sine table must be the generator's output
TABLE = Path(__file__).resolve().parents[3] / "rtl" / "bgm_sincos_table.sv"
if TABLE.read_text() != gen_sincos_table.render():
    sys.exit(f"{TABLE.name} differs from gen_sincos_table.py output")

LEAD = 50  # samples sent between the loads and the settle pass

CASES = [
    # est_freq, nco_scale, ramp word (RAMP register), settle samples
    (123456789, 2237, 5000, 300),
    (-987654321, 9000, -70000, 1000),
    (2000000000, 65535, 123456, 4000),
]


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


with open(OUT / "nco_rewind.txt", "w") as fh:
    for est, scale, ramp, n in CASES:
        ramp_ext = wrap(ramp << 8, 40)
        freq = wrap(est * scale, 56)
        for _ in range(LEAD):
            freq = wrap(freq + (ramp_ext >> 8), 56)
        exact = 0
        f = freq
        # The increments between the first settle sample and the first delivery sample are
        # the words in effect after each settle sample.
        for _ in range(n):
            f = wrap(f + (ramp_ext >> 8), 56)
            exact += f >> 24
        closed = (n * freq + n * (n + 1) // 2 * (ramp_ext >> 8)) >> 24
        fh.write(f"{est} {scale} {ramp} {n} {exact % 2**32} {closed % 2**32}\n")

# DELIVERY RESTART AT THE LINK EXTREMES
# A settle pass of about 0.1 ms and a delivery pass at 200 kHz and 3 kHz/s, for every Farrow
# head start k from 0 to 7 (4 to 7 after a move by a bit). The restart phase is the settle start phase, plus the phase corrections of the
# settle pass, plus the words that settle samples 1 to k received. The corrections are summed
# over every settle sample after the first, except that a pass longer than P >= SPLIT_MIN
# corrections, P the largest such power of two, counts 2 * sum(1..P/2) - sum(1..P) instead.
SETTLE_SECONDS = 1e-4
OFFSET_HZ = 200e3
RAMP_HZ_S = 3e3
PLAIN = 60
AFTER = 40
SPLIT_MIN = 4096
HEAD_STARTS = 8


def restart_cases():
    rng = np.random.default_rng(7)
    links = [(1e6, OFFSET_HZ, RAMP_HZ_S), (4e6, -OFFSET_HZ, -RAMP_HZ_S),
             (10e6, OFFSET_HZ, -RAMP_HZ_S), (28.925e6, -OFFSET_HZ, RAMP_HZ_S)]
    for rate, offset, ramp_hz in links:
        scale = round(2**24 * 150e3 / rate)
        est = round(offset * 2**32 / 600e3)
        ramp = round(ramp_hz / (4 * rate) ** 2 * 2**56)
        for lead in range(HEAD_STARTS):
            settle = 4 * round(SETTLE_SECONDS * 4 * rate / 4) + lead % 4
            yield rate, offset, est, scale, ramp, lead, settle, rng


def corrections(rng, count, integrate):
    phase = rng.integers(-(2**20), 2**20, count)
    dfreq = rng.integers(-(2**16), 2**16, count) if integrate else np.zeros(count, dtype=np.int64)
    dramp = rng.integers(-(2**6), 2**6, count) if integrate else np.zeros(count, dtype=np.int64)
    return phase, dfreq, dramp


with open(OUT / "nco_restart.txt", "w") as fh:
    for rate, offset, est, scale, ramp, lead, settle, rng in restart_cases():
        fh.write(f"C {est} {scale} {ramp} {lead} {settle}\n")
        freq = wrap(est * scale, 56)
        ramp_ext = wrap(ramp << 8, 40)
        phase = 0
        start = 0
        settle_sum = 0
        sums = []
        words = []
        stream = [(0, 0, corrections(rng, PLAIN, True))]
        stream.append((1, 1, corrections(rng, settle, False)))
        stream.append((0, 1, corrections(rng, AFTER, True)))
        for settle_flag, rewind_flag, (cp, cf, cr) in stream:
            for m in range(len(cp)):
                rewind = rewind_flag and m == 0
                word = (freq >> 24) % 2**32
                if rewind and not settle_flag:
                    head = sum(words[:lead])
                    total = settle_sum
                    split = 1 << (len(sums) - 1).bit_length() - 1 if len(sums) > 1 else 0
                    if split >= SPLIT_MIN:
                        total = 2 * sums[split // 2 - 1] - sums[split - 1]
                    now = (start + total + head + int(cp[m])) % 2**32
                    angle = 360 * wrap(head, 32) / 2**32
                    print(f"{rate / 1e6:4.0f} Mbps, {offset / 1e3:+.0f} kHz, settle {settle}, "
                          f"head start {lead}: {angle:+6.1f} deg")
                else:
                    now = (phase + word + int(cp[m])) % 2**32
                if settle_flag and rewind:
                    start = now
                elif settle_flag:
                    settle_sum += int(cp[m])
                    sums.append(settle_sum)
                    words.append(word)
                fh.write(f"S {settle_flag} {int(rewind)} {int(cp[m])} {int(cf[m])} {int(cr[m])} {now}\n")
                phase = now
                freq = wrap(freq + (ramp_ext >> 8) + int(cf[m]), 56)
                ramp_ext = wrap(ramp_ext + int(cr[m]), 40)
        fh.write("E\n")
