import numpy as np
from scipy.signal import resample_poly

import gmsk
import loops

SPS = 4
LOOP_DELAY = 32
TED_AVERAGE = 8
EST_RATE = 1.2e6
WIENER = np.array([-0.0859984, 1.0116342, -0.0859984])

# Four marker forms: as sent, inverted, odd bits inverted, even bits inverted
FORMS = ((1, 1), (-1, -1), (1, -1), (-1, 1))


def decimation(rate):
    """Largest power of two D <= 64 that leaves at least four samples per bit."""
    d = 1
    while d < 64 and gmsk.F_CLK / (2 * d * rate) >= SPS:
        d *= 2
    return d


def c0_taps():
    """Taps 0 to 10 of the C0 pulse, mirrored onto taps 20 to 11 as the filter folds them."""
    c0 = gmsk.c0_pulse(SPS)
    centre = c0.size // 2
    c0 = np.concatenate([c0[:centre + 1], c0[centre - 1::-1]])
    return c0 / c0.sum()


def _farrow(x, pos):
    base = np.floor(pos).astype(np.int64)
    mu = pos - base
    cm1 = -mu * (mu - 1.0) * (mu - 2.0) / 6.0
    c0 = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0
    c1 = -(mu + 1.0) * mu * (mu - 2.0) / 2.0
    c2 = (mu + 1.0) * mu * (mu - 1.0) / 6.0
    return cm1 * x[base - 1] + c0 * x[base] + c1 * x[base + 1] + c2 * x[base + 2]


def _excl_cumsum(v, start=0.0):
    out = np.empty_like(v)
    out[0] = start
    np.cumsum(v[:-1], out=out[1:])
    out[1:] += start
    return out


class Receiver:
    """Float receiver of the same architecture as the RTL, used for the BER and jitter yardsticks.

    The AGC is ideal: the decimated signal is scaled so that the C0 output has unit symbol
    amplitude. The loop gains are the bilinear-transform designs of loops.py.
    """

    def __init__(self, rate, car_pull_blt=0.008, car_track_blt=0.005, tim_pull_blt=0.002, tim_track_blt=0.001,
                 zeta=0.707, track_ted="arm"):
        self.rate = rate
        self.d = decimation(rate)
        self.fs = gmsk.F_CLK / self.d
        self.ratio = self.fs / (SPS * rate)
        self.c0 = c0_taps()
        self.zeta = zeta
        _, kd_bit, kt, kt_arm, self.c0_gain = loops.detector_gains()
        self.track_ted = track_ted
        self.car_pull = loops.pi_gains(car_pull_blt / SPS, loops.PULL_ZETA,
                                       loops.EVERY_SLOPE_NEAR_LOCK * kd_bit)
        self.car_track = loops.pi_gains(car_track_blt, zeta, kd_bit)
        self.tim_pull = loops.pi_gains(tim_pull_blt, zeta, kt)
        self.tim_track = loops.pi_gains(tim_track_blt, zeta, kt_arm if track_ted == "arm" else kt)
        self.car_track_blt = car_track_blt

    # DECIMATION
    def decimate(self, x):
        return x if self.d == 1 else resample_poly(x, 1, self.d)

    # COARSE ESTIMATE
    def estimate(self, xd, start, points):
        """Square, shift by half the bit rate, decimate to 1.2 MS/s and take the DFT peak."""
        need = int(np.ceil(points * self.fs / EST_RATE)) + 64
        seg = xd[start:start + need]
        n = np.arange(seg.size)
        y = seg * seg * np.exp(-2j * np.pi * (self.rate / 2.0) * n / self.fs)
        y = resample_poly(y, self.d, 300)[:points]
        spec = np.abs(np.fft.fftshift(np.fft.fft(y, points))) ** 2
        bins = np.arange(points) - points // 2
        span = (np.abs(bins) <= int(np.ceil(410e3 / EST_RATE * points)))
        k = np.argmax(np.where(span, spec, 0.0))
        lo, mid, hi = np.log(spec[k - 1:k + 2] + 1e-30)
        delta = 0.5 * (lo - hi) / (lo - 2.0 * mid + hi)
        f2 = (bins[k] + delta) * EST_RATE / points
        peak_to_mean = spec[k] / spec[span].mean()
        return f2 / 2.0, 10.0 * np.log10(peak_to_mean)

    # LOOPS
    def run(self, xd, start, freq_hz, pull_bits=2000, carrier=None):
        """Resample, derotate, filter and track from decimated sample `start`.

        Returns per-bit soft values (active arm, before the equalizer), the NCO phase at each C0
        centre sample, and the Farrow position of each output sample. `carrier` is an optional
        function giving the true carrier phase at a time in seconds, for the phase-error record.
        """
        ratio = self.ratio
        n_out = int((xd.size - start - 8) / ratio) - 2 * LOOP_DELAY
        n_blocks = n_out // LOOP_DELAY
        pos = float(start) + 2.0
        tim_rate = 0.0
        nco = 0.0
        freq = freq_hz / (SPS * self.rate)
        pend_tim_p = np.zeros(LOOP_DELAY)
        pend_tim_i = np.zeros(LOOP_DELAY)
        pend_car_p = np.zeros(LOOP_DELAY)
        pend_car_i = np.zeros(LOOP_DELAY)
        hist = np.zeros(len(self.c0) - 1, dtype=complex)
        zprev = np.zeros(LOOP_DELAY, dtype=complex)
        g_hist = np.zeros(TED_AVERAGE - 1)
        nco_prev = np.zeros(LOOP_DELAY)
        pos_prev = np.full(LOOP_DELAY, pos)
        parity = 0
        arm_energy = np.zeros(2)

        soft = np.zeros(n_blocks * LOOP_DELAY // SPS)
        nco_rec = np.zeros(n_blocks * LOOP_DELAY)
        z_rec = np.zeros(n_blocks * LOOP_DELAY, dtype=complex)
        pos_rec = np.zeros(n_blocks * LOOP_DELAY)
        group = (len(self.c0) - 1) // 2
        m_idx = np.arange(LOOP_DELAY)
        strobe = (m_idx % SPS) == 0

        tracking = False
        track_bit = None
        parity_changes = []
        for b in range(n_blocks):
            # Track once pull-in has run its course and the arms separate clearly
            separated = arm_energy[parity] > 1.2 * arm_energy[1 - parity]
            tracking = tracking or (b * LOOP_DELAY // SPS >= pull_bits and separated)
            if tracking and track_bit is None:
                track_bit = b * LOOP_DELAY // SPS
            car_kp, car_ki = self.car_track if tracking else self.car_pull
            tim_kp, tim_ki = self.tim_track if tracking else self.tim_pull

            # Farrow positions
            rate_seq = _excl_cumsum(pend_tim_i, tim_rate)
            inc = ratio * (1.0 + rate_seq + pend_tim_p)
            p = _excl_cumsum(inc, pos)
            pos = p[-1] + inc[-1]
            tim_rate = rate_seq[-1] + pend_tim_i[-1]
            if p[-1] + 3 >= xd.size:
                n_blocks = b
                break
            r = _farrow(xd, p)

            # NCO and derotation
            f_seq = _excl_cumsum(pend_car_i, freq)
            ph = _excl_cumsum(f_seq + pend_car_p, nco)
            nco = ph[-1] + f_seq[-1] + pend_car_p[-1]
            freq = f_seq[-1] + pend_car_i[-1]
            y = r * np.exp(-2j * np.pi * ph)

            # C0 filter
            buf = np.concatenate((hist, y))
            hist = buf[-(len(self.c0) - 1):]
            z = np.convolve(buf, self.c0, mode="valid") / self.c0_gain

            # Arm parity from strobe energies
            k0 = b * LOOP_DELAY // SPS
            zs = z[strobe]
            kk = k0 + np.arange(zs.size)
            even = (kk % 2) == 0
            e_par0 = np.abs(zs.real[even]).sum() + np.abs(zs.imag[~even]).sum()
            e_par1 = np.abs(zs.imag[even]).sum() + np.abs(zs.real[~even]).sum()
            arm_energy = 0.995 * arm_energy + np.array([e_par0, e_par1])
            if arm_energy[1 - parity] > 1.1 * arm_energy[parity]:
                parity = 1 - parity
                parity_changes.append(b * LOOP_DELAY // SPS)
            i_arm = ((kk + parity) % 2) == 0
            active = np.where(i_arm, zs.real, zs.imag)
            soft[k0:k0 + zs.size] = active

            # Carrier detector
            car_err = np.zeros(LOOP_DELAY)
            if tracking:
                e_bit = np.where(i_arm, zs.imag * np.sign(zs.real), -zs.real * np.sign(zs.imag))
                car_err[strobe] = e_bit
            else:
                car_err = z.imag * np.sign(z.real) - z.real * np.sign(z.imag)
            pend_car_p = car_kp * car_err / (2.0 * np.pi)
            pend_car_i = car_ki * car_err / (2.0 * np.pi) / (SPS if tracking else 1)

            # Timing detector on the squared C0 output averaged over eight bits, or on the active arm
            zz = np.concatenate((zprev, z))
            g = loops.squared_gardner(zz, LOOP_DELAY + m_idx[strobe])
            g_hist = np.concatenate((g_hist, g))
            if tracking and self.track_ted == "arm":
                e_bit = loops.arm_gardner(zz, LOOP_DELAY + m_idx[strobe], i_arm)
            else:
                e_bit = np.convolve(g_hist, np.full(TED_AVERAGE, 1.0 / TED_AVERAGE), mode="valid")[-g.size:]
            g_hist = g_hist[-(TED_AVERAGE - 1):]
            tim_err = np.zeros(LOOP_DELAY)
            tim_err[strobe] = e_bit
            pend_tim_p = -tim_kp * tim_err
            pend_tim_i = -tim_ki * tim_err / SPS
            zprev = z

            # Record
            # The C0 output lags its centre sample by the group delay
            span = slice(b * LOOP_DELAY, (b + 1) * LOOP_DELAY)
            z_rec[span] = z
            nco_rec[span] = np.concatenate((nco_prev[LOOP_DELAY - group:], ph[:-group]))
            pos_rec[span] = np.concatenate((pos_prev[LOOP_DELAY - group:], p[:-group]))
            nco_prev = ph
            pos_prev = p

        soft = soft[:n_blocks * LOOP_DELAY // SPS]
        nco_rec = nco_rec[:n_blocks * LOOP_DELAY]
        pos_rec = pos_rec[:n_blocks * LOOP_DELAY]
        out = {"soft": soft, "nco": nco_rec, "pos": pos_rec, "z": z_rec[:n_blocks * LOOP_DELAY], "parity": parity,
               "parity_changes": parity_changes, "track_bit": track_bit, "tim_rate": tim_rate}
        if carrier is not None:
            t = pos_rec * self.d / gmsk.F_CLK
            err = carrier(t) - 2.0 * np.pi * nco_rec
            out["phase_err"] = err
        return out


# DECISIONS AND ERROR COUNTS

def equalize(soft):
    """Three-tap Wiener filter on each arm, taps one arm symbol (two bits) apart, w0 on the earlier."""
    out = np.zeros_like(soft)
    out[2:-2] = WIENER[0] * soft[:-4] + WIENER[1] * soft[2:-2] + WIENER[2] * soft[4:]
    return out


def apply_form(bits, form, first_index):
    """Invert `bits` as marker form `form` would, counting parity from bit index first_index."""
    even_sign, odd_sign = FORMS[form]
    idx = first_index + np.arange(bits.size)
    sign = np.where(idx % 2 == 0, even_sign, odd_sign)
    return np.where(sign < 0, 1 - bits, bits)


def align(hard, tx_bits, probe=512, search=None):
    """Best (offset, form) so that hard[i] matches tx_bits[i + offset] under the form."""
    seg = hard[:probe]
    best = (None, None, probe + 1)
    offsets = range(-probe, tx_bits.size - probe) if search is None else search
    for off in offsets:
        if off < 0 or off + probe > tx_bits.size:
            continue
        ref = tx_bits[off:off + probe]
        for form in range(4):
            errs = int(np.count_nonzero(apply_form(seg, form, 0) != ref))
            if errs < best[2]:
                best = (off, form, errs)
    return best


def count_errors(hard, tx_bits, near=0, block=2000):
    """Bit errors with re-alignment every block, so that one slip does not ruin the count.

    hard[0] is expected within 64 bits of tx_bits[near].
    """
    errors = 0
    total = 0
    slips = 0
    off, form, _ = align(hard, tx_bits, search=range(max(0, near - 64), near + 64))
    for s in range(0, hard.size - block, block):
        seg = hard[s:s + block]
        o = off + s
        ref = tx_bits[o:o + block]
        if ref.size < block:
            break
        e = int(np.count_nonzero(apply_form(seg, form, 0) != ref))
        if e > block // 8:
            new_off, new_form, _ = align(seg, tx_bits, probe=min(512, block), search=range(o - 8, o + 9))
            if new_off is not None:
                off, form = new_off - s, new_form
                slips += 1
                e = int(np.count_nonzero(apply_form(seg, form, 0) != tx_bits[off + s:off + s + block]))
        errors += e
        total += block
    return errors, total, slips
