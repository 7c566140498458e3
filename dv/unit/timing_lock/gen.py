#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

WINDOW = 4  # 2^4 bits of four samples per window
WINDOW_LEN = 4 << WINDOW
SEGMENT_LEN = 6 * WINDOW_LEN
MARGIN = 12.0  # distance of m from the thresholds, for a full window inside one segment
EDGE_MARGIN = 2.0  # the same for a window across a segment boundary, well above rounding in the RTL

# Each segment: amplitudes and phases of the lines at +1/(2T) and -1/(2T), thresholds, percentage of
# idle clocks, and an optional reset or clear at a sample offset within the segment.
NOMINAL = dict(on=192, off=128)
LOW = dict(on=16, off=8)
HYST = float(np.arccos(160 / 256))
SEGMENTS = [
    # Unequal lines at these phases make m sensitive to the rotation of the diagonal samples. A sign
    # error in one of those rotations moves m by about 87, across both thresholds.
    dict(up=3000, low=6000, up_phase=1.047, low_phase=1.047 + 1.309, gaps=0, **LOW),
    dict(up=3000, low=6000, up_phase=2.094, low_phase=2.094 + 1.833, gaps=0, **LOW),
    dict(up=3000, low=6000, up_phase=1.047, low_phase=1.047 + 1.309, gaps=40, **LOW),
    dict(up=3000, low=6000, up_phase=5.236, low_phase=5.236 + 1.833, gaps=40, **LOW),
    # nominal thresholds and hysteresis
    dict(up=6000, low=6000, up_phase=0.4, low_phase=0.4, gaps=0, **NOMINAL),
    dict(up=6000, low=6000, up_phase=0.4, low_phase=0.4 - HYST, gaps=30, **NOMINAL),
    dict(up=6000, low=6000, up_phase=2.0, low_phase=2.0 - np.pi / 2, gaps=0, **NOMINAL),
    dict(up=6000, low=6000, up_phase=2.0, low_phase=2.0 + HYST, gaps=30, **NOMINAL),
    dict(up=7000, low=5000, up_phase=-1.0, low_phase=-1.0 + np.pi, gaps=0, **NOMINAL),
    dict(up=5000, low=7000, up_phase=3.0, low_phase=3.0, gaps=50, **NOMINAL),
    # reset and clear in mid-traffic drop the lock, which must come back
    dict(up=6000, low=6000, up_phase=0.7, low_phase=0.7, gaps=0, event="reset", at=200, **NOMINAL),
    dict(up=6000, low=6000, up_phase=-2.5, low_phase=-2.5, gaps=20, event="clear", at=104, **NOMINAL),
    dict(up=6000, low=6000, up_phase=-2.5, low_phase=-2.5 - HYST, gaps=0, **NOMINAL),
]


def samples(seg, start):
    n = np.arange(start, start + SEGMENT_LEN)
    r = seg["up"] * np.exp(1j * (np.pi * n / 4 + seg["up_phase"]))
    r += seg["low"] * np.exp(1j * (-np.pi * n / 4 + seg["low_phase"]))
    return np.round(r.real).astype(int), np.round(r.imag).astype(int)


def metric(re, im, first, stop):
    """m = 256 Re{U conj(L)} / ((|U|^2 + |L|^2) / 2) over samples first to stop - 1."""
    n = np.arange(first, stop)
    r = re[first:stop] + 1j * im[first:stop]
    u = np.sum(r * np.exp(-1j * np.pi * n / 4))
    l = np.sum(r * np.exp(1j * np.pi * n / 4))
    power = (abs(u) ** 2 + abs(l) ** 2) / 2
    return 256 * (u * np.conj(l)).real / power if power > 0 else 0.0


def expected_states(re, im, restarts, ends, cfg_of, pure):
    """Lock state at every segment end, for every placement of the first window after a restart.

    The window boundary after a restart is not fixed by the detector's definition, so every strobe
    position is tried and all of them must agree.
    """
    results = []
    for offset in range(4, WINDOW_LEN + 1, 4):
        lock = 0
        states = []
        boundaries = []
        for start in restarts:
            boundaries.append((start, None))
            b = start + offset
            nxt = [s for s in restarts if s > start]
            limit = nxt[0] if nxt else len(re)
            while b < limit:
                boundaries.append((b, b - (offset if b == start + offset else WINDOW_LEN)))
                b += WINDOW_LEN
        boundaries.sort()
        k = 0
        for end in ends:
            while k < len(boundaries) and boundaries[k][0] < end:
                at, first = boundaries[k]
                if first is None:
                    lock = 0
                else:
                    m = metric(re, im, first, at)
                    on, off = cfg_of(at)
                    seg = (at - 1) // SEGMENT_LEN
                    inside = first // SEGMENT_LEN == seg and at - first == WINDOW_LEN
                    used = off if lock else on
                    if inside and min(abs(m - on), abs(m - off)) < MARGIN:
                        sys.exit(f"window ending at {at}: m = {m:.1f} too close to a threshold")
                    # A window across a boundary only matters where the segment holds the state.
                    if off <= pure[seg] < on and abs(m - used) < EDGE_MARGIN:
                        sys.exit(f"window ending at {at}: m = {m:.1f} too close to a threshold")
                    lock = int(m >= off) if lock else int(m >= on)
                k += 1
            states.append(lock)
        results.append(states)
    if any(r != results[0] for r in results):
        variants = sorted(set(map(tuple, results)))
        sys.exit(f"segment end states depend on the window placement: {variants}")
    return results[0]


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    re = []
    im = []
    restarts = [0]
    ends = []
    for k, seg in enumerate(SEGMENTS):
        start = k * SEGMENT_LEN
        r, i = samples(seg, start)
        re.extend(r)
        im.extend(i)
        if seg.get("event"):
            restarts.append(start + seg["at"])
        ends.append(start + SEGMENT_LEN)
    re = np.array(re)
    im = np.array(im)
    assert max(np.abs(re).max(), np.abs(im).max()) < 32768

    def cfg_of(index):
        seg = SEGMENTS[min(index, len(re) - 1) // SEGMENT_LEN]
        return seg["on"], seg["off"]

    # m of each segment on its own, over its last full window
    pure = [metric(re, im, end - WINDOW_LEN, end) for end in ends]
    states = expected_states(re, im, restarts, ends, cfg_of, pure)
    with open(out / "samples.txt", "w") as f:
        for a, b in zip(re, im):
            f.write(f"{a} {b}\n")
    codes = {None: 0, "reset": 1, "clear": 2}
    with open(out / "segments.txt", "w") as f:
        for seg, lock in zip(SEGMENTS, states):
            f.write(f"{SEGMENT_LEN} {seg['on']} {seg['off']} {WINDOW} {seg['gaps']} "
                    f"{codes[seg.get('event')]} {seg.get('at', 0)} {lock}\n")
    print("segment end states:", " ".join(str(s) for s in states))


if __name__ == "__main__":
    main()
