#!/usr/bin/env python3
import os
import sys

import numpy as np

import carrier_model as cm
import gmsk_model as gm
import loop_gains as lg
import loop_model as lm

SEED = 7
AMP = 3053  # constant envelope for an RMS of 4096 at 7 dB
EV_NONE, EV_RESET, EV_CLEAR, EV_LOAD, EV_NEXT_CFG, EV_LOAD_FIRST = range(6)
LOCK_SEED = 17
PRESENT_SEED = 19
LOCK_PART_BITS = 600  # each part of the lock stretch
LOCK_OFF_BITS = 400  # carrier lock disabled over the start of the signal part
WEAK_SCALE = 0.01  # signal below the level floor of the lock detector


def lock_levels(taps):
    c = np.array(taps, float)
    p0 = np.dot(c, c)
    p4 = np.dot(c[:-4], c[4:])
    ratio = (p0 - p4) / (p0 + p4)
    return int(ratio * 0.5 * 256), int(ratio * 0.25 * 256)


def mirrored(taps):
    """The filter programs taps 0 to 10 and mirrors them onto taps 20 to 11."""
    taps = np.array(taps).copy()
    taps[cm.C0_TAPS // 2 + 1:] = taps[cm.C0_TAPS // 2 - 1::-1]
    return taps


def config(taps, seed, exc_thresh, exc_shift):
    rng = np.random.default_rng(seed)
    on, off = lock_levels(taps)
    gain = lambda: (int(rng.integers(1, 256)), int(rng.integers(0, 32)))
    return cm.Config(taps, gain(), gain(), gain(), gain(), gain(), int(rng.integers(0, 2)),
                     5, on, off, exc_thresh, exc_shift)


def write_cfg(path, c):
    assert list(c.taps) == list(c.taps)[::-1], "C0 table not symmetric"
    vals = list(c.taps) + [*c.kp_pull, *c.ki_pull, *c.kp_track, *c.ki_track, *c.k3,
                           c.ramp_en, c.lock_window, c.lock_on, c.lock_off,
                           c.exc_thresh, c.exc_shift]
    with open(path, "w") as f:
        f.write(" ".join(str(v & 0xFFFF) for v in vals) + "\n")


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)

    taps0 = gm.c0_q15()
    taps1 = np.array(taps0)[::-1].copy()
    taps1[10] = -20000
    taps1[3] = 32767
    taps1 = mirrored(taps1)
    taps2 = mirrored(rng.integers(-32768, 32768, 21))
    cfgs = [config(taps0, 1, 0x2000, 10), config(taps1, 2, 0x0800, 4), config(taps2, 3, 0x5000, 7)]
    cfgs[0].kp_track = (139, 21)
    cfgs[0].ki_track = (200, 8)
    for k, c in enumerate(cfgs):
        write_cfg(os.path.join(out, f"cfg{k}.txt"), c)

    # samples: GMSK at 7 dB, a 90 degree step, noise only, an overrange burst
    nbits = 3000
    _, x = gm.gmsk(nbits, rng, 7.0, phase=0.3)
    n = x.size
    x[4000:] *= 1j
    x[7600:8800] = 0.7 * (rng.standard_normal(1200) + 1j * rng.standard_normal(1200))
    x = x * AMP
    xi = np.clip(np.round(x.real), -32768, 32767).astype(int)
    xq = np.clip(np.round(x.imag), -32768, 32767).astype(int)
    xi[9000:9006] = 32767
    xq[9000:9006] = -32768

    flags = np.zeros(n, int)
    idx = np.arange(n)
    flags |= ((idx % 4) == 2) << cm.F_STROBE
    flags |= (rng.random(n) < 0.01) << cm.F_OVR
    flags |= (rng.random(n) < 0.01) << cm.F_GAP
    flags |= (rng.random(n) < 0.005) << cm.F_LOWQ
    flags |= (rng.random(n) < 0.005) << cm.F_PARITY
    flags |= (rng.random(n) < 0.005) << cm.F_EXC
    flags |= (rng.random(n) < 0.3) << cm.F_DLV
    flags |= (rng.random(n) < 0.1) << cm.F_NOTRACK
    flags |= (rng.random(n) < 0.01) << cm.F_REWIND
    flags |= (rng.random(n) < 0.05) << cm.F_ARM  # must be replaced
    flags[5000:5400] |= 1 << cm.F_SETTLE
    flags[6001] |= 1 << cm.F_EPOCH
    # signal present except for a dropout inside the HOLD stretch and a few random stretches
    present = np.ones(n, int)
    present[6900:7050] = 0
    present_rng = np.random.default_rng(PRESENT_SEED)
    for start in present_rng.integers(0, n - 100, 6):
        present[start:start + present_rng.integers(10, 100)] = 0
    flags |= present << cm.F_PRESENT

    # controller levels per segment, changed only behind an idle gap
    mode = np.zeros(n, int)
    gear = np.zeros(n, int)
    freeze = np.zeros(n, int)
    mode[2000:] = 1
    gear[1000:1500] = 1
    gear[3000:] = 1
    freeze[6800:7200] = 1
    events = {1000: EV_NONE, 1200: EV_RESET, 1500: EV_NONE, 2000: EV_NONE, 3000: EV_NONE, 3400: EV_CLEAR,
              5800: EV_NEXT_CFG, 6800: EV_NONE, 7200: EV_NONE, 8000: EV_CLEAR, 9500: EV_CLEAR,
              10000: EV_LOAD}
    gaps = np.where(rng.random(n) < 0.5, 0, rng.integers(1, 4, n))
    for s, ev in events.items():
        gaps[s] = 0 if ev == EV_RESET else 40

    # The clear at 9500 follows back-to-back samples, so it hits every stage with a sample in it.
    gaps[9470:9501] = 0

    xi, xq, flags, mode, gear, freeze, gaps, parts = lock_stretch(xi, xq, flags, mode, gear, freeze, gaps,
                                                                 events)
    n = xi.size
    lock_en = np.ones(n, int)
    lock_en[parts["signal"]:parts["enable"]] = 0

    model = cm.Carrier(cfgs[0])
    rcfg = cfgs[0]
    seg = 0
    clear_locked = 0
    c0_exp, probe_exp, corr_exp, lock_exp = [], [], [], []
    lock_trace = []
    corr_all, probe_all = [], []
    with open(os.path.join(out, "stim.txt"), "w") as f:
        for k in range(n):
            ev = events.get(k, EV_NONE)
            if ev in (EV_RESET, EV_CLEAR):
                seg += 1
            if ev == EV_RESET:
                model.reset(rcfg)
            elif ev == EV_CLEAR:
                clear_locked += model.lock
                model.clear()
            elif ev == EV_NEXT_CFG:
                rcfg = cfgs[1]
            elif ev == EV_LOAD:
                rcfg = cfgs[2]
                model.load(rcfg)
            elif ev == EV_LOAD_FIRST:
                rcfg = cfgs[0]
                model.load(rcfg)
            f.write(f"{gaps[k]} {ev} {xi[k] & 0xFFFF} {xq[k] & 0xFFFF} {flags[k]} "
                    f"{mode[k]} {gear[k]} {freeze[k]} {lock_en[k]}\n")
            (ci, cq, fl), probe, corr, lock = model.step(
                int(xi[k]), int(xq[k]), int(flags[k]), mode[k], gear[k], freeze[k],
                rcfg if flags[k] >> cm.F_EPOCH & 1 else None, lock_en[k])
            corr_all.append(corr)
            probe_all.append(probe)
            c0_exp.append(f"{seg} {ci & 0xFFFF} {cq & 0xFFFF} {fl}")
            corr_exp.append(f"{seg} {corr[0] & 0xFFFFFFFF:x} {corr[1] & (2**48 - 1):x} "
                            f"{corr[2] & (2**40 - 1):x} {model.coast}")
            if probe is not None:
                probe_exp.append(f"{seg} {probe & 0xFFFF}")
            if lock is not None:
                lock_exp.append(f"{seg} {lock}")
                lock_trace.append((k, lock, model.lock_c, model.lock_l, model.lock_cfg))
    for name, rows in (("c0", c0_exp), ("corr", corr_exp), ("probe", probe_exp), ("lock", lock_exp)):
        with open(os.path.join(out, f"exp_{name}.txt"), "w") as f:
            f.write(f"{len(rows)}\n" + "\n".join(rows) + "\n")
    locks = [int(r.split()[1]) for r in lock_exp]
    rises = sum(1 for a, b in zip(locks, locks[1:]) if b > a)
    falls = sum(1 for a, b in zip(locks, locks[1:]) if b < a)
    par = sum(1 for r in c0_exp if int(r.split()[3]) >> cm.F_PARITY & 1)
    exc = np.array([int(r.split()[3]) >> cm.F_EXC & 1 for r in c0_exp])
    exc_own = exc & ~(flags >> cm.F_EXC & 1)
    print(f"carrier gen: {n} samples, {len(probe_exp)} probes, lock rises {rises} falls {falls}, "
          f"parity-flagged samples {par}, excursion-flagged samples {exc.sum()} "
          f"({exc_own.sum()} beyond the input flags)")
    assert rises >= 2 and falls >= 1, "stimulus does not exercise the lock hysteresis"
    assert clear_locked, "no clear while locked"
    assert 500 < exc_own.sum() < n - 4000, "stimulus does not exercise the excursion flag both ways"
    check_lock_stretch(lock_trace, parts)
    check_hold_open_loop(corr_all, probe_all, freeze, flags, parts)
    closed_loop(out, rng)


def lock_stretch(xi, xq, flags, mode, gear, freeze, gaps, events):
    """Appends noise right after a clear, a signal, exact zeros, the signal again and a constant
    input, all with the first configuration and its default taps. Returns the extended streams and
    the first sample of each part."""
    rng = np.random.default_rng(LOCK_SEED)
    part = LOCK_PART_BITS * gm.SPS
    start = xi.size
    events[start] = EV_LOAD_FIRST
    events[start + 4] = EV_CLEAR
    noise = 0.8 * (rng.standard_normal(part + 4) + 1j * rng.standard_normal(part + 4))
    _, sig1 = gm.gmsk(LOCK_PART_BITS, rng, 20.0, phase=0.3)
    _, sig2 = gm.gmsk(LOCK_PART_BITS, rng, 20.0, phase=0.3)
    _, weak = gm.gmsk(LOCK_PART_BITS, rng, 20.0, phase=0.3)
    x = np.concatenate([noise, sig1, np.zeros(part), sig2]) * AMP
    ext_i = np.clip(np.round(x.real), -32768, 32767).astype(int)
    ext_q = np.clip(np.round(x.imag), -32768, 32767).astype(int)
    weak = weak * AMP * WEAK_SCALE
    ext_i = np.concatenate([ext_i, np.full(part, 5000), np.round(weak.real).astype(int)])
    ext_q = np.concatenate([ext_q, np.full(part, -3000), np.round(weak.imag).astype(int)])
    count = ext_i.size
    idx = np.arange(start, start + count)
    ext_flags = (((idx % 4) == 2).astype(int) << cm.F_STROBE) | (1 << cm.F_PRESENT)
    ext_gaps = np.where(rng.random(count) < 0.5, 0, rng.integers(1, 4, count))
    ext_gaps[0] = ext_gaps[4] = 40
    parts = {"noise": start + 4, "signal": start + 4 + part, "zeros": start + 4 + 2 * part,
             "return": start + 4 + 3 * part, "constant": start + 4 + 4 * part,
             "weak": start + 4 + 5 * part, "end": start + count}
    parts["enable"] = parts["signal"] + LOCK_OFF_BITS * gm.SPS
    # carrier lock is disabled and enabled, and HOLD entered, behind idle gaps
    for k in ("signal", "enable", "weak"):
        events[parts[k]] = EV_NONE
    ext_freeze = np.zeros(count, int)
    ext_freeze[parts["weak"] - start:] = 1
    return (np.concatenate([xi, ext_i]), np.concatenate([xq, ext_q]), np.concatenate([flags, ext_flags]),
            np.concatenate([mode, np.ones(count, int)]), np.concatenate([gear, np.ones(count, int)]),
            np.concatenate([freeze, ext_freeze]), np.concatenate([gaps, ext_gaps]), parts)


def check_lock_stretch(trace, parts):
    """The lock stretch must show each rule of the lock detector at work, and the detector
    without it must fail there."""
    def span(first, stop):
        return [t for t in trace if first <= t[0] < stop]

    def earlier_rule(rows):
        # the set and clear tests alone, on the same averages
        lock, states = 0, []
        for _, _, c, l, cfg in rows:
            if not lock and (c << 8) > l * cfg.lock_on:
                lock = 1
            elif lock and (c << 8) < l * cfg.lock_off:
                lock = 0
            states.append(lock)
        return states

    noise = span(parts["noise"], parts["signal"])
    assert not any(t[1] for t in noise), "carrier lock set on noise after a clear"
    assert any(earlier_rule(noise)), "noise after the clear does not test the full-window rule"
    signal = span(parts["signal"], parts["zeros"])
    assert signal[-1][1], "no carrier lock on the signal"
    disabled = span(parts["signal"], parts["enable"])
    enabled = span(parts["enable"], parts["zeros"])
    assert not any(t[1] for t in disabled), "carrier lock set while disabled"
    above = np.mean([(c << 8) > l * cfg.lock_on for _, _, c, l, cfg in disabled[-100:]])
    assert above > 0.5, "the signal does not pass the on level before lock is enabled"
    set_at = next(k for k, t in enumerate(enabled) if t[1])
    assert set_at < 4, "carrier lock not set at once when enabled"
    zeros = span(parts["zeros"], parts["return"])
    falls = [k for k, t in enumerate(zeros) if not t[1]]
    assert falls, "carrier lock held on exact zeros"
    window = zeros[0][4].lock_window
    bound = int(np.ceil((1 << window) * np.log(65536 / cm.LOCK_LEVEL_MIN)))
    assert falls[0] <= bound and all(not t[1] for t in zeros[falls[0]:]), \
        f"carrier lock fell {falls[0]} bits into the zeros, bound {bound}"
    previous = signal[-(1 << window):]
    assert earlier_rule(previous + zeros)[-1], "exact zeros do not test the level floor"
    back = span(parts["return"], parts["constant"])
    assert back[-1][1], "no carrier lock after the zeros"
    constant = span(parts["constant"], parts["end"])
    assert not constant[-1][1], "carrier lock held on a constant input"
    print(f"lock stretch: no lock on noise after the clear, none in {len(disabled)} bits of signal "
          f"while disabled (over the on level on {100 * above:.0f} % of its last 100) and set "
          f"{set_at + 1} bits after the enable, lock fell {falls[0]} bits into "
          f"the zeros (bound {bound}), relocked after them, fell on a constant input")


def check_hold_open_loop(corrs, probes, freeze, flags, parts):
    """In HOLD the loop must stop where the signal is absent and run where it is present, and
    the level floor must stop it on a present signal too weak to judge."""
    nonzero = np.array([c != (0, 0, 0) for c in corrs])
    present = (flags >> cm.F_PRESENT & 1).astype(bool)
    hold = freeze.astype(bool)
    # the C0 output of sample n is centred on input n - 10
    centre = np.roll(present, cm.CENTRE)
    running = nonzero[6800 + 20:7200] & hold[6800 + 20:7200]
    assert running[centre[6800 + 20:7200]].any(), "loop frozen on a present signal in HOLD"
    assert not running[~centre[6800 + 20:7200]].any(), "loop runs on an absent signal in HOLD"
    weak = slice(parts["weak"] + 300 * gm.SPS, parts["end"])
    errors = sum(1 for p in probes[weak] if p)
    assert errors > 0 and not nonzero[weak].any(), "loop runs below the level floor in HOLD"
    print(f"HOLD, open loop: corrections on {int(running[centre[6820:7200]].sum())} present samples, "
          f"none on {int((~centre[6820:7200]).sum())} absent ones; none over the last 300 bits of a "
          f"weak signal below the level floor, with {errors} non-zero detector outputs there")


STEP_BITS = (600, 1400, 2800)  # +30, +60 and +90 degree channel phase steps
LOOP_BITS = 3600
WIDE_STEP_BITS = (600, 2000, 4000)  # the same, each step after the detector has settled
WIDE_LOOP_BITS = 5200
EXC_THRESH = 0x1B00  # 38 degrees
EXC_SHIFT = 12  # for B_L*T = 0.005 in track
KD_CLEAN = 9050  # per-bit detector slope at an envelope of 4096 LSB
AMP_CLEAN = 4096 / np.sqrt(1.04)


def strobes(n):
    idx = np.arange(n)
    return (((idx % 4) == 2) << cm.F_STROBE).astype(int)


def geared_config(taps, pull_bl_t, kd, lock_on, lock_off):
    """Pull-in gains for the every-sample detector at pull_bl_t, track gains at a BL*T of 0.005."""
    kp_pull, ki_pull = lg.design(pull_bl_t, lg.EVERY_SLOPE * kd, per_bit=False, zeta=lg.PULL_ZETA)
    kp, ki = lg.design(0.005, kd)
    return cm.Config(taps, lg.to_gain(kp_pull), lg.to_gain(ki_pull), lg.to_gain(kp), lg.to_gain(ki),
                     (0, 0), 0, 6, lock_on, lock_off, EXC_THRESH, EXC_SHIFT)


def write_loop(path, xi, xq, flags, phases, out_flags, mode=None, gear=None, freeze=None):
    n = len(xi)
    mode = np.ones(n, int) if mode is None else mode
    gear = np.ones(n, int) if gear is None else gear
    freeze = np.zeros(n, int) if freeze is None else freeze
    with open(path, "w") as f:
        for k in range(n):
            f.write(f"{xi[k] & 0xFFFF} {xq[k] & 0xFFFF} {flags[k]} {phases[k]:x} {mode[k]} {gear[k]} "
                    f"{freeze[k]} {out_flags[k]}\n")


def flagged_bits(out_flags, first_bit, last_bit):
    """Strobe samples with the excursion flag among bits [first_bit, last_bit)."""
    sel = out_flags[first_bit * gm.SPS:last_bit * gm.SPS]
    return int(np.sum((sel >> cm.F_STROBE & 1) & (sel >> cm.F_EXC & 1)))


def peak_degrees(devs, first_bit, last_bit):
    return float(np.max(np.abs(devs[first_bit * gm.SPS:last_bit * gm.SPS]))) * 360 / 2 ** 32


def step_run(out, rng, bl_t, name, step_bits=STEP_BITS, loop_bits=LOOP_BITS):
    """Track-mode loop with a behavioural NCO on +30, +60 and +90 degree channel steps."""
    taps = gm.c0_q15()
    kp, ki = lg.design(bl_t, KD_CLEAN)
    on, off = lock_levels(taps)
    cfg = cm.Config(taps, (0, 0), (0, 0), lg.to_gain(kp), lg.to_gain(ki), (0, 0), 0, 6, on, off,
                    EXC_THRESH, EXC_SHIFT)
    write_cfg(os.path.join(out, f"cfg_{name}.txt"), cfg)
    _, x = gm.gmsk(loop_bits, rng, 20.0)
    n = x.size
    channel = np.full(n, 0.3)
    for b, step in zip(step_bits, (30, 60, 90)):
        channel[b * 4:] += np.radians(step)
    x = x * np.exp(1j * channel) * AMP_CLEAN
    xi = np.round(x.real).astype(int)
    xq = np.round(x.imag).astype(int)
    flags = strobes(n)
    phases, out_flags, _, devs = lm.run_closed(cfg, xi, xq, flags)
    write_loop(os.path.join(out, f"loop_{name}.txt"), xi, xq, flags, phases, out_flags)

    # excursion verdicts of the model, in the windows the bench checks
    s1, s2, s3 = step_bits
    windows = ((0, s1), (s1, s2), (s2, s2 + 400), (s2 + 400, s3), (s3, loop_bits))
    counts = [flagged_bits(out_flags, a, b) for a, b in windows]
    peaks = [peak_degrees(devs, a, b) for a, b in windows]
    print(f"steps at B_L*T = {bl_t}: excursion bits " + "/".join(str(c) for c in counts) +
          ", peak deviation " + "/".join(f"{p:.1f}" for p in peaks) +
          " deg before and after the 30, 60 and 90 degree steps")
    assert counts[0] == 0 and counts[2] > 0, "model misses the 60 degree step or flags the start"
    return cfg, kp, ki, channel, flags, phases, counts


def closed_loop(out, rng):
    """Phase steps at B_L*T = 0.02 against the linear loop, and at the default 0.005."""
    cfg, kp, ki, channel, flags, phases, _ = step_run(out, rng, 0.02, "in")
    # Later runs draw from their own generators, so that the earlier stimulus stays as it was.
    _, _, _, _, _, _, counts = step_run(out, np.random.default_rng(SEED + 1), 0.005, "steps",
                                        WIDE_STEP_BITS, WIDE_LOOP_BITS)
    assert counts[1] == 0, "model flags the 30 degree step at the default bandwidth"

    # against the linear loop from the design equations, both on the 30 degree step
    lin = lm.run_linear(lg.to_gain(kp), lg.to_gain(ki), KD_CLEAN, channel, flags >> cm.F_STROBE & 1)
    est = np.unwrap(2 * np.pi * phases / 2 ** 32)
    lin = np.unwrap(2 * np.pi * lin / 2 ** 32)
    # the loop may settle on any multiple of 90 degrees
    before = slice(STEP_BITS[0] * 4 - 800, STEP_BITS[0] * 4)
    ambiguity = np.round(np.mean(est[before] - channel[before]) / (np.pi / 2)) * np.pi / 2
    est = est - ambiguity
    # Smooth over 32 bits. Self-noise inside the loop bandwidth (about 2 degrees RMS at
    # B_L*T = 0.02) remains and sets the tolerance.
    span = slice(STEP_BITS[0] * 4 - 400, STEP_BITS[1] * 4)
    smooth = lambda v: np.convolve(v, np.ones(128) / 128, mode="same")
    gap = smooth(est - lin)[span]
    bias = np.degrees(np.mean(gap))
    diff = np.degrees(np.sqrt(np.mean((gap - np.mean(gap)) ** 2)))
    settled = np.degrees(np.mean(np.abs(est[STEP_BITS[1] * 4 - 800:STEP_BITS[1] * 4] -
                                        channel[STEP_BITS[1] * 4 - 800:STEP_BITS[1] * 4])))
    rel = (smooth(est)[span] - channel[span][0]) / np.radians(30)
    rel_lin = (lin[span] - channel[span][0]) / np.radians(30)
    print(f"closed loop: 30 degree step, RMS difference to the linear loop {diff:.2f} deg "
          f"about a mean of {bias:.2f} deg, "
          f"overshoot {100 * (rel.max() - 1):.1f} % (linear {100 * (rel_lin.max() - 1):.1f} %), "
          f"settled error {settled:.2f} deg")
    assert diff < 3.0 and abs(bias) < 2.0 and settled < 3.0, "loop response does not follow the design equations"
    ramp_loop(out, rng, cfg)
    drift_loops(out, np.random.default_rng(SEED + 2), cfg)
    doppler_loop(out, np.random.default_rng(SEED + 3), cfg)
    restart_loop(out, np.random.default_rng(SEED + 6), cfg)
    parity_loop(out, np.random.default_rng(SEED + 4), cfg)
    pull_loops(out, np.random.default_rng(SEED + 5), cfg)
    hold_loops(out, np.random.default_rng(SEED + 7), cfg)


RAMP_START = 500  # bits
RAMP_BITS = 6000
RAMP_RATE = 2.5e-6  # rad per bit^2
RAMP_BL_T = 0.002  # the third-order gains are designed here


def ramp_loop(out, rng, cfg2):
    """Third-order loop on a frequency ramp, and the second-order loop's lag on the same ramp."""
    kp, ki, k3 = lg.design3(RAMP_BL_T, KD_CLEAN)
    cfg3 = cm.Config(cfg2.taps, (0, 0), (0, 0), lg.to_gain(kp), lg.to_gain(ki), lg.to_gain(k3), 1,
                     6, cfg2.lock_on, cfg2.lock_off, EXC_THRESH, EXC_SHIFT)
    write_cfg(os.path.join(out, "cfg_ramp.txt"), cfg3)
    _, x = gm.gmsk(RAMP_BITS, rng, 20.0)
    n = x.size
    t = np.maximum(np.arange(n) / gm.SPS - RAMP_START, 0)
    channel = 0.3 + 0.5 * RAMP_RATE * t ** 2
    x = x * np.exp(1j * channel) * AMP_CLEAN
    xi = np.round(x.real).astype(int)
    xq = np.round(x.imag).astype(int)
    flags = strobes(n)
    phases, out_flags, nco, devs = lm.run_closed(cfg3, xi, xq, flags)
    write_loop(os.path.join(out, "loop_ramp.txt"), xi, xq, flags, phases, out_flags)

    tail = slice(n - 2000, n)
    err3 = np.angle(np.exp(1j * (channel - 2 * np.pi * phases / 2 ** 32)))
    err3 = err3 - np.round(np.mean(err3[tail]) / (np.pi / 2)) * np.pi / 2
    ramp_expected = RAMP_RATE / (2 * np.pi * gm.SPS ** 2) * 2 ** 64
    kp2, ki2 = lg.design(RAMP_BL_T, KD_CLEAN)
    cfg2 = cm.Config(cfg2.taps, (0, 0), (0, 0), lg.to_gain(kp2), lg.to_gain(ki2), (0, 0), 0, 6,
                     cfg2.lock_on, cfg2.lock_off, EXC_THRESH, EXC_SHIFT)
    phases2, _, _, _ = lm.run_closed(cfg2, xi, xq, flags)
    err2 = np.angle(np.exp(1j * (channel - 2 * np.pi * phases2 / 2 ** 32)))
    err2 = err2 - np.round(np.mean(err2[tail]) / (np.pi / 2)) * np.pi / 2
    lag_expected = RAMP_RATE / (ki2 * gm.SPS * 2 * np.pi / 2 ** 56 * KD_CLEAN)
    print(f"ramp {RAMP_RATE} rad/bit^2: third order error {np.degrees(np.mean(err3[tail])):.2f} deg, "
          f"R_ext {nco.ramp:.4g} against {ramp_expected:.4g}; second order lag "
          f"{np.degrees(np.mean(err2[tail])):.2f} deg against {np.degrees(lag_expected):.2f}; "
          f"peak excursion deviation {peak_degrees(devs, 0, RAMP_BITS):.1f} deg")
    assert abs(np.degrees(np.mean(err3[tail]))) < 1.5, "third-order loop does not track the ramp"
    assert abs(nco.ramp / ramp_expected - 1) < 0.1, "ramp word does not converge to the ramp"
    assert abs(np.mean(err2[tail]) / lag_expected - 1) < 0.25, "second-order loop lag off the design"


DRIFT_BITS = 5000
EXC_SPAN = cm.EXC_LAG + cm.EXC_HOLD  # samples a verdict can reach
DRIFT_ARM_BITS = 1500  # a short stretch of mode 0 here restarts the excursion detector
DRIFT_RAMP_START = 2500  # bits
DRIFT_OFFSET = 500 / 4e6  # 500 Hz at 1 Mbit/s, cycles per sample
DRIFT_RATE = 3e3 / 4e6 ** 2  # 3 kHz/s at 1 Mbit/s, cycles per sample^2


def drift_loops(out, rng, cfg_loop):
    """Track on a steady residual frequency and then a 3 kHz/s ramp at the lowest bit rate, with
    the ramp path off and on. The loop pulls in from reset. Eight samples of mode 0 then restart
    the excursion detector, as the end of PULLIN does, and no excursion may be flagged after."""
    taps = cfg_loop.taps
    kp2, ki2 = lg.design(0.005, KD_CLEAN)
    kp3, ki3, k33 = lg.design3(0.005, KD_CLEAN)
    cases = (("loop_drift2", (kp2, ki2, 0.0), 0), ("loop_drift3", (kp3, ki3, k33), 1))
    for name, (kp, ki, k3), ramp_en in cases:
        cfg = cm.Config(taps, (0, 0), (0, 0), lg.to_gain(kp),
                        lg.to_gain(ki), lg.to_gain(k3) if k3 else (0, 0), ramp_en, 6,
                        cfg_loop.lock_on, cfg_loop.lock_off, EXC_THRESH, EXC_SHIFT)
        write_cfg(os.path.join(out, f"cfg_{name[5:]}.txt"), cfg)
        _, x = gm.gmsk(DRIFT_BITS, rng, 20.0)
        n = x.size
        smp = np.arange(n)
        t = np.maximum(smp - DRIFT_RAMP_START * gm.SPS, 0)
        channel = 0.3 + 2 * np.pi * (DRIFT_OFFSET * smp + 0.5 * DRIFT_RATE * t ** 2)
        x = x * np.exp(1j * channel) * AMP_CLEAN
        xi = np.round(x.real).astype(int)
        xq = np.round(x.imag).astype(int)
        flags = strobes(n)
        mode = np.ones(n, int)
        mode[DRIFT_ARM_BITS * gm.SPS:DRIFT_ARM_BITS * gm.SPS + 8] = 0
        gear = np.ones(n, int)
        phases, out_flags, _, devs = lm.run_closed(cfg, xi, xq, flags, mode, gear)
        write_loop(os.path.join(out, f"{name}.txt"), xi, xq, flags, phases, out_flags, mode, gear)
        err = np.angle(np.exp(1j * (channel - 2 * np.pi * phases / 2 ** 32)))
        err = np.angle(np.exp(4j * err)) / 4
        steady = peak_degrees(devs, DRIFT_ARM_BITS, DRIFT_RAMP_START)
        ramp = peak_degrees(devs, DRIFT_RAMP_START, DRIFT_BITS)
        flagged = int(np.sum(out_flags[DRIFT_ARM_BITS * gm.SPS + EXC_SPAN:] >> cm.F_EXC & 1))
        print(f"{name}: phase error {np.degrees(np.sqrt(np.mean(err[-4000:] ** 2))):.2f} deg RMS at the "
              f"end, peak deviation {steady:.1f} deg on the offset and {ramp:.1f} deg on the ramp, "
              f"{flagged} flagged samples")
        assert flagged == 0 and max(steady, ramp) < 30, "excursion detector follows no drift"



DOPPLER_PULL_BITS = 150
DOPPLER_BITS = 4000
DOPPLER_PHASE = np.radians(37)
DOPPLER_OFFSET = 2 / 4e6  # estimate error left at 1 Mbit/s, cycles per sample
DOPPLER_RATE = -3e3 / 4e6 ** 2


def doppler_loop(out, rng, cfg_loop):
    """The 1 Mbit/s Doppler case of the top level. The loop pulls in with the every-sample
    detector from a 37 degree phase error and switches to track after 150 bits, while its
    frequency is still settling, on a -3 kHz/s ramp. No sample may be flagged."""
    cfg = geared_config(cfg_loop.taps, lg.PULL_BL_T, KD_CLEAN, cfg_loop.lock_on, cfg_loop.lock_off)
    write_cfg(os.path.join(out, "cfg_doppler.txt"), cfg)
    _, x = gm.gmsk(DOPPLER_BITS, rng, 30.0)
    n = x.size
    smp = np.arange(n)
    channel = DOPPLER_PHASE + 2 * np.pi * (DOPPLER_OFFSET * smp + 0.5 * DOPPLER_RATE * smp ** 2)
    x = x * np.exp(1j * channel) * AMP_CLEAN
    xi = np.round(x.real).astype(int)
    xq = np.round(x.imag).astype(int)
    flags = strobes(n)
    mode = np.ones(n, int)
    mode[:DOPPLER_PULL_BITS * gm.SPS] = 0
    gear = mode.copy()
    phases, out_flags, _, devs = lm.run_closed(cfg, xi, xq, flags, mode, gear)
    write_loop(os.path.join(out, "loop_doppler.txt"), xi, xq, flags, phases, out_flags, mode, gear)
    flagged = int(np.sum(out_flags >> cm.F_EXC & 1))
    print(f"loop_doppler: peak deviation {peak_degrees(devs, 0, DOPPLER_BITS):.1f} deg after the "
          f"switch to track at bit {DOPPLER_PULL_BITS}, {flagged} flagged samples")
    assert flagged == 0, "excursion detector flags the settling loop after pull-in"


RESTART_PULL_BITS = 150
RESTART_PULSE_BITS = 150
RESTART_PULSE = 1.6e3 / 4e6  # carrier pulse right after the restart, cycles per sample
RESTART_QUIET_BITS = 800  # no flag from here on
RESTART_BITS = 4000


def restart_loop(out, rng, cfg_loop):
    """A loop disturbed right after the references restart, as in a delivery pass that starts
    on a transient. The carrier runs 1.6 kHz high at 1 Mbit/s for the first 150 bits of track,
    which moves the channel phase by 86 degrees. That stretch must be flagged, and nothing from
    bit 800 on, because the loop has long settled. Without the warm-up restart the transient
    stays in the reference slope while the time constant grows, and the flag lasts past bit
    3,000."""
    cfg = geared_config(cfg_loop.taps, lg.PULL_BL_T, KD_CLEAN, cfg_loop.lock_on, cfg_loop.lock_off)
    write_cfg(os.path.join(out, "cfg_restart.txt"), cfg)
    _, x = gm.gmsk(RESTART_BITS, rng, 20.0)
    n = x.size
    smp = np.arange(n)
    start = RESTART_PULL_BITS * gm.SPS
    pulse = np.clip(smp - start, 0, RESTART_PULSE_BITS * gm.SPS)
    channel = 0.3 + 2 * np.pi * (DOPPLER_OFFSET * smp + RESTART_PULSE * pulse)
    x = x * np.exp(1j * channel) * AMP_CLEAN
    xi = np.round(x.real).astype(int)
    xq = np.round(x.imag).astype(int)
    flags = strobes(n)
    mode = np.ones(n, int)
    mode[:start] = 0
    gear = mode.copy()
    phases, out_flags, _, devs = lm.run_closed(cfg, xi, xq, flags, mode, gear)
    write_loop(os.path.join(out, "loop_restart.txt"), xi, xq, flags, phases, out_flags, mode, gear)
    early = flagged_bits(out_flags, RESTART_PULL_BITS, RESTART_QUIET_BITS)
    late = flagged_bits(out_flags, RESTART_QUIET_BITS, RESTART_BITS)

    # the same run through a detector that never restarts in warm-up
    _, plain_flags, _, _ = lm.run_closed(cfg, xi, xq, flags, mode, gear, restart=False)
    plain_late = flagged_bits(plain_flags, RESTART_QUIET_BITS, RESTART_BITS)
    print(f"loop_restart: {early} flagged bits up to bit {RESTART_QUIET_BITS} and {late} after, "
          f"peak deviation {peak_degrees(devs, RESTART_QUIET_BITS, RESTART_BITS):.1f} deg after; "
          f"without the warm-up restart {plain_late} flagged bits after")
    assert early > 0 and late == 0, "transient after the restart not flagged, or flagged too long"
    assert plain_late > 0, "run does not show the transient held in the reference"


PARITY_BITS = 2400
PARITY_PULL_BITS = 800
PARITY_EBN0 = 5.0
PARITY_ENVELOPE = 0.6  # share of the AGC level that is signal at 5 dB and 5.625 samples per bit
PARITY_LOCK_BY = 400  # bits


def parity_loop(out, rng, cfg_loop):
    """Pull-in at 5 dB with the every-sample detector, settling with the arms swapped. The
    locked contrast is then about 0.15, so the arm parity must move on a contrast that small
    or carrier lock is never declared. Default lock settings, 100 Hz residual at 1 Mbit/s."""
    kd = PARITY_ENVELOPE * KD_CLEAN
    cfg = geared_config(cfg_loop.taps, 0.002, kd, 32, 16)
    write_cfg(os.path.join(out, "cfg_parity.txt"), cfg)
    _, x = gm.gmsk(PARITY_BITS, rng, PARITY_EBN0)
    n = x.size
    smp = np.arange(n)
    channel = 0.3 + np.pi / 2 + 2 * np.pi * 100 / 4e6 * smp
    x = x * np.exp(1j * channel) * AMP_CLEAN * PARITY_ENVELOPE
    xi = np.clip(np.round(x.real), -32768, 32767).astype(int)
    xq = np.clip(np.round(x.imag), -32768, 32767).astype(int)
    flags = strobes(n)
    mode = np.ones(n, int)
    mode[:PARITY_PULL_BITS * gm.SPS] = 0
    gear = mode.copy()
    locks = []
    phases, out_flags, _, _ = lm.run_closed(cfg, xi, xq, flags, mode, gear, locks)
    write_loop(os.path.join(out, "loop_parity.txt"), xi, xq, flags, phases, out_flags, mode, gear)
    locks = np.array(locks)
    first = int(np.argmax(locks)) if locks.any() else -1
    flips = int(np.sum((out_flags >> cm.F_STROBE & 1) & (out_flags >> cm.F_PARITY & 1)))
    print(f"loop_parity: arms swapped at 5 dB, {flips} parity-flagged bits, first lock at bit "
          f"{first}, locked on {100 * locks[PARITY_LOCK_BY:].mean():.0f} % of the bits after")
    assert 0 <= first < PARITY_LOCK_BY and locks[PARITY_LOCK_BY:].all(), \
        "no carrier lock at 5 dB with the arms swapped"



PULL_BITS = 1000  # the PULLIN timeout at 1 Mbit/s
PULL_EBN0 = 10.0
PULL_ENVELOPE = 0.8  # share of the AGC level that is signal at 10 dB
PULL_CASES = ((500, 0.3), (1000, 0.7), (-1000, -0.5))  # residual at 1 Mbit/s in Hz, channel phase
PULL_CHECK_BITS = 400  # settled stretch at the end of the run
PULL_FREQ_TOL = 150  # Hz of mean loop frequency error over that stretch
PULL_SPAN_TOL = 60  # degrees the phase error may wander over it, short of a slip


def pull_loops(out, rng, cfg_loop):
    """Pull-in from reset with the every-sample detector and the suggested pull-in gains on
    residuals of 500 Hz and 1 kHz at 1 Mbit/s and 10 dB. At the end of the PULLIN timeout the loop
    frequency must match the residual and the phase error must have stopped slipping."""
    kd = PULL_ENVELOPE * KD_CLEAN
    cfg = geared_config(cfg_loop.taps, lg.PULL_BL_T, kd, 32, 16)
    write_cfg(os.path.join(out, "cfg_pull.txt"), cfg)
    for k, (offset, phase) in enumerate(PULL_CASES):
        _, x = gm.gmsk(PULL_BITS, rng, PULL_EBN0)
        n = x.size
        smp = np.arange(n)
        channel = phase + 2 * np.pi * offset / 4e6 * smp
        x = x * np.exp(1j * channel) * AMP_CLEAN * PULL_ENVELOPE
        xi = np.clip(np.round(x.real), -32768, 32767).astype(int)
        xq = np.clip(np.round(x.imag), -32768, 32767).astype(int)
        flags = strobes(n)
        mode = np.zeros(n, int)
        gear = np.zeros(n, int)
        phases, out_flags, _, _ = lm.run_closed(cfg, xi, xq, flags, mode, gear)
        write_loop(os.path.join(out, f"loop_pull{k}.txt"), xi, xq, flags, phases, out_flags, mode, gear)
        # the every-sample detector settles on any multiple of 90 degrees
        err = np.unwrap(4 * (channel - 2 * np.pi * phases / 2 ** 32)) / 4
        tail = err[n - PULL_CHECK_BITS * gm.SPS:]
        slope = np.polyfit(np.arange(tail.size), tail, 1)[0]
        freq_err = slope / (2 * np.pi) * 4e6
        span = np.degrees(tail.max() - tail.min())
        print(f"loop_pull{k}: {offset} Hz at 1 Mbit/s, {PULL_EBN0:.0f} dB, gains {cfg.kp_pull} "
              f"{cfg.ki_pull}: loop frequency error {freq_err:.0f} Hz and phase span {span:.1f} deg "
              f"over the last {PULL_CHECK_BITS} bits")
        assert abs(freq_err) < PULL_FREQ_TOL and span < PULL_SPAN_TOL, \
            f"every-sample pull-in does not settle on {offset} Hz at 1 Mbit/s"



HOLD_LOCKED_BITS = 1200  # track before the dropout
HOLD_RUNS = (("loop_hold_clean", 10e6, 0.0), ("loop_hold_move", 4e6, 5e3))  # rate, carrier move
HOLD_DROP_SECONDS = 100e-6
HOLD_AFTER_BITS = 2000
HOLD_SETTLE_BITS = 800  # relocked from here on
HOLD_FREQ_TOL = 200  # Hz


def hold_run(rng, cfg, rate, move, hold_all=False, run_in_dropout=False, resume=True):
    """Track, then HOLD over a 100 us dropout of noise alone, in which the carrier moves by move
    Hz, and HOLD on after it. Returns the run and its stimulus."""
    drop_bits = int(HOLD_DROP_SECONDS * rate)
    _, x = gm.gmsk(HOLD_LOCKED_BITS + drop_bits + HOLD_AFTER_BITS, rng, 20.0)
    n = x.size
    drop = slice(HOLD_LOCKED_BITS * gm.SPS, (HOLD_LOCKED_BITS + drop_bits) * gm.SPS)
    offset = np.zeros(n)
    offset[drop] = move * np.arange(drop.stop - drop.start) / (drop.stop - drop.start)
    offset[drop.stop:] = move
    channel = 0.3 + 2 * np.pi * np.cumsum(offset) / (gm.SPS * rate)
    x = x * np.exp(1j * channel) * AMP_CLEAN
    x[drop] = AMP_CLEAN * (rng.standard_normal(drop.stop - drop.start) +
                           1j * rng.standard_normal(drop.stop - drop.start)) / np.sqrt(2)
    xi = np.round(x.real).astype(int)
    xq = np.round(x.imag).astype(int)
    present = np.ones(n, int)
    present[drop] = 0
    if hold_all:
        present[drop.start:] = 0
    flags = strobes(n) | (present << cm.F_PRESENT)
    freeze = np.zeros(n, int)
    if not run_in_dropout:
        freeze[drop.start:] = 1
    corrs, locks = [], []
    phases, out_flags, nco, devs = lm.run_closed(cfg, xi, xq, flags, locks=locks, freeze=freeze,
                                                 corrs=corrs, resume=resume)
    err = np.angle(np.exp(1j * (channel - 2 * np.pi * phases / 2 ** 32)))
    err = np.angle(np.exp(4j * err)) / 4
    return dict(xi=xi, xq=xq, flags=flags, freeze=freeze, phases=phases, out_flags=out_flags,
                nco=nco, devs=devs, err=err, drop=drop, locks=np.array(locks), corrs=corrs,
                settled=drop.stop // gm.SPS + HOLD_SETTLE_BITS, bits=n // gm.SPS)


def hold_loops(out, rng, cfg_loop):
    """HOLD over a 100 us dropout with the default track loop: the loop must coast where the
    signal is absent, relock in HOLD with the track gains on a carrier that moved by 5 kHz at
    4 Mbit/s, and raise no excursion or parity change on a clean dropout at 10 Mbit/s."""
    kp, ki = lg.design(0.005, KD_CLEAN)
    on, off = lock_levels(cfg_loop.taps)
    cfg = cm.Config(cfg_loop.taps, (0, 0), (0, 0), lg.to_gain(kp), lg.to_gain(ki), (0, 0), 0, 6, on,
                    off, EXC_THRESH, EXC_SHIFT)
    write_cfg(os.path.join(out, "cfg_hold.txt"), cfg)
    for name, rate, move in HOLD_RUNS:
        state = rng.bit_generator.state
        run = hold_run(rng, cfg, rate, move)
        write_loop(os.path.join(out, f"{name}.txt"), run["xi"], run["xq"], run["flags"], run["phases"],
                   run["out_flags"], freeze=run["freeze"])
        drop = run["drop"]

        # the NCO coasts on the words held at the start of the dropout
        delay = lm.LOOP_DELAY + lm.GROUP_DELAY
        coast = [run["corrs"][k] for k in range(drop.start, drop.stop)]
        assert all(c == (0, 0, 0) for c in coast[delay:]), "loop runs on an absent signal"

        # relock and frequency after the dropout
        tail = run["err"][run["settled"] * gm.SPS:]
        span = np.degrees(np.ptp(tail))
        freq = run["nco"].freq / 2 ** 56 * gm.SPS * rate
        strobe_flags = run["out_flags"][run["out_flags"] >> cm.F_STROBE & 1 == 1]
        exc = int(np.sum(strobe_flags >> cm.F_EXC & 1))
        par = int(np.sum(strobe_flags >> cm.F_PARITY & 1))
        late = flagged_bits(run["out_flags"], run["settled"], run["bits"])
        print(f"{name}: {rate / 1e6:.0f} Mbit/s, {move:.0f} Hz over the dropout, loop frequency "
              f"{freq:.0f} Hz at the end, phase error span {span:.1f} deg over the last "
              f"{run['bits'] - run['settled']} bits, lock {run['locks'][-1]}, {exc} excursion and "
              f"{par} parity-flagged bits")
        assert abs(freq - move) < HOLD_FREQ_TOL and span < 30 and run["locks"][-1], \
            "loop does not relock in HOLD"
        assert late == 0, "excursion flagged after the relock has settled"
        if move == 0:
            assert exc == 0 and par == 0, "clean dropout raises an excursion or a parity change"
        else:
            # HOLD that stops the loop throughout cannot follow the moved carrier.
            rng.bit_generator.state = state
            held = hold_run(rng, cfg, rate, move, hold_all=True)
            print(f"{name}: with the loop stopped for all of HOLD, lock {held['locks'][-1]} at the end")
            assert not held["locks"][-1], "the moved carrier does not test the relock"

            # References kept through the return hold the relock in their slope.
            rng.bit_generator.state = state
            kept = hold_run(rng, cfg, rate, move, resume=False)
            kept_late = flagged_bits(kept["out_flags"], kept["settled"], kept["bits"])
            print(f"{name}: without the restart on the return, {kept_late} bits flagged after the "
                  f"relock has settled")
            assert kept_late > 0, "the relock does not test the restart on the return"


if __name__ == "__main__":
    main()
