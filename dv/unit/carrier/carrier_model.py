import numpy as np

C0_TAPS = 21
CENTRE = 10
PAR_SHIFT = 7
PAR_THRESH = 4  # parity changes when the contrast passes 2^-PAR_THRESH of the level
PAR_FLAG_BITS = 16
LOCK_LEVEL_MIN = 256  # mean abs(Ic) + abs(Qc) per bit below which carrier lock is refused
LOCK_JUDGED_MAX = 1 << 17  # the strobe count since a clear saturates here
LOCK_FILL_WINDOWS = 4  # windows averaged after a clear before lock can be set
EXC_HOLD = 256
EXC_LAG = 16
EXC_AGE_MAX = (1 << 15) - 1  # samples since a restart, saturating
EXC_MIN_SHIFT = 2
EXC_RESTART_LAG = 5  # corrections from an excessive verdict in warm-up to the restart it causes
QUIET_PRIME = 2  # level floor verdicts the loop lags the lock detector by, in strobes
FREQ_FRAC_W = 24
RESID_DROP = 16  # F_ext fraction bits the excursion residual leaves out
RESID_W = 56 - RESID_DROP

# bgm_flags_t bit positions
(F_OVR, F_GAP, F_EPOCH, F_DLV, F_NOTRACK, F_SETTLE, F_REWIND, F_STROBE, F_ARM, F_LOWQ, F_PARITY, F_EXC,
 F_PRESENT) = range(13)
STICKY = (1 << F_OVR) | (1 << F_GAP) | (1 << F_LOWQ) | (1 << F_PARITY) | (1 << F_EXC)


def bit(x, pos):
    return (x >> pos) & 1


def sat(x, width):
    hi = (1 << (width - 1)) - 1
    return max(-hi - 1, min(hi, x))


def wrap(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


class Excursion:
    """Loop-driven phase against its slow reference, with the lag FIFO and the hold count. The
    ramp word counts as part of the NCO's prediction."""

    def __init__(self, restart=True, resume=True):
        self.restart = restart  # False gives the detector without the warm-up restart
        self.resume_restart = resume  # False keeps the references through a return in HOLD
        self.clear()

    def clear(self):
        self.resid = 0  # loop frequency less its slow average, 2^16 F_ext LSB
        self.resid_inc = 0
        self.dev = 0  # loop phase less its slow reference, 2^-32 turn
        self.dev_inc = 0
        self.age = 0  # track-mode samples since the last restart
        self.lag = [False] * EXC_LAG
        self.young = [False] * EXC_RESTART_LAG  # excessive verdicts in warm-up, oldest first
        self.resume = False  # the last correction was made on an absent signal
        self.hold = 0
        self.devs = []  # deviation after every sample, for the generator's own checks

    def flag(self):
        """Excursion flag of the next C0 output sample."""
        head = self.lag.pop(0)
        out = head or self.hold != 0
        if head:
            self.hold = EXC_HOLD - 1
        elif self.hold:
            self.hold -= 1
        return out

    def update(self, corr, track, shift, thresh, absent=False):
        phase, dfreq, _ = corr
        # An excessive verdict while the time constant still grows restarts the references
        # EXC_RESTART_LAG corrections later. A correction on an absent signal in HOLD leaves the
        # references alone, and the first one on signal again restarts them.
        if self.restart and self.young[0]:
            track = False
        if self.resume and self.resume_restart:
            track = False
        self.resume = absent
        young = False
        if absent:
            pass
        elif not track:
            self.resid = self.resid_inc = self.dev = self.dev_inc = 0
            self.age = 0
        else:
            # the time constant grows with the age of the references up to 2^shift
            warm = max(EXC_MIN_SHIFT, self.age.bit_length())
            young = warm < shift
            shift = min(shift, warm)
            self.age = min(self.age + 1, EXC_AGE_MAX)
            self.resid, self.resid_inc = (wrap(self.resid + self.resid_inc, RESID_W),
                                          wrap((dfreq >> RESID_DROP) - (self.resid >> shift), RESID_W))
            loop_step = wrap(phase + (self.resid >> (FREQ_FRAC_W - RESID_DROP)), 32)
            self.dev, self.dev_inc = (wrap(self.dev + self.dev_inc, 32),
                                      wrap(loop_step - (self.dev >> shift), 32))
        self.devs.append(self.dev)
        excessive = abs(self.dev) > thresh << 16
        self.lag.append(excessive)
        self.young = self.young[1:] + [excessive and young]


class Config:
    def __init__(self, taps, kp_pull, ki_pull, kp_track, ki_track, k3, ramp_en,
                 lock_window, lock_on, lock_off, exc_thresh=0x2000, exc_shift=10):
        self.taps = [int(t) for t in taps]
        self.kp_pull, self.ki_pull = kp_pull, ki_pull  # (mant, shift)
        self.kp_track, self.ki_track = kp_track, ki_track
        self.k3, self.ramp_en = k3, ramp_en
        self.lock_window, self.lock_on, self.lock_off = lock_window, lock_on, lock_off
        self.exc_thresh, self.exc_shift = exc_thresh, exc_shift


def scale(err, gain, width):
    mant, shift = gain
    return sat((err * mant * (1 << 24)) >> shift, width)


class Carrier:
    def __init__(self, cfg):
        self.reset(cfg)

    def reset(self, cfg):
        self.cfg = cfg  # filter copy
        self.loop_cfg = cfg
        self.lock_cfg = cfg
        self.hist_i = [0] * C0_TAPS
        self.hist_q = [0] * C0_TAPS
        self.hist_f = [0] * C0_TAPS
        self.bit_phase = 0
        self.parity = 0
        self.flag_count = 0
        self.flag_pending = 0
        self.stat_acc = 0
        self.mag_acc = 0
        self.warm = 0
        self.lock_c = 0
        self.lock_l = 0
        self.lock_judged = 0
        self.lock = 0
        self.quiet_fifo = [1] * QUIET_PRIME
        self.quiet = 1
        self.exc = Excursion()

    def load(self, cfg):
        self.cfg = self.loop_cfg = self.lock_cfg = cfg

    def clear(self):
        self.reset_state_keep(self.cfg, self.loop_cfg, self.lock_cfg)

    def reset_state_keep(self, cfg, loop_cfg, lock_cfg):
        self.reset(cfg)
        self.loop_cfg, self.lock_cfg = loop_cfg, lock_cfg

    def step(self, xi, xq, flags, mode, gear, freeze, new_cfg=None, lock_en=1):
        """One input sample. Returns (c0, err_probe or None, corr, lock or None). freeze is the
        HOLD level, which stops the loop only where the signal is absent."""
        if bit(flags, F_EPOCH) and new_cfg is not None:
            self.cfg = new_cfg
        self.hist_i = [xi] + self.hist_i[:-1]
        self.hist_q = [xq] + self.hist_q[:-1]
        self.hist_f = [flags] + self.hist_f[:-1]
        acc_i = sum(t * v for t, v in zip(self.cfg.taps, self.hist_i))
        acc_q = sum(t * v for t, v in zip(self.cfg.taps, self.hist_q))
        ci = sat((acc_i + (1 << 14)) >> 15, 16)
        cq = sat((acc_q + (1 << 14)) >> 15, 16)
        fl = self.hist_f[CENTRE] & ~STICKY
        for f in self.hist_f:
            fl |= f & STICKY

        # arm and parity flag
        strobe = bit(fl, F_STROBE)
        arm = 1 - (self.bit_phase ^ self.parity)
        parity_flag = 1 if self.flag_count else 0
        if strobe and self.flag_pending:
            self.flag_count = PAR_FLAG_BITS - 1
            self.flag_pending = 0
            parity_flag = 1
        elif strobe and self.flag_count:
            self.flag_count -= 1
        out_f = fl & ~(1 << F_ARM)
        if strobe and arm:
            out_f |= 1 << F_ARM
        if parity_flag:
            out_f |= 1 << F_PARITY
        if self.exc.flag():
            out_f |= 1 << F_EXC
        absent = freeze and (not bit(fl, F_PRESENT) or self.quiet)
        if strobe and not absent:
            ai, aq = abs(ci), abs(cq)
            diff = (aq - ai) if self.bit_phase else (ai - aq)
            warm = self.warm >= 1 << PAR_SHIFT
            if warm and not self.parity and self.stat_acc < -(self.mag_acc >> PAR_THRESH):
                self.parity = 1
                self.flag_pending = 1
            elif warm and self.parity and self.stat_acc > (self.mag_acc >> PAR_THRESH):
                self.parity = 0
                self.flag_pending = 1
            if not warm:
                self.warm += 1
            self.stat_acc += diff - (self.stat_acc >> PAR_SHIFT)
            self.mag_acc += ai + aq - (self.mag_acc >> PAR_SHIFT)
        if strobe:
            self.bit_phase ^= 1

        # lock detector on the output sample
        if bit(out_f, F_EPOCH) and self.cfg is not self.lock_cfg:
            self.lock_cfg = self.cfg
        lock = None
        if strobe:
            ai, aq = abs(ci), abs(cq)
            contrast = ai - aq if bit(out_f, F_ARM) else aq - ai
            w = self.lock_cfg.lock_window
            self.lock_c += contrast - (self.lock_c >> w)
            self.lock_l += ai + aq - (self.lock_l >> w)
            self.lock_judged = min(self.lock_judged + 1, LOCK_JUDGED_MAX)
            full = self.lock_judged >= LOCK_FILL_WINDOWS << w
            quiet = (self.lock_l >> w) < LOCK_LEVEL_MIN
            above = (self.lock_c << 8) > self.lock_l * self.lock_cfg.lock_on
            if not self.lock and full and not quiet and above:
                self.lock = 1
            elif self.lock and (quiet or (self.lock_c << 8) < self.lock_l * self.lock_cfg.lock_off):
                self.lock = 0
            if not lock_en:
                self.lock = 0
            lock = self.lock
            self.quiet_fifo.append(int(quiet))

        # detector
        q_term = -cq if ci < 0 else cq
        i_term = ci if cq < 0 else -ci
        probe = None
        if not mode:
            err = q_term + i_term
        elif strobe:
            err = q_term if arm else i_term
            probe = min(err, 32767)
        else:
            err = 0

        # loop
        if bit(out_f, F_EPOCH):
            self.loop_cfg = self.cfg
        lc = self.loop_cfg
        kp = lc.kp_track if gear else lc.kp_pull
        ki = lc.ki_track if gear else lc.ki_pull
        absent = freeze and (not bit(out_f, F_PRESENT) or self.quiet)
        self.coast = int(bool(absent))
        phase = 0 if absent else scale(err, kp, 32)
        hold = absent or bit(out_f, F_SETTLE)
        dfreq = 0 if hold else scale(err, ki, 48)
        dramp = 0 if (hold or not lc.ramp_en) else scale(err, lc.k3, 40)
        self.exc.update((phase, dfreq, dramp), mode and not bit(out_f, F_SETTLE), lc.exc_shift,
                        lc.exc_thresh, absent)
        # the level floor verdict of the strobe two strobes back applies from the next sample
        if strobe:
            self.quiet = self.quiet_fifo.pop(0)
        return (ci, cq, out_f), probe, (phase, dfreq, dramp), lock
