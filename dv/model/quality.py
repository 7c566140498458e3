import numpy as np
from scipy.special import erfc
from scipy.stats import poisson

import channel

# FLOAT MODEL BER
# make model-yardstick at 10 Mbps, 200 kHz and 3 kHz/s (Eb/N0 in dB, BER)
YARDSTICK = ((5.0, 1.37e-2), (6.0, 3.84e-3), (7.0, 1.43e-3), (8.0, 4.2e-4))
# Q(sqrt(2·ALPHA·Eb/N0)) through the 6 to 8 dB points, and through the 5 dB point below it
ALPHA = 0.885
ALPHA_LOW = 0.77

# ERROR BOUND OF A GOOD FRAME
MARGIN_DB = 1.0  # the model is evaluated this far below the channel's Eb/N0
FALSE_ALARM = 1e-6  # chance per frame that a design as good as the model exceeds the bound
BURST_TAIL_S = 2e-6  # AGC recovery after a saturation burst
JUMP_BITS = 64  # bits after a phase jump before the carrier loop settles

# FADE FLAG RULE
# QUAL_CFG reset values: floor 67/32 (0.4 dB), cleared at 83/32 (3 dB), averaged over 2^6 bits
FADE_FLOOR_DB = 0.4
FADE_CLEAR_DB = 3.0
FADE_BITS = 64


def ber(ebn0_db):
    """Float model BER at an Eb/N0, 0.5 where the signal is gone."""
    x = np.atleast_1d(np.asarray(ebn0_db, dtype=float))
    out = np.full(x.shape, 0.5)
    live = np.isfinite(x)
    gamma = 10.0 ** (x[live] / 10.0)
    alpha = np.where(x[live] < YARDSTICK[0][0], ALPHA_LOW, ALPHA)
    p = 0.5 * erfc(np.sqrt(alpha * gamma))
    table_db = [row[0] for row in YARDSTICK]
    table = np.exp(np.interp(x[live], table_db, np.log([row[1] for row in YARDSTICK])))
    inside = (x[live] >= table_db[0]) & (x[live] <= table_db[-1])
    p = np.where(inside, np.maximum(p, table), p)
    out[live] = np.minimum(p, 0.5)
    return out


def residual_db(case, chan, t, fades_only=False):
    """Eb/N0 of the bits centred at times t after fades and dropouts."""
    t = np.asarray(t, dtype=float)
    if fades_only:
        g = np.ones_like(t)
        for fade in case.get("fades", []):
            depth = 1.0 - 10.0 ** (-fade["depth_db"] / 20.0)
            g *= 1.0 - depth * channel._raised_cosine(t, fade["at_us"] * 1e-6, fade["length_us"] * 1e-6,
                                                      fade.get("ramp_us", 10.0) * 1e-6)
    else:
        g = chan.gain(t)
    with np.errstate(divide="ignore"):
        return case.get("ebn0_db", 100.0) + 20.0 * np.log10(g)


def bit_error_odds(case, chan, t):
    """Model error probability of each bit, with the margin, bursts and phase jumps."""
    t = np.asarray(t, dtype=float)
    p = ber(residual_db(case, chan, t) - MARGIN_DB)
    for b in case.get("bursts", []):
        start = b["at_us"] * 1e-6
        p[(t >= start) & (t < start + b["length_us"] * 1e-6 + BURST_TAIL_S)] = 0.5
    for j in case.get("phase_jumps", []):
        at = j["at_us"] * 1e-6
        p[(t >= at) & (t < at + JUMP_BITS / case["rate_bps"])] = 0.5
    return p


def frame_limit(case, chan, t):
    """Most wrong bits a good frame of bits centred at t may carry."""
    mean = float(np.sum(bit_error_odds(case, chan, t)))
    if mean <= 0.0:
        return 0
    return int(poisson.isf(FALSE_ALARM, mean))


def low_stretches(case, chan, t):
    """Bit ranges [first, last] where the residual stays below the floor for more than FADE_BITS
    bits, without the first FADE_BITS bits of each, which the detector needs to notice it."""
    low = residual_db(case, chan, t, fades_only=True) < FADE_FLOOR_DB
    out = []
    k = 0
    while k < low.size:
        if not low[k]:
            k += 1
            continue
        end = k
        while end + 1 < low.size and low[end + 1]:
            end += 1
        if end - k + 1 > FADE_BITS:
            out.append((k + FADE_BITS, end))
        k = end + 1
    return out


def payload_times(seg, f):
    """Centres of the payload bits of frame f of a segment."""
    first = f * seg.frame_len - seg.start_bit + seg.marker_len
    k = seg.tx_index(first + np.arange(seg.frame_len - seg.marker_len))
    return seg.t_first + k * seg.bit_period
