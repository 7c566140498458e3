#!/usr/bin/env python3
import concurrent.futures
import json
import os
import re
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
MODEL = os.path.join(ROOT, "dv", "model")
sys.path.insert(0, MODEL)

import gmsk  # noqa: E402
import receiver  # noqa: E402
import targets  # noqa: E402

# RUN SET
# Bits from the onset to the first complete frame's leading marker
OFFSETS = (0, 40, 120, 250, 300, 450)
FRAME_LENGTHS = (512, 2048)

# Onset just past the presence warm-up of each rate (8 windows of 1,024 decimated samples)
RATES = {1e6: 1520, 2e6: 760, 4e6: 430}

# The onset moves through one presence window (1,024 decimated samples, 182 bits at these rates) in
# seven steps, so that the noise replayed ahead of it covers its whole range
ONSET_STEP_BITS = 26

# Acquisition budget after the onset, in us, before the run needs its frames
ACQ_US = 3200
TAIL_US = 150
SEED_BASE = 6100

# Three frames after the first complete one, plus the trailing marker and FLAG_LAG of the last
FRAME_TAIL_BITS = 32 + 256 + 64

# The mark lies two presence windows and the 16-sample allowance before the presence decision
MARK_BACKDATE = 2 * 1024 + 16


def variants():
    """The sweep, then a second noise seed near the search margin. N = 1,024 runs only at 4 Mbps,
    because below that rate the estimator has no margin at that size."""
    rng = np.random.default_rng(6061)
    out = []
    for r, rate in enumerate(RATES):
        for j, offset in enumerate(OFFSETS):
            for f, frame_len in enumerate(FRAME_LENGTHS):
                ebn0 = 5.0 if (r + j + f) % 2 else 30.0
                points = 1024 if rate == 4e6 and (j + f) % 2 == 0 else 2048
                out.append((rate, offset, frame_len, ebn0, points))
        for offset in (120, 250, 300):
            out.append((rate, offset, 512, 30.0, 2048))
        out.append((rate, 40, 512, 5.0, 2048))
    runs = []
    for k, (rate, offset, frame_len, ebn0, points) in enumerate(out):
        freq = 200e3 if k % 8 == 0 else -200e3 if k % 8 == 4 else float(rng.uniform(-200e3, 200e3))
        ramp = -3e3 if k % 8 == 0 else 3e3 if k % 8 == 4 else float(rng.uniform(-3e3, 3e3))
        phase = float(rng.uniform(0, 360))
        timing = float(rng.uniform(0, 1))
        onset = round(RATES[rate] + ONSET_STEP_BITS * (k % 7) / rate * 1e6, 2)
        need_us = (offset + 3 * frame_len + FRAME_TAIL_BITS) / rate * 1e6
        name = "r%dm_o%03d_f%d_%ddb_n%d_%02d" % (rate / 1e6, offset, frame_len, ebn0, points, k)
        runs.append((name, {
            "seed": SEED_BASE + k, "rate_bps": rate,
            "duration_us": round(onset + max(ACQ_US, need_us) + TAIL_US),
            "onset_us": onset, "ebn0_db": ebn0, "phase_deg": phase, "timing_offset": timing,
            "frame_len": frame_len, "start_bit": (frame_len - offset) % frame_len, "est_points": points,
            "freq_hz": freq, "ramp_hz_s": ramp, "bench": {"poll_us": 1},
            "expect": {"exact_bits": int(ebn0 >= 30), "first_frame_after_onset": True,
                       "min_good_frames": 2 if ebn0 >= 30 else 1}}))
    return runs


def edge_variants():
    """4 Mbps at 5 dB with 1,024-bit frames and the first marker up to 120 bits after the onset,
    four noise seeds per offset with two of them at the Doppler edges, and seed 1 of the reference
    acquisition set, which lost frame 1 without a report."""
    rng = np.random.default_rng(77)
    runs = [("acq_seed01", dict(targets.acq_cases(0))["seed01"])]
    k = 0
    for offset in (0, 40, 99, 120):
        for s in range(4):
            freq = [198e3, -198e3, float(rng.uniform(-200e3, 200e3)), float(rng.uniform(-200e3, 200e3))][s]
            ramp = float(rng.uniform(-3e3, 3e3))
            onset = round(RATES[4e6] + ONSET_STEP_BITS * (k % 7) / 4e6 * 1e6, 2)
            runs.append(("edge4m_o%03d_s%d" % (offset, s), {
                "seed": 7100 + k, "rate_bps": 4e6, "duration_us": 3600, "onset_us": onset, "ebn0_db": 5.0,
                "phase_deg": float(rng.uniform(0, 360)), "timing_offset": float(rng.uniform(0, 1)),
                "frame_len": 1024, "start_bit": (1024 - offset) % 1024, "est_points": 2048,
                "freq_hz": freq, "ramp_hz_s": ramp, "bench": {"poll_us": 1},
                "expect": {"exact_bits": 0, "first_frame_after_onset": True, "min_good_frames": 1}}))
            k += 1
    return runs


SETS = {"sweep": variants, "edge": edge_variants}


def render(sub, case):
    os.makedirs(sub, exist_ok=True)
    with open(os.path.join(sub, "case.json"), "w") as out:
        json.dump(case, out, indent=1)
    subprocess.run([sys.executable, os.path.join(MODEL, "case.py"), os.path.join(sub, "case.json"), sub],
                   check=True, stdout=subprocess.DEVNULL)


def write(folder, runs, jobs):
    os.makedirs(folder, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        done = [pool.submit(render, os.path.join(folder, name), case) for name, case in runs]
        for future in done:
            future.result()


# LOG READING
STATUS_LINE = re.compile(r"^\[(\d+)\] STATUS (\w+) presence (\d) carrier (\d) timing (\d) frame (\d)", re.M)
FIRST_LINE = re.compile(r"^\[\d+\] first delivered frame (-?\d+), status ([0-9a-f]+)", re.M)
LOST_LINE = re.compile(r"^ERROR: \[\d+\] frame (\d+) lost with no reset or close, no SKIP or GAP on frame (\d+)", re.M)
SKIP_LINE = re.compile(r"^\[\d+\] frame (\d+) carries SKIP, (\d+) complete frames missing", re.M)
GAP_BIT = 1 << 4


def state_times(text, onset):
    """Microseconds from the onset to the first poll in each state, and to frame lock."""
    seen = {}
    for at, state, _, _, _, frame in STATUS_LINE.findall(text):
        at = int(at)
        seen.setdefault(state, (at - onset) / gmsk.F_CLK * 1e6)
        if frame == "1":
            seen.setdefault("FRAME_LOCK", (at - onset) / gmsk.F_CLK * 1e6)
    return seen


def expected_first(folder, onset, rate):
    """First frame that starts after the onset, and the bits from the onset to its marker."""
    with open(os.path.join(folder, "frames.txt")) as f:
        rows = [[int(x) for x in line.split()] for line in f]
    first = next(r for r in rows if r[1] >= onset)
    return first[0], int((first[1] - onset) * rate / gmsk.F_CLK)


def classify(folder):
    ended, passed, note = targets.run_ended(folder)
    log = os.path.join(folder, "run.log")
    text = open(log).read() if os.path.exists(log) else ""
    errors = re.findall(r"^ERROR: (.*)$", text, re.M)
    lost = LOST_LINE.findall(text)
    first = FIRST_LINE.search(text)
    if not ended:
        kind = "hang or crash"
    elif passed:
        kind = "pass"
    elif lost:
        kind = "silent loss"
    elif any(e.startswith("first delivered frame") for e in errors):
        kind = "first frame"
    else:
        kind = "other"
    return {"kind": kind, "note": note, "errors": errors, "lost": lost,
            "skips": SKIP_LINE.findall(text),
            "first": int(first.group(1)) if first else None,
            "first_status": int(first.group(2), 16) if first else None, "text": text}


def judge(folder, runs):
    rows = []
    failed = 0
    for name, case in runs:
        sub = os.path.join(folder, name)
        rate = case["rate_bps"]
        onset = int(round(case["onset_us"] * 1e-6 * gmsk.F_CLK))
        res = classify(sub)
        times = state_times(res["text"], onset)
        clock = lambda s: "%.0f" % times["ST_" + s] if "ST_" + s in times else "-"

        # Noise replayed ahead of the onset, from the first poll in ESTIMATE (the presence decision)
        noise = "-"
        if "ST_ESTIMATE" in times:
            mark_us = MARK_BACKDATE * receiver.decimation(rate) / gmsk.F_CLK * 1e6
            noise = "%.0f" % ((mark_us - times["ST_ESTIMATE"]) * rate * 1e-6)

        lost = ",".join(k for k, _ in res["lost"]) or "-"
        reported = ",".join("%s(%s)" % s for s in res["skips"]) or "-"
        if res["first_status"] is not None and res["first_status"] & GAP_BIT:
            reported += " GAP"
        other = ""
        if res["kind"] == "hang or crash":
            other = res["note"]
        elif res["kind"] != "pass" and res["errors"]:
            other = next((e for e in res["errors"] if "lost with no reset" not in e), "")[:100]
        failed += res["kind"] != "pass"
        want, offset = expected_first(sub, onset, rate)
        rows.append((name, offset, noise, want, "-" if res["first"] is None else res["first"],
                     "-" if res["first_status"] is None else "%04x" % res["first_status"], lost, reported,
                     clock("ESTIMATE"), clock("PULLIN"), clock("VERIFY"), clock("TRACK"),
                     "%.0f" % times["FRAME_LOCK"] if "FRAME_LOCK" in times else "-", res["kind"], other))

    head = ("run", "offset", "noise", "want", "first", "user", "lost", "SKIP/GAP", "EST", "PULL", "VER", "TRACK",
            "FLOCK", "verdict", "other error")
    widths = [max(len(str(row[i])) for row in rows + [head]) for i in range(len(head) - 1)]
    lines = ["  ".join(str(v).ljust(w) for v, w in zip(row[:-1], widths)) + "  " + row[-1] for row in [head] + rows]
    summary = ["%d of %d runs passed" % (len(rows) - failed, len(rows))]
    for kind in ("silent loss", "first frame", "other", "hang or crash"):
        count = sum(1 for row in rows if row[13] == kind)
        if count:
            summary.append("%d %s" % (count, kind))
    text = "\n".join(lines + ["", ", ".join(summary)]) + "\n"
    with open(os.path.join(folder, "table.txt"), "w") as out:
        out.write(text)
    print(text, end="")
    return failed == 0


if __name__ == "__main__":
    action, folder, runs = sys.argv[1], sys.argv[2], SETS[sys.argv[3]]()
    if action == "write":
        write(folder, runs, int(sys.argv[4]) if len(sys.argv) > 4 else 1)
    else:
        sys.exit(0 if judge(folder, runs) else 1)
