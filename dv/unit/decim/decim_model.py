import numpy as np

import decim_coef

FE_W = 16
CIC_ACC_W = 28


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def cic(samples, rlog2, order=decim_coef.CIC_ORDER):
    """samples: list of (i, q, ovr). Integrators add the previous stage's old value."""
    ratio = 1 << rlog2
    shift = order * rlog2
    integ = [[0] * order, [0] * order]
    delay = [[0] * order, [0] * order]
    span = [0] * order
    group = 0
    count = 0
    fill = 0
    out = []
    for i, q, ovr in samples:
        for rail, value in enumerate((i, q)):
            old = integ[rail][:]
            integ[rail][0] = wrap(old[0] + value, CIC_ACC_W)
            for k in range(1, order):
                integ[rail][k] = wrap(old[k] + old[k - 1], CIC_ACC_W)
        group |= ovr
        count += 1
        if count < ratio:
            continue
        count = 0
        flags = group
        for s in span:
            flags |= s
        span = [group] + span[:-1]
        group = 0
        result = []
        for rail in range(2):
            c = integ[rail][order - 1]
            for k in range(order):
                c, delay[rail][k] = wrap(c - delay[rail][k], CIC_ACC_W), c
            rounded = wrap(c + (1 << (shift - 1)), CIC_ACC_W) >> shift
            result.append(wrap(rounded, FE_W))
        if fill < order:
            fill += 1
            continue
        out.append((result[0], result[1], flags))
    return out


def halfband(samples, coef_half):
    """coef_half: centre tap first. Fires on every second input once the line is full."""
    half = len(coef_half) - 1
    taps = 2 * half + 1
    frac = decim_coef.COEF_FRAC
    line = [(0, 0, 0)] * taps
    fill = 0
    phase = 0
    out = []
    for smp in samples:
        line = [smp] + line[:-1]
        fill = min(fill + 1, taps)
        fire = phase == 1 and fill == taps
        phase ^= 1
        if not fire:
            continue
        result = []
        for rail in range(2):
            acc = int(coef_half[0]) * line[half][rail]
            for k in range(1, half + 1):
                acc += int(coef_half[k]) * (line[half - k][rail] + line[half + k][rail])
            acc += 1 << (frac - 1)
            result.append(saturate(acc >> frac, FE_W))
        flags = 0
        for s in line:
            flags |= s[2]
        out.append((result[0], result[1], flags))
    return out


def hb1_half():
    h = decim_coef.hb1()
    return h[len(h) // 2:]


def hb2_half(select):
    h = decim_coef.hb2(select)
    return h[len(h) // 2:]


def decimate(samples, dlog2):
    """Whole chain for one D, starting from a flushed state."""
    data = list(samples)
    if dlog2 == 0:
        return data
    if dlog2 >= 3:
        data = cic(data, dlog2 - 2)
    if dlog2 >= 2:
        data = halfband(data, hb1_half())
    return halfband(data, hb2_half(dlog2 - 2 if dlog2 >= 3 else 0))


def chain_response(dlog2, freqs_mhz):
    """Float magnitude of the quantized chain at the given input frequencies."""
    fs = decim_coef.FS_MHZ
    f = np.asarray(freqs_mhz, float) / fs
    mag = np.ones_like(f)
    rate = 1
    if dlog2 >= 3:
        rlog2 = dlog2 - 2
        mag *= decim_coef.cic_response(f, rlog2)
        rate = 1 << rlog2
    if dlog2 >= 2:
        mag *= decim_coef.fir_response(decim_coef.hb1() / 2**decim_coef.COEF_FRAC, f * rate)
        rate *= 2
    if dlog2 >= 1:
        sel = dlog2 - 2 if dlog2 >= 3 else 0
        mag *= decim_coef.fir_response(decim_coef.hb2(sel) / 2**decim_coef.COEF_FRAC, f * rate)
    return mag
