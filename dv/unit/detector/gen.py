#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "carrier"))
import detector_model as dm  # noqa: E402
import gmsk_model as gm  # noqa: E402

SEED = 5
RMS = 4096
EV_NONE, EV_RESET, EV_CLEAR, EV_LOAD, EV_NEXT_CFG, EV_FIRST_CFG = range(6)
W_OUTER = int(round(-0.0859984 * 2 ** 14))
W_CENTRE = int(round(1.0116342 * 2 ** 14))
ZERO_BITS = (6100, 6350)
ABSENT_BITS = (3000, 3400)  # the dropout, where presence is low
FREEZE_BITS = (2900, 3600)  # HOLD around it
TAIL_SIGNAL_BITS = 1000  # at 12 dB after the main stream
TAIL_NOISE_BITS = 3000  # then noise alone, with presence low
UNSEEN_BITS = ((0, 150), (900, 1000))  # presence low on the signal before any present bit
CONST_BITS = (6400, 6500)
BLANK_BITS = 3000  # exact zeros in the model check
BLANK_COVER = 1000  # bits from the start of the zeros that lowq must cover without a break


def write_cfg(path, c):
    with open(path, "w") as f:
        f.write(" ".join(str(v & 0xFFFF) for v in (*c.w, c.q_thresh, c.shift, c.soft_fixed, c.floor, c.hyst,
                                                   c.window)) + "\n")


def c0_stream(rng, nbits, regions):
    """C0 output of AGC-normalized GMSK. regions: list of (first bit, Eb/N0 dB or None for dropout)."""
    d, x = gm.gmsk(nbits, rng)
    noise = (rng.standard_normal(x.size) + 1j * rng.standard_normal(x.size)) / np.sqrt(2)
    y = np.zeros(x.size, complex)
    true_ebn0 = np.zeros(nbits)
    bounds = [b for b, _ in regions] + [nbits]
    for (first, ebn0), last in zip(regions, bounds[1:]):
        span = slice(first * 4, last * 4)
        if ebn0 is None:
            y[span] = noise[span] * RMS
            true_ebn0[first:last] = -np.inf
            continue
        n0 = 1 / 10 ** (ebn0 / 10)
        sigma2 = n0 * gm.SPS  # complex noise power per sample for a unit envelope
        amp = RMS / np.sqrt(1 + sigma2)
        y[span] = amp * (x[span] + np.sqrt(sigma2) * noise[span])
        true_ebn0[first:last] = ebn0
    taps = gm.c0_q15() / 32768
    c = np.convolve(y, taps)[: x.size]
    ci = np.clip(np.round(c.real), -32768, 32767).astype(int)
    cq = np.clip(np.round(c.imag), -32768, 32767).astype(int)
    return d, ci, cq, true_ebn0


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)

    cfgs = [dm.DetConfig(W_OUTER, W_CENTRE, W_OUTER, 154, 8, 0),
            dm.DetConfig(0, 1 << 14, 0, 154, 8, 0, floor=72, hyst=24, window=5),
            dm.DetConfig(W_OUTER, W_CENTRE, W_OUTER, 128, 7, 1, floor=0, hyst=16, window=7)]
    for k, c in enumerate(cfgs):
        write_cfg(os.path.join(out, f"cfg{k}.txt"), c)

    nbits = 6600
    regions = [(0, 8.0), (1200, 10.0), (2400, 5.0), (3000, None), (3400, 5.0), (4200, -3.0), (4700, 7.0),
               (5600, -3.0), (6000, 7.0)]
    d, ci, cq, true_ebn0 = c0_stream(rng, nbits, regions)
    # exact zeros and then a constant input inside the last 7 dB stretch
    ci[4 * ZERO_BITS[0]:4 * ZERO_BITS[1]] = 0
    cq[4 * ZERO_BITS[0]:4 * ZERO_BITS[1]] = 0
    ci[4 * CONST_BITS[0]:4 * CONST_BITS[1]] = 5000
    cq[4 * CONST_BITS[0]:4 * CONST_BITS[1]] = -3000
    # The signal then ends in noise of the same level, several times longer than the amplitude
    # test's hold. It has its own draws, so the stream before it is unchanged.
    tail_rng = np.random.default_rng(SEED + 2)
    _, tail_i, tail_q, _ = c0_stream(tail_rng, TAIL_SIGNAL_BITS + TAIL_NOISE_BITS,
                                     [(0, 12.0), (TAIL_SIGNAL_BITS, None)])
    # The same again with the signal-to-noise test off (third configuration), where only the
    # present flag can cover the noise once the amplitude test has stopped.
    last_rng = np.random.default_rng(SEED + 3)
    _, last_i, last_q, _ = c0_stream(last_rng, TAIL_SIGNAL_BITS + TAIL_NOISE_BITS,
                                     [(0, 12.0), (TAIL_SIGNAL_BITS, None)])
    main_n = ci.size
    tail_start = main_n + 4 * TAIL_SIGNAL_BITS
    last_n = main_n + tail_i.size
    last_start = last_n + 4 * TAIL_SIGNAL_BITS
    ci = np.concatenate([ci, tail_i, last_i])
    cq = np.concatenate([cq, tail_q, last_q])
    n = ci.size
    idx = np.arange(n)

    def draw(make):
        return np.concatenate([make(rng, main_n), make(tail_rng, last_n - main_n),
                               make(last_rng, n - last_n)])

    flags = np.zeros(n, int)
    strobe = (idx >= 20) & ((idx - 20) % 4 == 0)
    flags |= strobe << dm.F_STROBE
    flags |= (strobe & (((idx - 20) // 4) % 2 == 0)) << dm.F_ARM
    flags |= draw(lambda g, k: g.random(k) < 0.002) << 0  # ovr
    flags |= draw(lambda g, k: g.random(k) < 0.002) << 11  # excursion
    flags |= draw(lambda g, k: g.random(k) < 0.2) << 3  # dlv
    flags[4 * 1800 + 3] |= 1 << 2  # epoch
    flags[main_n + 4 * 100 + 3] |= 1 << 2  # epoch back to the first configuration
    present = ((idx < 4 * ABSENT_BITS[0]) | (idx >= 4 * ABSENT_BITS[1])) & (idx < tail_start)
    present |= (idx >= last_n) & (idx < last_start)
    for first, last in UNSEEN_BITS:
        present &= (idx < 4 * first) | (idx >= 4 * last)
    flags |= present << dm.F_PRESENT
    parity_rng = np.random.default_rng(SEED + 1)  # keeps the draws of the other checks
    flags |= (parity_rng.random(n) < np.where(present, 0.003, 0.02)) << dm.F_PARITY
    freeze = ((idx >= 4 * FREEZE_BITS[0]) & (idx < 4 * FREEZE_BITS[1])).astype(int)

    events = {4 * 900 + 1: EV_RESET, 4 * 1700: EV_NEXT_CFG, 4 * 2000 + 2: EV_CLEAR, 4 * 5000: EV_LOAD,
              main_n: EV_FIRST_CFG, last_n: EV_LOAD}
    gaps = np.where(draw(lambda g, k: g.random(k)) < 0.5, 0, draw(lambda g, k: g.integers(1, 4, k)))
    for s, ev in events.items():
        gaps[s] = 0 if ev == EV_RESET else 40

    model = dm.Detector(cfgs[0])
    unfrozen = dm.Detector(cfgs[0])  # the same stream without the freeze
    # and without the present rule, or with it but not waiting for a present bit
    variants = {rule: dm.Detector(cfgs[0], present_rule=rule) for rule in ("off", "always")}
    changed = 0
    differ = {rule: [] for rule in variants}  # (seen, present) of the bits where a variant differs
    tests_alone = []  # (stream part, present, seen, lowq without the present rule) of every bit
    rcfg = cfgs[0]
    seg = 0
    bits = []
    ebn0_checks = []
    stats = []  # (bit index, soft, low flag) for the accuracy checks
    with open(os.path.join(out, "stim.txt"), "w") as f:
        for k in range(n):
            ev = events.get(k, EV_NONE)
            if ev in (EV_CLEAR, EV_LOAD):
                ebn0_checks.append(f"{seg} {model.ebn0}")
            if ev in (EV_RESET, EV_CLEAR):
                seg += 1
            for m in (model, unfrozen, *variants.values()):
                if ev == EV_RESET:
                    m.reset(rcfg)
                elif ev == EV_CLEAR:
                    m.clear()
                elif ev == EV_LOAD:
                    m.cfg = cfgs[2]
            if ev == EV_NEXT_CFG:
                rcfg = cfgs[1]
            elif ev == EV_FIRST_CFG:
                rcfg = cfgs[0]
            elif ev == EV_LOAD:
                rcfg = cfgs[2]
            f.write(f"{gaps[k]} {ev} {ci[k] & 0xFFFF} {cq[k] & 0xFFFF} {flags[k] | freeze[k] << 13}\n")
            new_cfg = rcfg if flags[k] >> 2 & 1 else None
            plain = unfrozen.step(int(ci[k]), int(cq[k]), int(flags[k]), new_cfg)
            other = {rule: m.step(int(ci[k]), int(cq[k]), int(flags[k]), new_cfg, int(freeze[k]))
                     for rule, m in variants.items()}
            # stream part of the bit centre, which lies 8 samples and the bit delay back
            centre = k - dm.SPACING - 4 * dm.DELAY
            part = 0 if centre < main_n else 1 if centre < last_n else 2
            if any(4 * first <= centre < 4 * last for first, last in UNSEEN_BITS):
                part = -1
            out_bits = model.step(int(ci[k]), int(cq[k]), int(flags[k]), new_cfg, int(freeze[k]))
            for j, ((soft, bf), (_, plain_bf)) in enumerate(zip(out_bits, plain)):
                bits.append(f"{seg} {soft & 0xF} {bf}")
                stats.append((soft, bf >> dm.F_LOWQ & 1))
                changed += bf != plain_bf
                here = bf >> dm.F_PRESENT & 1
                if not here and model.out_seen:
                    assert bf >> dm.F_LOWQ & 1, "a bit without signal after a present bit lacks lowq"
                for rule, alt in other.items():
                    if alt[j][1] != bf:
                        differ[rule].append((model.out_seen, here))
                tests_alone.append((part, here, model.out_seen, other["off"][j][1] >> dm.F_LOWQ & 1))
    ebn0_checks.append(f"{seg} {model.ebn0}")
    # Each epoch sample sits between strobes and must still reach exactly one bit.
    epoch_bits = sum(int(b.split()[2]) >> 2 & 1 for b in bits)
    assert epoch_bits == 2, f"{epoch_bits} epoch bits where 2 belong"
    with open(os.path.join(out, "exp_bits.txt"), "w") as f:
        f.write(f"{len(bits)}\n" + "\n".join(bits) + "\n")
    with open(os.path.join(out, "exp_ebn0.txt"), "w") as f:
        f.write(f"{len(ebn0_checks)}\n" + "\n".join(ebn0_checks) + "\n")
    # With the default configuration the two tests alone flag every bit of the dropout and of
    # the noise after the signal.
    covered = [low for part, here, _, low in tests_alone if part in (0, 1) and not here]
    assert len(covered) > TAIL_NOISE_BITS, f"only {len(covered)} bits without signal"
    assert all(covered), "the two tests miss noise bits of the default configuration"
    # With the signal-to-noise test off they leave noise bits that only the present rule flags, and
    # bits without present before any present bit must be left alone.
    rule_only = differ["off"]
    assert rule_only and all(seen and not here for seen, here in rule_only), "present rule not seen"
    late = sum(1 for part, here, _, low in tests_alone if part == 2 and not here and not low)
    assert late > 1000, f"only {late} noise bits left to the present rule"
    early = differ["always"]
    assert early and all(not seen and not here for seen, here in early), "present wait not seen"
    # Parity flags on samples without signal in HOLD must reach some bits unless frozen.
    assert changed > 0, "the parity freeze changes no expected bit"
    print(f"detector gen: {n} samples, {len(bits)} bits, {len(covered)} without signal in the default "
          f"configuration, {changed} changed by the parity freeze, {len(rule_only)} flagged by the "
          f"present rule alone ({late} of them noise with the signal-to-noise test off), {len(early)} "
          f"left unflagged before the first present bit")
    accuracy(rng)


def strobe_flags(k):
    """Flags of sample k: a strobe on every fourth sample from 20 on, the arm alternating."""
    if k < 20 or (k - 20) % 4 != 0:
        return 0
    return 1 << dm.F_STROBE | (((k - 20) // 4) % 2 == 0) << dm.F_ARM


def lowq_bits(cfg, ci, cq):
    """lowq of every output bit of the detector model."""
    model = dm.Detector(cfg)
    low = []
    for k in range(ci.size):
        for _, bf in model.step(int(ci[k]), int(cq[k]), strobe_flags(k)):
            low.append(bf >> dm.F_LOWQ & 1)
    return np.array(low)


def accuracy(rng):
    """Model-level checks: sign convention, Eb/N0 estimate and the quality flag on a dropout."""
    cfg = dm.DetConfig(W_OUTER, W_CENTRE, W_OUTER, 154, 8, 0)
    print(f"{'Eb/N0 dB':>9} {'estimate dB':>12} {'BER':>9}")
    for ebn0 in (5.0, 7.0, 10.0):
        nbits = 4000
        d, ci, cq, _ = c0_stream(rng, nbits, [(0, ebn0)])
        model = dm.Detector(cfg)
        softs = []
        est = []
        for k in range(ci.size):
            for soft, _ in model.step(int(ci[k]), int(cq[k]), strobe_flags(k)):
                softs.append(soft)
                est.append(model.ebn0)
        softs = np.array(softs)
        bits = np.where(softs < 0, -1, 1)
        ref = d[: bits.size]
        ber = np.mean(bits[1000:] != ref[1000:])
        est_db = 10 * np.log10(np.mean(est[1000:]) / 256)
        print(f"{ebn0:9.1f} {est_db:12.2f} {ber:9.5f}")
        assert ber < 0.02, "decisions do not follow d[k]"
        assert abs(est_db - ebn0) < 1.5, "Eb/N0 estimate off by more than 1.5 dB"
    # dropout of 400 bits at 5 dB
    low, _ = flagged(rng, cfg, 3000, [(0, 5.0), (1500, None), (1900, 5.0)])
    inside = low[1500:1900].mean()
    late = np.nonzero(low[1900:2400])[0]
    release = late[-1] + 1 if late.size else 0
    outside = np.concatenate([low[600:1450], low[1900 + release:]]).mean()
    print(f"lowq on dropout bits {inside:.3f}, on good bits {outside:.4f}, "
          f"{release} bits after the dropout")
    assert inside == 1.0 and outside == 0.0, "quality flag misses the dropout"
    assert release <= 16 + 4 * 64, "signal-to-noise flag holds too long after a dropout"
    blanked(rng, cfg)
    fades(rng)


def blanked(rng, cfg):
    """Exact zeros at 5 dB: lowq must start by the first zero bit and cover the first BLANK_COVER
    bits, and the signal after the zeros must be judged good again."""
    d, ci, cq, _ = c0_stream(rng, 2000 + BLANK_BITS + 2000, [(0, 5.0)])
    ci[4 * 2000:4 * (2000 + BLANK_BITS)] = 0
    cq[4 * 2000:4 * (2000 + BLANK_BITS)] = 0
    low = lowq_bits(cfg, ci, cq)
    zeros = low[2000:2000 + BLANK_BITS]
    cover = int(np.argmin(zeros)) if not zeros.all() else BLANK_BITS
    after = low[2000 + BLANK_BITS:]
    last = np.nonzero(after)[0]
    release = int(last[-1]) + 1 if last.size else 0
    print(f"exact zeros for {BLANK_BITS} bits at 5 dB: lowq from the first zero bit for {cover} bits, "
          f"good bits flagged after the zeros {release}")
    assert cover >= BLANK_COVER, "quality flag does not cover the start of exact zeros"
    assert release < 1000, "quality flag does not clear after exact zeros"


def flagged(rng, cfg, nbits, regions):
    """lowq of every output bit (output bit j is input bit j) and the true Eb/N0 per bit."""
    d, ci, cq, truth = c0_stream(rng, nbits, regions)
    low = lowq_bits(cfg, ci, cq)
    return low, truth[:len(low)]


def fade_regions(start_db, depth_db, first, ramp, hold, step=8):
    """Raised-cosine fade of the Eb/N0 in steps of a few bits, for an AGC that follows it."""
    regions = [(0, start_db)]
    edges = np.arange(0, ramp, step)
    for k in edges:
        regions.append((first + k, start_db - depth_db * (0.5 - 0.5 * np.cos(np.pi * k / ramp))))
    regions.append((first + ramp, start_db - depth_db))
    for k in edges:
        regions.append((first + ramp + hold + k,
                        start_db - depth_db * (0.5 + 0.5 * np.cos(np.pi * k / ramp))))
    regions.append((first + 2 * ramp + hold, start_db))
    return regions


def run_length(mask):
    """Bits of the stretch where mask holds, up to and including each bit."""
    out = np.zeros(mask.size, int)
    count = 0
    for k, m in enumerate(mask):
        count = count + 1 if m else 0
        out[k] = count
    return out


def fades(rng):
    """Signal-to-noise test alone (amplitude test off) on steady signals and on fades. A bit must be
    flagged once the residual Eb/N0 has been at or below -3 dB for 64 bits, and must not be flagged
    when it is at or above 6 dB from 192 bits before the bit to 32 bits after it."""
    cfg = dm.DetConfig(W_OUTER, W_CENTRE, W_OUTER, 0, 8, 0)
    low, _ = flagged(rng, cfg, 20000, [(0, 5.0)])
    print(f"steady 5 dB: {int(low[300:].sum())} of {low.size - 300} bits flagged")
    assert low[300:].sum() == 0, "a steady 5 dB signal is flagged"
    print(f"{'from dB':>8} {'depth dB':>9} {'ramp':>5} {'hold':>5} {'under':>6} {'missed':>7} {'clear':>6} "
          f"{'wrong':>6}")
    for start, depth, ramp, hold in ((12.0, 20.0, 600, 1000), (12.0, 20.0, 8, 1000), (9.0, 12.0, 150, 300),
                                     (15.0, 6.0, 600, 1000), (15.0, 6.0, 8, 1000)):
        nbits = 1500 + 2 * ramp + hold
        low, truth = flagged(rng, cfg, nbits, fade_regions(start, depth, 500, ramp, hold))
        under = run_length(truth <= -3.0) >= 64
        clear = (run_length(truth >= 6.0) >= 192) & (run_length((truth >= 6.0)[::-1])[::-1] >= 33)
        clear[:300] = False
        missed = int((under & (low == 0)).sum())
        wrong = int((clear & (low == 1)).sum())
        print(f"{start:8.1f} {depth:9.1f} {ramp:5d} {hold:5d} {int(under.sum()):6d} {missed:7d} "
              f"{int(clear.sum()):6d} {wrong:6d}")
        assert missed == 0, "a deep fade is not flagged"
        assert wrong == 0, "bits well above the floor are flagged"

if __name__ == "__main__":
    main()
