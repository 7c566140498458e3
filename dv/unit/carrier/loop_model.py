import math

import numpy as np

import carrier_model as cm

LOOP_DELAY = 32
GROUP_DELAY = 10


class Nco:
    """Behavioural NCO fed through the K-deep correction FIFO."""

    def __init__(self):
        self.fifo = [(0, 0, 0)] * LOOP_DELAY
        self.phase = 0  # 2^-32 turn, unsigned
        self.freq = 0  # F_ext, 2^-56 turn per sample
        self.ramp = 0  # R_ext, 2^-64 turn per sample^2

    def advance(self):
        """Phase for the next sample; pops one correction."""
        dphase, dfreq, dramp = self.fifo.pop(0)
        used = self.phase
        self.ramp += dramp
        self.freq += dfreq + (self.ramp >> 8)
        self.phase = (self.phase + (self.freq >> 24) + dphase) & 0xFFFFFFFF
        return used

    def push(self, corr):
        self.fifo.append(corr)


def derotate(xi, xq, phase):
    """Multiply by exp(-j*2*pi*phase/2^32) and round half up, as the bench does."""
    a = 2.0 * math.pi * phase / 4294967296.0
    c, s = math.cos(a), math.sin(a)
    return int(math.floor(xi * c + xq * s + 0.5)), int(math.floor(-xi * s + xq * c + 0.5))


def run_closed(cfg, xi, xq, flags, mode=None, gear=None, locks=None, restart=True, freeze=None,
               corrs=None, resume=True):
    """Returns the NCO phase used for each sample, the model's C0 flags, the NCO and the
    excursion deviation after each sample. mode and gear default to track and freeze to 0. A
    list passed as locks collects the lock level after every strobe, and one passed as corrs
    the correction of every sample. restart=False leaves out the excursion detector's warm-up
    restart, and resume=False its restart on the return of the signal in HOLD."""
    n_smp = len(xi)
    mode = np.ones(n_smp, int) if mode is None else mode
    gear = np.ones(n_smp, int) if gear is None else gear
    freeze = np.zeros(n_smp, int) if freeze is None else freeze
    car = cm.Carrier(cfg)
    car.exc = cm.Excursion(restart, resume)
    nco = Nco()
    phases = np.zeros(n_smp, np.int64)
    out_flags = np.zeros(n_smp, np.int64)
    for n in range(n_smp):
        ph = nco.advance()
        phases[n] = ph
        di, dq = derotate(int(xi[n]), int(xq[n]), ph)
        (_, _, fl), _, corr, lock = car.step(di, dq, int(flags[n]), int(mode[n]), int(gear[n]),
                                             int(freeze[n]))
        if locks is not None and lock is not None:
            locks.append(lock)
        if corrs is not None:
            corrs.append(corr)
        nco.push(corr)
        out_flags[n] = fl
    return phases, out_flags, nco, np.array(car.exc.devs)


def run_linear(kp_reg, ki_reg, kd, channel, strobe):
    """Linear loop on the phase error alone, per-bit detector of slope kd LSB/rad."""
    n_smp = channel.size
    nco = Nco()
    phases = np.zeros(n_smp)
    err_hist = np.zeros(n_smp)
    for n in range(n_smp):
        ph = nco.advance()
        phases[n] = ph
        err_hist[n] = channel[n] - 2 * math.pi * ph / 2 ** 32
        err_hist[n] = (err_hist[n] + math.pi) % (2 * math.pi) - math.pi
        e = 0
        if n >= GROUP_DELAY and strobe[n - GROUP_DELAY]:
            e = int(round(kd * math.sin(err_hist[n - GROUP_DELAY])))
        nco.push((cm.sat((e * kp_reg[0] << 24) >> kp_reg[1], 32),
                  cm.sat((e * ki_reg[0] << 24) >> ki_reg[1], 48), 0))
    return phases
