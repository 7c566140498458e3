SPACING = 8
SPAN = 17
FAST_SHIFT = 3
SQ_DROP = 12
SOFT_MAX = 7
FIXED_SHIFT = 10
DELAY = 32
HANGOVER = 16
SINCE_MAX = 63
Y_W = 18
MAG_MASK = (1 << 18) - 1
SNR_ACC_MASK = (1 << 33) - 1
GAIN_FRAC = 5

F_ARM, F_STROBE, F_LOWQ, F_EPOCH, F_PARITY, F_PRESENT = 8, 7, 9, 2, 10, 12
STICKY = 0b111000000011  # excursion, parity, lowq, gap, ovr


def sat(x, width):
    hi = (1 << (width - 1)) - 1
    return max(-hi - 1, min(hi, x))


def recip(f):
    den = 129 + 2 * f
    return (2 * (1 << 22) + den) // (2 * den)


class DetConfig:
    def __init__(self, w0, w1, w2, q_thresh, shift, soft_fixed, floor=67, hyst=24, window=6):
        self.w = (w0, w1, w2)
        self.q_thresh, self.shift, self.soft_fixed = q_thresh, shift, soft_fixed
        self.floor, self.hyst, self.window = floor, hyst, window


class Detector:
    """present_rule: "gated" flags a bit whose centre lacks present once a present bit has entered
    since reset or clear, "always" flags it without waiting, and "off" leaves it to the two tests."""

    def __init__(self, cfg, present_rule="gated"):
        self.cfg = cfg
        self.present_rule = present_rule
        self.clear()

    def clear(self):
        self.line = [(0, 0, 0)] * SPAN
        self.macc = self.qacc = self.facc = 0
        self.low = 0
        self.held = 0
        self.uacc = self.dacc = self.dkeep = 0
        self.settle = 0
        self.snr_low = 0
        # scale chain: mean1, msq1, mean2, msq2, m2, var3, mean3, lead4, frac4, mean4,
        # recip5, lead5, mean5, scale6, lead6, mean6, est7, lead7, ebn0
        self.ch = dict(mean1=0, msq1=0, mean2=0, msq2=0, m2=0, var3=1, mean3=0, lead4=0, frac4=0,
                       mean4=0, recip5=0, lead5=0, mean5=0, scale6=0, lead6=0, mean6=0, est7=0,
                       lead7=0, ebn0=0)
        self.pending = []
        self.epoch_pend = 0
        self.fill = 0
        self.since = SINCE_MAX
        self.seen = 0
        self.out_seen = 0  # seen as it stood for the last bit out

    def reset(self, cfg):
        self.cfg = cfg
        self.clear()

    def step(self, i, q, flags, new_cfg=None, freeze=0):
        """One C0 sample in; returns a list of (soft, flags) bits out (zero or one)."""
        if flags >> 2 & 1 and new_cfg is not None:
            self.cfg = new_cfg
        if freeze and not flags >> F_PRESENT & 1:
            flags &= ~(1 << F_PARITY)
        self.line = [(i, q, flags)] + self.line[:-1]
        ci, cq, cf = self.line[SPACING]
        if not cf >> F_STROBE & 1:
            self.epoch_pend |= cf >> F_EPOCH & 1
            return []
        arm = cf >> F_ARM & 1
        val = lambda s: s[0] if arm else -s[1]
        w0, w1, w2 = self.cfg.w
        total = w0 * val(self.line[2 * SPACING]) + w1 * val(self.line[SPACING]) + w2 * val(self.line[0])
        y = sat((total + (1 << 13)) >> 14, Y_W)
        bf = cf & ~STICKY
        for s in self.line:
            bf |= s[2] & STICKY
        bf |= self.epoch_pend << F_EPOCH
        self.epoch_pend = 0
        return self.bit(y, bf)

    def bit(self, y, flags):
        c = self.cfg
        ch = self.ch
        s = c.shift
        if c.soft_fixed:
            prod, sh = y, FIXED_SHIFT
        else:
            prod, sh = y * ch["scale6"], ch["lead6"] + 11
        soft = max(-SOFT_MAX, min(SOFT_MAX, (prod + (1 << (sh - 1))) >> sh))

        # scale chain, one step per bit
        n = dict(ch)
        n["mean1"] = (self.macc >> s) & ((1 << 18) - 1)
        n["msq1"] = (self.qacc >> s) & ((1 << 24) - 1)
        n["mean2"], n["msq2"] = ch["mean1"], ch["msq1"]
        n["m2"] = ((ch["mean1"] * ch["mean1"]) >> SQ_DROP) & ((1 << 24) - 1)
        n["var3"] = ch["msq2"] - ch["m2"] if ch["msq2"] > ch["m2"] else 1
        n["mean3"] = ch["mean2"]
        lead = ch["var3"].bit_length() - 1
        n["lead4"] = lead
        n["frac4"] = ((ch["var3"] << 6) >> lead) & 63
        n["mean4"] = ch["mean3"]
        n["recip5"] = recip(ch["frac4"])
        n["lead5"], n["mean5"] = ch["lead4"], ch["mean4"]
        n["scale6"] = ((ch["mean5"] * ch["recip5"]) >> 16) & ((1 << 18) - 1)
        n["lead6"], n["mean6"] = ch["lead5"], ch["mean5"]
        n["est7"] = ch["scale6"] * ch["mean6"]
        n["lead7"] = ch["lead6"]
        n["ebn0"] = min(ch["est7"] >> (ch["lead7"] + 4), 0xFFFF)
        self.ch = n

        # statistics
        mag = abs(y)
        sq = (y * y) >> SQ_DROP
        release = self.low and self.held >= (1 << s)
        if (not self.low or release) and not flags & 1:
            self.macc += mag - (self.macc >> s)
            self.qacc += sq - (self.qacc >> s)
        self.held = min(self.held + 1, 0xFFFF) if self.low else 0
        self.facc += mag - (self.facc >> FAST_SHIFT)
        self.low = int(((self.facc >> FAST_SHIFT) << 8) < (self.macc >> s) * c.q_thresh)

        # signal-to-noise test
        w = c.window
        u = (self.uacc >> w) & MAG_MASK
        self.uacc = (self.uacc + mag - u) & SNR_ACC_MASK
        self.dacc = (self.dkeep + abs(mag - u)) & SNR_ACC_MASK
        if not self.settle >> (w + 2):
            self.settle += 1
        d = (self.dacc >> w) & MAG_MASK
        self.dkeep = (self.dacc - d) & SNR_ACC_MASK
        gain = (c.floor + c.hyst) if self.snr_low else c.floor
        signal = ((self.uacc >> w) & MAG_MASK) << GAIN_FRAC
        self.snr_low = int(c.floor != 0 and self.settle >> (w + 2) != 0 and signal < d * gain)

        # output delay and quality window
        self.since = 0 if self.low or self.snr_low else min(self.since + 1, SINCE_MAX)
        self.seen |= flags >> F_PRESENT & 1
        self.pending.append((soft, flags))
        out = []
        if self.fill == DELAY:
            osoft, oflags = self.pending.pop(0)
            if self.since <= DELAY + HANGOVER:
                oflags |= 1 << F_LOWQ
            if self.present_rule == "gated":
                self.out_seen = self.seen
            else:
                self.out_seen = int(self.present_rule == "always")
            if self.out_seen and not oflags >> F_PRESENT & 1:
                oflags |= 1 << F_LOWQ
            out.append((osoft, oflags))
        else:
            self.fill += 1
        return out

    @property
    def ebn0(self):
        return self.ch["ebn0"]
