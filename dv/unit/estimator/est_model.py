import numpy as np

F_CLK = 360e6
CIC_RATIO = 300
F_OUT = F_CLK / CIC_RATIO
SQ_SHIFT = 9
TW_BITS = 15
TW_QUARTER = 1024
NCO_ANGLE_BITS = 8
FFT_UNSCALED = 5
FFT_DW = 20
CIC_W = 33
MEAN_FRAC = 4


# TWIDDLE TABLE
def quarter_table():
    i = np.arange(TW_QUARTER + 1)
    return np.round((2**TW_BITS - 1) * np.sin(np.pi * i / (2 * TW_QUARTER))).astype(np.int64)


QT = quarter_table()


def twiddle(k):
    """cos and sin of 2*pi*k/4096 for integer k (any array shape), as in the ROM."""
    k = np.asarray(k, dtype=np.int64) & 4095
    quad = k >> 10
    r = k & 1023
    a = QT[r]
    b = QT[TW_QUARTER - r]
    c = np.select([quad == 0, quad == 1, quad == 2], [b, -a, -b], a)
    s = np.select([quad == 0, quad == 1, quad == 2], [a, b, -a], -b)
    return c, s


# FRONT: SQUARE, SHIFT, CIC
def front(i_in, q_in, valid, est_shift, dlog2, ovr=None):
    """Per-clock inputs from the first clock after reset. Returns every CIC dump value
    (index j closes input clocks 300j..300j+299), warm-up dumps included. Samples flagged
    ovr count as missing."""
    i_in = np.asarray(i_in, dtype=np.int64)
    q_in = np.asarray(q_in, dtype=np.int64)
    valid = np.asarray(valid, dtype=bool)
    if ovr is not None:
        valid = valid & ~np.asarray(ovr, dtype=bool)
    t = np.arange(len(i_in), dtype=np.int64)
    sq_r = (i_in * i_in - q_in * q_in) >> SQ_SHIFT
    sq_i = (2 * i_in * q_in) >> SQ_SHIFT
    phase = (t * (est_shift & 0xFFFFFFFF)) & 0xFFFFFFFF
    c, s = twiddle((phase >> (32 - NCO_ANGLE_BITS)) << (12 - NCO_ANGLE_BITS))
    y_r = (sq_r * c + sq_i * s) >> TW_BITS
    y_i = (sq_i * c - sq_r * s) >> TW_BITS
    y_r = np.where(valid, y_r, 0)
    y_i = np.where(valid, y_i, 0)
    n_dump = len(i_in) // CIC_RATIO
    out = []
    for y in (y_r, y_i):
        acc1 = np.cumsum(y[: n_dump * CIC_RATIO])
        acc2 = np.cumsum(acc1)
        a2 = np.concatenate(([0, 0], acc2[CIC_RATIO - 1 :: CIC_RATIO]))
        c2 = a2[2:] - 2 * a2[1:-1] + a2[:-2]
        c2 = ((c2 + 2 ** (CIC_W - 1)) & (2**CIC_W - 1)) - 2 ** (CIC_W - 1)
        v = c2 >> (17 - dlog2)
        out.append(np.clip(v, -(2**15), 2**15 - 1))
    return out[0], out[1]


# FFT
def bitrev(x, bits):
    r = np.zeros_like(x)
    for b in range(bits):
        r |= ((x >> b) & 1) << (bits - 1 - b)
    return r


def fft_fixed(x_r, x_i):
    """Memory-based radix-2 DIT FFT, bit-true. Passes 0..4 unscaled, later passes halve."""
    n = len(x_r)
    log2n = n.bit_length() - 1
    idx = bitrev(np.arange(n), log2n)
    a_r = np.asarray(x_r, dtype=np.int64)[idx].copy()
    a_i = np.asarray(x_i, dtype=np.int64)[idx].copy()
    b = np.arange(n // 2)
    for p in range(log2n):
        half = 1 << p
        j = b & (half - 1)
        i0 = ((b >> p) << (p + 1)) | j
        i1 = i0 + half
        c, s = twiddle(j << (11 - p))
        br, bi = a_r[i1], a_i[i1]
        t_r = (br * c + bi * s + (1 << (TW_BITS - 1))) >> TW_BITS
        t_i = (bi * c - br * s + (1 << (TW_BITS - 1))) >> TW_BITS
        u_r, u_i = a_r[i0], a_i[i0]
        o = [u_r + t_r, u_i + t_i, u_r - t_r, u_i - t_i]
        if p >= FFT_UNSCALED:
            o = [(v + 1) >> 1 for v in o]
        lim = 2 ** (FFT_DW - 1)
        for v in o:
            assert v.min() >= -lim and v.max() < lim, "FFT overflow"
        a_r[i0], a_i[i0], a_r[i1], a_i[i1] = o
    return a_r, a_i


# PEAK SEARCH
DROOP_ENTRIES = 64
DROOP_FRAC = 8


def droop_table():
    """Gain that flattens the CIC-shaped noise floor, indexed by |f| / 1.2 MHz in 1/128 steps."""
    x = (np.arange(DROOP_ENTRIES) + 0.5) / (2 * DROOP_ENTRIES)
    shape = sum(np.sinc(x + m) ** 4 for m in range(-4, 5))
    return np.round(2**DROOP_FRAC / np.sqrt(shape)).astype(np.int64)


DT = droop_table()


def droop_index(k, log2n):
    return np.minimum((np.abs(k) << (12 - log2n)) >> 5, DROOP_ENTRIES - 1)


def mag(re, im):
    hi = np.maximum(np.abs(re), np.abs(im))
    lo = np.minimum(np.abs(re), np.abs(im))
    return np.maximum(hi, hi - (hi >> 3) + (lo >> 1))


def half_gain(v):
    """45/64, which brings the noise at half-bin positions to the level of the bins."""
    return ((v >> 1) + (v >> 3)) + ((v >> 4) + (v >> 6))


def peak_search(X_r, X_i, bin_lo, bin_hi, thresh, equalize=True):
    """Returns freq word, peak, mean, valid and the winner position (in half bins)."""
    n = len(X_r)
    log2n = n.bit_length() - 1
    bin_lo = max(bin_lo, 1 - n // 2)
    bin_hi = min(bin_hi, n // 2 - 2)
    if bin_lo > bin_hi:
        return dict(freq=0, peak=0, mean=0, valid=False, pos=0)
    k = np.arange(bin_lo - 1, bin_hi + 2)
    xr, xi = X_r[k % n], X_i[k % n]
    g = DT[droop_index(k, log2n)] if equalize else np.full(len(k), 1 << DROOP_FRAC)
    m = (mag(xr, xi) * g) >> DROOP_FRAC
    h = (half_gain(mag(xr[1:] - xr[:-1], xi[1:] - xi[:-1])) * g[1:]) >> DROOP_FRAC
    # candidates in increasing position: bin lo, half lo+1/2, ..., bin hi
    nb = bin_hi - bin_lo + 1
    cand = np.zeros(2 * nb - 1, dtype=np.int64)
    cand[0::2] = m[1:-1]
    cand[1::2] = h[1 : nb]
    w = int(np.argmax(cand))
    best = int(cand[w])
    # centre bin, the side towards the other bin of the pair, and the pair's distance metric
    if w % 2 == 0:
        centre = w // 2 + 1  # index into m, h[i] is the pair (i, i + 1)
        lower = h[centre - 1] > h[centre]
        dist = h[centre - 1] if lower else h[centre]
    else:
        left = w // 2 + 1
        lower = m[left + 1] > m[left]
        centre = left + 1 if lower else left
        dist = h[left]
    excess = max(int(dist) - int(half_gain(m[centre])), 0)
    frac = 0 if dist == 0 else (excess << 16) // int(dist)
    centre_bin = bin_lo - 1 + centre
    freq = ((centre_bin << 16) + (-frac if lower else frac)) << (16 - log2n)
    freq = ((freq + 2**31) & 0xFFFFFFFF) - 2**31
    total = int(m[1:-1].sum())
    mean = (total << MEAN_FRAC) // nb
    peak = best << MEAN_FRAC
    valid = peak > 0 and peak * 256 >= thresh * mean
    return dict(freq=freq, peak=peak, mean=mean, valid=bool(valid), pos=bin_lo * 2 + w)


def bins_for(n, span_hz=400e3):
    """Search range covering +-span_hz of the squared line, in signed bins."""
    k = int(np.ceil(span_hz / (F_OUT / n)))
    return -k, k


def estimate(window_r, window_i, bin_lo, bin_hi, thresh):
    X_r, X_i = fft_fixed(window_r, window_i)
    return peak_search(X_r, X_i, bin_lo, bin_hi, thresh)


def freq_hz(word):
    return word * 300e3 / 2**31


# SIGNAL SOURCE
def gmsk_phase(bits, os):
    """Unwrapped GMSK (BT = 0.25) phase at os samples per bit."""
    bt = 0.25
    sigma = np.sqrt(np.log(2)) / (2 * np.pi * bt) * os
    span = int(np.ceil(4 * sigma))
    g = np.exp(-0.5 * (np.arange(-span, span + 1) / sigma) ** 2)
    g /= g.sum()
    nrz = np.repeat(2 * bits - 1, os).astype(float)
    freq = np.convolve(nrz, g, mode="same")
    return np.pi / 2 / os * np.cumsum(freq)


def agc_input(rate, dlog2, n_smp, fd, ramp, ebn0_db, seed, signal=True, rms=512.0):
    """Decimated complex samples after the AGC, 12-bit integers, fs = 360/D MS/s."""
    rng = np.random.default_rng(seed)
    fs = F_CLK / 2**dlog2
    sps = fs / rate
    t = np.arange(n_smp) / fs
    if signal:
        os = 32
        nbits = int(np.ceil(n_smp / sps)) + 8
        ph = gmsk_phase(rng.integers(0, 2, nbits), os)
        tt = np.arange(len(ph)) / (os * rate)
        toff = rng.uniform(0, 1 / rate)
        phi = np.interp(t + toff, tt, ph) + rng.uniform(0, 2 * np.pi)
        phi += 2 * np.pi * (fd * t + 0.5 * ramp * t * t)
        s = np.exp(1j * phi)
        sig_pow = 1.0
    else:
        s = np.zeros(n_smp, complex)
        sig_pow = 0.0
    n0 = sps / 10 ** (ebn0_db / 10)
    z = s + np.sqrt(n0 / 2) * (rng.standard_normal(n_smp) + 1j * rng.standard_normal(n_smp))
    z *= rms / np.sqrt(sig_pow + n0)
    i_q = np.clip(np.round(z.real), -2048, 2047).astype(np.int64)
    q_q = np.clip(np.round(z.imag), -2048, 2047).astype(np.int64)
    return i_q, q_q


def agc_onset(rate, dlog2, n_smp, onset, fd, ramp, ebn0_db, tau_s, seed, rms=512.0):
    """Noise at the AGC target up to sample onset, then the signal with the gain that held the
    noise, easing back to the target with time constant tau_s. Returns I, Q and the clip flags."""
    fs = F_CLK / 2**dlog2
    noise_i, noise_q = agc_input(rate, dlog2, n_smp, fd, ramp, ebn0_db, seed + 1000, signal=False, rms=rms)
    i_q, q_q = agc_input(rate, dlog2, n_smp, fd, ramp, ebn0_db, seed, rms=rms)
    n0 = fs / rate / 10 ** (ebn0_db / 10)
    excess = np.sqrt((1.0 + n0) / n0) - 1.0
    t = (np.arange(n_smp) - onset) / fs
    gain = 1.0 + excess * np.exp(-np.maximum(t, 0.0) / tau_s)
    i_f = np.where(t < 0, noise_i, np.round(i_q * gain))
    q_f = np.where(t < 0, noise_q, np.round(q_q * gain))
    ovr = (i_f > 2047) | (i_f < -2048) | (q_f > 2047) | (q_f < -2048)
    i_f = np.clip(i_f, -2048, 2047).astype(np.int64)
    q_f = np.clip(q_f, -2048, 2047).astype(np.int64)
    return i_f, q_f, ovr


def shift_word(rate):
    return int(round(rate / 2 / F_CLK * 2**32))


def per_clock(i_q, q_q, dlog2, phase0=0):
    """Spreads decimated samples onto the clock grid, one every D clocks."""
    d = 2**dlog2
    n = len(i_q) * d
    ic = np.zeros(n, np.int64)
    qc = np.zeros(n, np.int64)
    v = np.zeros(n, bool)
    ic[phase0::d] = i_q[: len(ic[phase0::d])]
    qc[phase0::d] = q_q[: len(qc[phase0::d])]
    v[phase0::d] = True
    return ic, qc, v
