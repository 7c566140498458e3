#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import gmsk  # noqa: E402

WINDOW = 4  # 2^4 bits of four samples per window
WINDOW_LEN = 4 << WINDOW
SEGMENT_LEN = 6 * WINDOW_LEN
MARGIN = 12.0  # distance of m from the thresholds, for a full window inside one segment
EDGE_MARGIN = 2.0  # the same for a window across a segment boundary, well above rounding in the RTL
STRENGTH_ON = 6.0  # line power over the energy of r that sets lock in the RTL
STRENGTH_HOLD = 3.0  # two windows in a row below this drop the lock
STRENGTH_LOW = 2.7  # a burst takes one window below this
STRENGTH_MARGIN = 0.1  # relative distance of the strength from its levels
C0_TAPS = np.array([0, 5, 49, 265, 978, 2639, 5476, 9155, 12807, 15438, 16384, 15438, 12807, 9155, 5476, 2639,
                    978, 265, 49, 5, 0]) / 2.0**15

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
    # A burst of energy off the lines, as in a dropout, takes the strength below the low level for a
    # window while the lines keep their phase. The lock must not fall anywhere in the segment.
    dict(up=3000, low=3000, up_phase=0.3, low_phase=0.3, gaps=0, **NOMINAL),
    dict(up=3000, low=3000, up_phase=0.3, low_phase=0.3, burst=(128, 40, 32000), gaps=20, keep=1,
         **NOMINAL),
    # Noise alone through the C0 taps and squared, as the detector sees it before a signal. Several
    # of its windows pass the phase test, so only the strength test keeps the lock clear. The lock
    # held from the segment before must drop.
    dict(noise=4000, gaps=10, never=1, **NOMINAL),
    dict(noise=4000, gaps=0, never=1, **NOMINAL),
    dict(noise=2500, gaps=20, never=1, **NOMINAL),
    dict(noise=5000, gaps=0, never=1, **NOMINAL),
    # lines over the same noise lock again
    dict(up=6000, low=6000, up_phase=0.2, low_phase=0.2, noise=900, gaps=0, **NOMINAL),
    # Energy off the lines in every window, while the lines keep their phase, drops the lock by the
    # hold strength. A detector that holds on the phase test alone keeps it.
    dict(up=3000, low=3000, up_phase=0.2, low_phase=0.2, burst=(0, SEGMENT_LEN, 20000), gaps=10,
         **NOMINAL),
    # Exact zeros and a constant input, each after a lock, must drop it and never set it. A window
    # of zeros passes the phase test, so only the strength keeps it out.
    dict(up=6000, low=6000, up_phase=0.9, low_phase=0.9, gaps=0, **NOMINAL),
    dict(gaps=10, never=1, **NOMINAL),
    dict(up=6000, low=6000, up_phase=-0.6, low_phase=-0.6, gaps=0, **NOMINAL),
    dict(constant=3000 - 2000j, gaps=20, never=1, **NOMINAL),
    # noise straight after a clear that drops a lock
    dict(up=6000, low=6000, up_phase=1.5, low_phase=1.5, gaps=0, **NOMINAL),
    dict(noise=4000, gaps=0, event="clear", at=4, never=1, **NOMINAL),
]
NOISE_SEED = 11


class Ambiguous(Exception):
    """A window lies too close to a threshold for the RTL and the model to agree."""


def squared_noise(rng, sigma, count):
    """r = y^2 / 2^15 of complex white noise y of rms sigma per part after the C0 taps."""
    x = rng.normal(scale=sigma, size=count + 40) + 1j * rng.normal(scale=sigma, size=count + 40)
    y = np.convolve(x, C0_TAPS, mode="valid")[:count]
    return y * y / 2**15


def samples(seg, start, rng):
    n = np.arange(start, start + SEGMENT_LEN)
    r = np.zeros(SEGMENT_LEN, dtype=complex)
    if "up" in seg:
        r += seg["up"] * np.exp(1j * (np.pi * n / 4 + seg["up_phase"]))
        r += seg["low"] * np.exp(1j * (-np.pi * n / 4 + seg["low_phase"]))
    if "constant" in seg:
        r += seg["constant"]
    if "noise" in seg:
        r += squared_noise(rng, seg["noise"], SEGMENT_LEN)
    if "burst" in seg:
        at, length, level = seg["burst"]
        r[at:at + length] += level * (-1.0) ** n[at:at + length]
    re = np.clip(np.round(r.real), -32768, 32767).astype(int)
    im = np.clip(np.round(r.imag), -32768, 32767).astype(int)
    return re, im, np.minimum(np.round(np.abs(r)), 65535).astype(int)


def metric(re, im, mag, first, stop):
    """Phase m = 256 Re{U conj(L)} / ((|U|^2 + |L|^2) / 2) and strength N (|U|^2 + |L|^2) / 2 / (sum abs r)^2."""
    n = np.arange(first, stop)
    r = re[first:stop] + 1j * im[first:stop]
    u = np.sum(r * np.exp(-1j * np.pi * n / 4))
    l = np.sum(r * np.exp(1j * np.pi * n / 4))
    power = (abs(u) ** 2 + abs(l) ** 2) / 2
    energy = float(np.sum(mag[first:stop]))
    # A window without lines passes the phase test in the RTL, whose test is 256 Re{U conj(L)} >= on * power.
    m = 256 * (u * np.conj(l)).real / power if power > 1e-3 else 256.0
    strength = (stop - first) * power / energy**2 if energy > 0 else 0.0
    return m, strength


def expected_states(re, im, mag, restarts, ends, cfg_of, pure):
    """Lock state at every segment end, for every placement of the first window after a restart.

    The window boundary after a restart is not fixed by the detector's definition, so every strobe
    position is tried and all of them must agree.
    """
    results = []
    for offset in range(4, WINDOW_LEN + 1, 4):
        lock = 0
        weak_last = 0
        weak_unsure = 0
        states = []
        falls = set()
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
        set_in = set()
        for end in ends:
            while k < len(boundaries) and boundaries[k][0] < end:
                at, first = boundaries[k]
                if first is None:
                    lock = 0
                    weak_last = 0
                    weak_unsure = 0
                else:
                    m, strength = metric(re, im, mag, first, at)
                    on, off = cfg_of(at)
                    seg = (at - 1) // SEGMENT_LEN
                    inside = first // SEGMENT_LEN == seg and at - first == WINDOW_LEN
                    used = off if lock else on
                    # A window that passes both tests sets lock. A window that fails the phase
                    # test drops it, and so does the second window in a row at or below the hold
                    # strength.
                    strong = lock or strength > STRENGTH_ON
                    weak = strength <= STRENGTH_HOLD
                    # The hold strength decides only on the second weak window in a row, so a
                    # window near its level is ambiguous only next to a weak one, and only where
                    # the bench looks: a segment that keeps the lock, or the last two windows
                    # before a segment end.
                    near_hold = abs(strength / STRENGTH_HOLD - 1) < STRENGTH_MARGIN
                    critical = SEGMENTS[seg].get("keep") or any(0 <= e - at < 2 * WINDOW_LEN for e in ends)
                    if lock and critical and ((near_hold and weak_last) or ((weak or near_hold) and weak_unsure)):
                        raise Ambiguous(f"window ending at {at}: strength {strength:.2f} too close to the hold level")
                    weak_unsure = int(near_hold)
                    # Like m, the strength must be clear of its level inside a segment, and across a
                    # boundary where the segment holds the state. A short first window after a
                    # restart may vary with the placement, which the agreement check covers.
                    held = off <= pure[seg][0] and (pure[seg][0] < on or pure[seg][1] < STRENGTH_ON)
                    near = abs(strength / STRENGTH_ON - 1) < STRENGTH_MARGIN
                    if not lock and m >= used and near and (inside or (held and at - first == WINDOW_LEN)):
                        raise Ambiguous(f"window ending at {at}: strength {strength:.2f} too close to a level")
                    if strong and inside and min(abs(m - on), abs(m - off)) < MARGIN:
                        raise Ambiguous(f"window ending at {at}: m = {m:.1f} too close to a threshold")
                    # A window across a boundary only matters where the segment holds the state.
                    if strong and off <= pure[seg][0] < on and abs(m - used) < EDGE_MARGIN:
                        raise Ambiguous(f"window ending at {at}: m = {m:.1f} too close to a threshold")
                    if lock:
                        lock = int(m >= off and not (weak and weak_last))
                        if not lock:
                            falls.add(seg)
                    else:
                        lock = int(m >= on and strong)
                        if lock:
                            set_in.add(seg)
                    weak_last = int(weak)
                k += 1
            states.append(lock)
        results.append((states, sorted(set_in), sorted(falls)))
    if any(r[0] != results[0][0] for r in results):
        variants = sorted(set(tuple(r[0]) for r in results))
        raise Ambiguous(f"segment end states depend on the window placement: {variants}")
    return (results[0][0], sorted(set().union(*(r[1] for r in results))),
            sorted(set().union(*(r[2] for r in results))))


def window_stats(r, n_win=4 << 8):
    count = r.size // n_win
    r = r[:count * n_win].reshape(count, n_win)
    k = np.arange(n_win)
    u = r @ np.exp(-1j * np.pi * k / 4)
    l = r @ np.exp(1j * np.pi * k / 4)
    power = (np.abs(u) ** 2 + np.abs(l) ** 2) / 2
    m = 256 * (u * np.conj(l)).real / power
    strength = n_win * power / np.abs(r).sum(axis=1) ** 2
    return m, strength


def signal_windows(rng, ebn0_db, sps_in, nbits=100000, half=False):
    """Phase and strength over 256-bit windows of a GMSK signal at the correct timing.

    The noise at the Farrow output is white with the power of the decimated band, so its share
    grows with the samples per bit at the Farrow input.
    """
    d = gmsk.bits_to_symbols(rng.integers(0, 2, nbits))
    t = np.arange(nbits * 4) / 4.0
    s = gmsk.modulate(gmsk.precode(d), t, 1.0, 0.0) * np.exp(1j * rng.uniform(0, 2 * np.pi))
    sigma = np.sqrt(sps_in / 10.0 ** (ebn0_db / 10.0) / 2.0)
    x = s + rng.normal(scale=sigma, size=t.size) + 1j * rng.normal(scale=sigma, size=t.size)
    c0 = gmsk.c0_pulse(4)
    y = np.convolve(x, c0 / c0.sum(), mode="full")[200:t.size]
    return window_stats((y * y)[:(y.size // 4) * 4], (4 << 7) if half else (4 << 8))


def build(seed):
    rng = np.random.default_rng(seed)
    re = []
    im = []
    mag = []
    restarts = [0]
    ends = []
    for k, seg in enumerate(SEGMENTS):
        start = k * SEGMENT_LEN
        r, i, a = samples(seg, start, rng)
        re.extend(r)
        im.extend(i)
        mag.extend(a)
        if seg.get("event"):
            restarts.append(start + seg["at"])
        ends.append(start + SEGMENT_LEN)
    re = np.array(re)
    im = np.array(im)
    mag = np.array(mag)

    def cfg_of(index):
        seg = SEGMENTS[min(index, len(re) - 1) // SEGMENT_LEN]
        return seg["on"], seg["off"]

    def last_restart(k):
        return max(r for r in restarts if r < (k + 1) * SEGMENT_LEN)

    # m of each segment on its own, over its last full window
    pure = [metric(re, im, mag, end - WINDOW_LEN, end) for end in ends]
    states, set_in, falls = expected_states(re, im, mag, restarts, ends, cfg_of, pure)
    for k, seg in enumerate(SEGMENTS):
        if seg.get("never") and k in set_in:
            raise Ambiguous(f"segment {k}: the model sets lock on noise")
        if seg.get("keep") and k in falls:
            raise Ambiguous(f"segment {k}: the model drops the lock")
    # For every window placement, a segment that keeps the lock must hold a window whose strength is
    # clear below the low level, so that a detector with a hold level on the strength fails.
    for k, seg in enumerate(SEGMENTS):
        if seg.get("keep"):
            for offset in range(4, WINDOW_LEN + 1, 4):
                lowest = min(metric(re, im, mag, end - WINDOW_LEN, end)[1]
                             for end in range(last_restart(k) + offset, (k + 1) * SEGMENT_LEN + 1, WINDOW_LEN)
                             if end - WINDOW_LEN >= k * SEGMENT_LEN)
                if lowest > STRENGTH_LOW * (1 - STRENGTH_MARGIN):
                    raise Ambiguous(f"segment {k}: strength {lowest:.2f} never below the low level")
    # For every window placement, the noise segments must contain windows that pass the phase
    # test on their own, so that only the strength test keeps the lock clear.
    phase_only = []
    for offset in range(4, WINDOW_LEN + 1, 4):
        count = 0
        for k, seg in enumerate(SEGMENTS):
            if seg.get("never"):
                first_end = last_restart(k) + offset
                for end in range(first_end, (k + 1) * SEGMENT_LEN + 1, WINDOW_LEN):
                    if end - WINDOW_LEN >= k * SEGMENT_LEN:
                        count += metric(re, im, mag, end - WINDOW_LEN, end)[0] >= seg["on"]
        phase_only.append(count)
    if min(phase_only) < 1:
        raise Ambiguous("noise segments do not exercise the strength test")
    return re, im, mag, states, min(phase_only)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    # The noise is redrawn until no window lies within the margins, so the RTL and the model
    # decide alike. The seeds are tried in a fixed order.
    for seed in range(NOISE_SEED, NOISE_SEED + 200):
        try:
            re, im, mag, states, phase_only = build(seed)
            break
        except Ambiguous as reason:
            last = reason
    else:
        sys.exit(f"no unambiguous noise draw: {last}")
    print(f"noise seed {seed}: at least {phase_only} noise windows pass the phase test alone, whatever the placement")
    with open(out / "samples.txt", "w") as f:
        for a, b, c in zip(re, im, mag):
            f.write(f"{a} {b} {c}\n")
    codes = {None: 0, "reset": 1, "clear": 2}
    with open(out / "segments.txt", "w") as f:
        for seg, lock in zip(SEGMENTS, states):
            f.write(f"{SEGMENT_LEN} {seg['on']} {seg['off']} {WINDOW} {seg['gaps']} "
                    f"{codes[seg.get('event')]} {seg.get('at', 0)} {lock} {seg.get('never', 0)} "
                    f"{seg.get('keep', 0)}\n")
    print("segment end states:", " ".join(str(s) for s in states))

    # False set on noise alone over 256-bit windows, at the suggested thresholds
    m, strength = window_stats(squared_noise(np.random.default_rng(5), 3000.0, 16000 * (4 << 8)))
    set_old = np.mean(m >= 192)
    set_strength = np.mean(strength >= STRENGTH_ON)
    set_new = np.mean((m >= 192) & (strength >= STRENGTH_ON))
    mean = strength.mean()
    gamma = np.exp(-2 * STRENGTH_ON / mean) * (1 + 2 * STRENGTH_ON / mean)
    print(f"noise, 16,000 windows of 256 bits: m mean {m.mean():.1f} sd {m.std():.1f}, strength mean {mean:.2f}")
    print(f"  P(m >= 192) {set_old:.2e}, P(strength >= {STRENGTH_ON:g}) {set_strength:.2e} "
          f"(gamma law {gamma:.2e}), P(both) {set_new:.2e}")
    keep = np.mean(m >= 128)
    keep_strong = np.mean((m >= 128) & (strength >= STRENGTH_HOLD))
    print(f"  hold on noise: P(m >= 128) {keep:.3f}, with strength >= {STRENGTH_HOLD:g} {keep_strong:.3f}")
    # Lock after n windows of noise, the window before them strong: a window keeps it with
    # P(m >= 128), and after a weak window only with the strength as well.
    strong, weak = 1.0, 0.0
    survival = []
    for n in range(1, 7):
        strong, weak = (strong + weak) * keep_strong, strong * (keep - keep_strong)
        survival.append(strong + weak)
    print("  lock still held after n windows of noise, n = 1 to 6: " + ", ".join(f"{p:.1e}" for p in survival))
    # Half windows before the first lock set on the hold strength. Noise gives the same strength
    # law at any window, and a signal half the strength of a full window.
    m, strength = window_stats(squared_noise(np.random.default_rng(7), 3000.0, 16000 * (4 << 7)), 4 << 7)
    half_set = np.mean((m >= 192) & (strength > STRENGTH_HOLD))
    print(f"noise, 16,000 windows of 128 bits: P(m >= 192 and strength > {STRENGTH_HOLD:g}) {half_set:.2e}, "
          f"two in a row {half_set ** 2:.1e}")
    rng = np.random.default_rng(6)
    m, strength = window_stats(np.convolve(gmsk.modulate(gmsk.precode(gmsk.bits_to_symbols(
        rng.integers(0, 2, 20000))), np.arange(80000) / 4.0, 1.0, 0.0), gmsk.c0_pulse(4), mode="full")[200:80000] ** 2)
    print(f"clean signal: m mean {m.mean():.1f}, strength mean {strength.mean():.1f}")
    for sps_in in (4.0, 5.625, 8.0):
        m, strength = signal_windows(rng, 5.0, sps_in, half=True)
        print(f"signal at 5 dB, {sps_in:g} samples per bit in, 128-bit windows: strength mean "
              f"{strength.mean():.1f}, at or below {STRENGTH_HOLD:g} {np.mean(strength <= STRENGTH_HOLD):.3f}, "
              f"m below 192 {np.mean(m < 192):.3f}, set {np.mean((m >= 192) & (strength > STRENGTH_HOLD)):.3f}")
    for sps_in in (4.0, 5.625, 8.0):
        m, strength = signal_windows(rng, 5.0, sps_in)
        print(f"signal at 5 dB, {sps_in:g} samples per bit in: strength mean {strength.mean():.1f}, "
              f"below {STRENGTH_ON:g} {np.mean(strength < STRENGTH_ON):.3f}, below 4 {np.mean(strength < 4):.3f}, "
              f"at or below {STRENGTH_HOLD:g} {np.mean(strength <= STRENGTH_HOLD):.3f}, m below 192 {np.mean(m < 192):.3f}, "
              f"m below 128 {np.mean(m < 128):.3f}")


if __name__ == "__main__":
    main()
