import math

import loops
import receiver

F_CLK = 360e6
EST_RATE = 1.2e6

# REGISTER OFFSETS
REG = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_STATUS": 0x00C, "IRQ_ENABLE": 0x010,
    "FREQ": 0x020, "FREQ_FRAC": 0x024, "RAMP": 0x028, "TIM_RATE": 0x02C, "AGC_GAIN": 0x030,
    "EBN0": 0x034, "EST_FREQ": 0x038, "EST_PEAK": 0x03C, "EST_MEAN": 0x040, "DOPPLER_RATE": 0x044,
    "RING_LEVEL": 0x048,
    "CNT_SLIP": 0x080, "CNT_LOCK_LOSS": 0x084, "CNT_FRAME_GOOD": 0x088, "CNT_FRAME_FLAGGED": 0x08C,
    "CNT_OVERFLOW": 0x090, "CNT_HEAD_LOST": 0x094, "CNT_FALSE_LOCK": 0x098, "CNT_EST_FAIL": 0x09C,
    "CNT_TIMEOUT": 0x0A0, "CNT_OVR_BURST": 0x0A4, "CNT_FRAME_SKIP": 0x0A8,
    "DECIM": 0x100, "DC_CFG": 0x104, "BURST_CFG": 0x108, "AGC_TARGET": 0x10C, "AGC_RATE": 0x110,
    "PRES_CFG": 0x114, "EST_CFG": 0x118, "EST_SHIFT": 0x11C, "EST_BINS": 0x120, "EST_THRESH": 0x124,
    "FARROW_RATIO": 0x140, "NCO_SCALE": 0x144, "RATE_RATIO": 0x148, "CAR_GAIN_PULL": 0x14C,
    "CAR_GAIN_TRACK": 0x150, "CAR_GAIN_RAMP": 0x154, "TIM_GAIN_PULL": 0x158, "TIM_GAIN_TRACK": 0x15C,
    "CAR_LOCK_CFG": 0x160, "TIM_LOCK_CFG": 0x164, "EXCURSION_CFG": 0x168, "C0_ADDR": 0x16C,
    "C0_DATA": 0x170, "WIENER_W0": 0x178, "WIENER_W1": 0x17C, "WIENER_W2": 0x180, "DET_CFG": 0x184,
    "QUAL_CFG": 0x188,
    "MARKER_LO": 0x1A0, "MARKER_HI": 0x1A4, "FRAME_CFG": 0x1A8, "FS_THRESH": 0x1AC, "OUT_CFG": 0x1B0,
    "TICK_DIV": 0x1C0, "TO_PRESENCE": 0x1C4, "TO_ESTIMATE": 0x1C8, "TO_PULLIN": 0x1CC,
    "TO_VERIFY": 0x1D0, "TO_HOLD": 0x1D4, "TO_REACQ": 0x1D8, "VERIFY_WINDOW": 0x1DC,
    "FALSE_LOCK_THRESH": 0x1E0, "SETTLE_LEN": 0x1E4, "EST_PERIOD": 0x1E8, "ACQ_CFG": 0x1EC,
}

CTRL_ENABLE = 1 << 0
CTRL_SOFT_RESET = 1 << 1
CTRL_COMMIT = 1 << 2
CTRL_EST_REQUEST = 1 << 3
CTRL_CLEAR_COUNTERS = 1 << 4

# FIELD POSITIONS
# (lsb, width) of each field inside its register. Every packing of the case writer goes through
# this table, so a correction to the register map is made here and nowhere else.
FIELDS = {
    "DECIM": {"dlog2": (0, 3), "replay_en": (8, 1)},
    "DC_CFG": {"shift": (0, 4), "bypass": (8, 1)},
    "BURST_CFG": {"count": (0, 16), "window": (16, 16)},
    "AGC_TARGET": {"target": (0, 12)},
    "AGC_RATE": {"attack": (0, 4), "decay": (8, 4), "hold": (16, 1)},
    "PRES_CFG": {"thresh": (0, 8), "hyst": (8, 8), "window": (16, 4), "floor": (24, 4)},
    "EST_CFG": {"size": (0, 2), "lead": (16, 16)},
    "EST_BINS": {"lo": (0, 13), "hi": (16, 13)},
    "EST_THRESH": {"thresh": (0, 16)},
    "GAIN_PAIR": {"kp_mant": (0, 8), "kp_shift": (8, 5), "ki_mant": (16, 8), "ki_shift": (24, 5)},
    "CAR_GAIN_RAMP": {"mant": (0, 8), "shift": (8, 5), "enable": (16, 1)},
    "LOCK_CFG": {"on": (0, 8), "off": (8, 8), "window": (16, 4)},
    "EXCURSION_CFG": {"thresh": (0, 16), "shift": (16, 4)},
    "DET_CFG": {"q_thresh": (0, 8), "ebn0_shift": (8, 4), "soft_fixed": (16, 1)},
    "FRAME_CFG": {"marker_len": (0, 7), "frame_len": (16, 16)},
    "FS_THRESH": {"tolerance": (0, 6), "check": (8, 4), "flywheel": (12, 4)},
    "OUT_CFG": {"raw_mode": (0, 1)},
    "ACQ_CFG": {"est_periodic": (0, 1), "ramp_preload": (1, 1)},
}


def pack(kind, **values):
    word = 0
    for name, value in values.items():
        lsb, width = FIELDS[kind][name]
        word |= (int(value) & ((1 << width) - 1)) << lsb
    return word


# LOOP UNITS
# Carrier: detector slope K_D = 2.21*A LSB per radian at the strobe, A being the signal envelope at
# the Farrow output (AGC target times the Farrow gain of 8 when clean), and 0.60*K_D per sample for
# the every-sample detector, its slope near lock once noise smooths it. Gains are
# mant * 2^(24 - shift), the proportional step in 2^-32 turn and the frequency increment in 2^-56
# turn per sample.
# Timing: K_D = 0.0166 * P^2 / 2^38 LSB per output sample for the squared-signal detector in pull-in
# and K_D = 0.1416 * P_s / 2^15 for the active-arm detector in track, P the C0 output power and P_s
# its signal part. Gains are mant * 2^-(14 + shift) and mant * 2^-(22 + shift) output samples per LSB.
AGC_TARGET = 512
FARROW_GAIN = 8
CAR_KD_PER_A = 2.21
CAR_KD_EVERY = 0.60
CAR_GAIN_EXP = 24
TIM_KP_EXP = -14
TIM_KI_EXP = -22
C0_POWER_CLEAN = 1.36e8  # C0 output power of a clean signal at the AGC target (timing section)
C0_NOISE_GAIN = 1.227  # white-noise power gain of the default C0 taps
TIM_ARM_KD = 0.1416  # active-arm timing detector slope per unit of P_s / 2^15 (timing section)

ZETA = 0.707
CAR_PULL_BLT = 0.008
CAR_PULL_ZETA = 1.0  # less frequency overshoot when track starts
CAR_TRACK_BLT = 0.005
TIM_PULL_BLT = 0.002
TIM_TRACK_BLT = 0.001
EXC_THRESH = 0x1B00  # 38 degrees, carrier section


def mant_shift(gain, exponent):
    """M and S with M * 2^(exponent - S) nearest to gain, M in 128..255 where S allows."""
    if gain <= 0:
        return 0, 0
    shift = exponent - int(math.floor(math.log2(gain / 128.0)))
    shift = max(0, min(31, shift))
    mant = int(round(gain * 2.0 ** (shift - exponent)))
    if mant > 255:
        shift = max(0, shift - 1)
        mant = int(round(gain * 2.0 ** (shift - exponent)))
    return min(mant, 255), shift


def signal_fraction(rate, ebn0_db):
    """Share of the AGC output power that is signal, with the noise taken over the decimated band."""
    fs = F_CLK / receiver.decimation(rate)
    snr = 10.0 ** (min(ebn0_db, 40.0) / 10.0) * rate / fs
    return snr / (1.0 + snr)


def envelope(rate, ebn0_db):
    """Signal envelope at the Farrow output when the AGC holds signal plus noise at its target."""
    return AGC_TARGET * FARROW_GAIN * math.sqrt(signal_fraction(rate, ebn0_db))


def carrier_gains(bl_t, per_bit, k_d):
    """Bilinear-transform design of the carrier loop, as (mant, shift) for Kp and Ki."""
    update = 1.0 if per_bit else 0.25
    slope = k_d if per_bit else CAR_KD_EVERY * k_d
    kp, ki_u = loops.pi_gains(bl_t * update, ZETA if per_bit else CAR_PULL_ZETA, slope)
    ki = ki_u / 4.0 if per_bit else ki_u
    return (mant_shift(kp * 2.0 ** 32 / (2.0 * math.pi), CAR_GAIN_EXP),
            mant_shift(ki * 2.0 ** 56 / (2.0 * math.pi), CAR_GAIN_EXP))


def timing_detector_gain(rate, ebn0_db):
    share = signal_fraction(rate, ebn0_db)
    power = C0_POWER_CLEAN * share + C0_NOISE_GAIN * (AGC_TARGET * FARROW_GAIN) ** 2 * (1.0 - share)
    return 0.0166 * power * power / 2.0 ** 38


def timing_arm_gain(rate, ebn0_db):
    return TIM_ARM_KD * C0_POWER_CLEAN * signal_fraction(rate, ebn0_db) / 2.0 ** 15


def timing_gains(bl_t, k_d):
    kp, ki = loops.pi_gains(bl_t, ZETA, k_d)
    return mant_shift(kp, TIM_KP_EXP), mant_shift(ki / 4.0, TIM_KI_EXP)


def gain_pair(kp, ki):
    return pack("GAIN_PAIR", kp_mant=kp[0], kp_shift=kp[1], ki_mant=ki[0], ki_shift=ki[1])


# RATE PLAN

def rate_plan(rate, dlog2=None):
    d = receiver.decimation(rate) if dlog2 is None else 1 << int(dlog2)
    sps_in = F_CLK / (d * rate)
    return {
        "d": d,
        "dlog2": int(math.log2(d)),
        "farrow_ratio": int(round(sps_in / 4.0 * 2 ** 30)),
        "nco_scale": int(round(2 ** 24 * 150e3 / rate)),
        "est_shift": int(round(rate * 2 ** 31 / F_CLK)),
    }


def rate_ratio(old_rate, new_rate):
    return int(round(old_rate / new_rate * 2 ** 30))


def est_size_code(points):
    return {1024: 0, 2048: 1, 4096: 2}[points]


def est_bins(points, edge_hz=200e3):
    edge = int(math.ceil(2.0 * edge_hz * points / EST_RATE))
    return -edge, edge


def est_thresh(db):
    return int(round(10.0 ** (db / 20.0) * 256))


# FULL PROGRAMMING

def datapath_writes(cfg):
    """Shadowed datapath configuration for one rate, in writing order."""
    rate = cfg["rate_bps"]
    plan = rate_plan(rate, cfg.get("dlog2"))
    points = cfg.get("est_points", 2048)
    lo, hi = est_bins(points)
    marker = int(str(cfg.get("marker", "0x1ACFFC1D")), 16)
    marker_len = cfg.get("marker_len", 32)

    ebn0 = cfg.get("ebn0_db", 30.0)
    k_d = CAR_KD_PER_A * envelope(rate, ebn0)
    car_pull = carrier_gains(CAR_PULL_BLT, False, k_d)
    car_track = carrier_gains(CAR_TRACK_BLT, True, k_d)
    tim_kd = timing_detector_gain(rate, ebn0)
    tim_pull = timing_gains(TIM_PULL_BLT, tim_kd)
    tim_track = timing_gains(TIM_TRACK_BLT, timing_arm_gain(rate, ebn0))

    writes = [
        ("DECIM", pack("DECIM", dlog2=plan["dlog2"], replay_en=cfg.get("replay", 1))),
        ("EST_CFG", pack("EST_CFG", size=est_size_code(points), lead=cfg.get("est_lead", 128))),
        ("EST_SHIFT", plan["est_shift"]),
        ("EST_BINS", pack("EST_BINS", lo=lo, hi=hi)),
        ("EST_THRESH", est_thresh(cfg.get("est_thresh_db", 14.0))),
        ("FARROW_RATIO", plan["farrow_ratio"]),
        ("NCO_SCALE", plan["nco_scale"]),
        ("AGC_TARGET", pack("AGC_TARGET", target=AGC_TARGET)),
        ("CAR_GAIN_PULL", gain_pair(*car_pull)),
        ("CAR_GAIN_TRACK", gain_pair(*car_track)),
        ("TIM_GAIN_PULL", gain_pair(*tim_pull)),
        ("TIM_GAIN_TRACK", gain_pair(*tim_track)),
        ("EXCURSION_CFG", pack("EXCURSION_CFG", thresh=EXC_THRESH,
                               shift=min(14, math.ceil(math.log2(20.0 / CAR_TRACK_BLT))))),
        ("MARKER_LO", marker & 0xFFFFFFFF),
        ("MARKER_HI", (marker >> 32) & 0xFFFFFFFF),
        ("FRAME_CFG", pack("FRAME_CFG", frame_len=cfg.get("frame_len", 1024), marker_len=marker_len)),
        ("OUT_CFG", pack("OUT_CFG", raw_mode=cfg.get("raw_mode", 0))),
    ]
    if "fs_tolerance" in cfg:
        writes.append(("FS_THRESH", pack("FS_THRESH", tolerance=cfg["fs_tolerance"], check=2, flywheel=3)))
    if "rate_ratio" in cfg:
        writes.append(("RATE_RATIO", cfg["rate_ratio"]))
    return writes


def controller_writes(cfg):
    """Controller timeouts in microseconds of TICK_DIV clocks."""
    fs = F_CLK / receiver.decimation(cfg["rate_bps"])
    return [
        ("TICK_DIV", 360),
        ("TO_PRESENCE", cfg.get("to_presence_us", 5000)),
        ("TO_ESTIMATE", cfg.get("to_estimate_us", 4000)),
        ("TO_PULLIN", cfg.get("to_pullin_us", 1000)),
        ("TO_VERIFY", cfg.get("to_verify_us", 500)),
        ("TO_HOLD", cfg.get("to_hold_us", 300)),
        ("TO_REACQ", cfg.get("to_reacq_us", 500)),
        ("VERIFY_WINDOW", cfg.get("verify_window_us", 100)),
        ("SETTLE_LEN", int(round(cfg.get("settle_us", 100) * 1e-6 * fs))),
        ("EST_PERIOD", int(cfg.get("est_period_us", 8192))),
        ("ACQ_CFG", pack("ACQ_CFG", est_periodic=int(cfg.get("est_period_us", 0) > 0), ramp_preload=0)),
    ]


def startup(cfg):
    """Every write from reset to enable, as (offset, value). A case with startup_enable false leaves
    the block disabled."""
    writes = datapath_writes(cfg) + controller_writes(cfg)
    writes.append(("IRQ_ENABLE", (1 << 15) - 1))
    writes.append(("CTRL", CTRL_COMMIT))
    if cfg.get("startup_enable", True):
        writes.append(("CTRL", CTRL_ENABLE))
    return [(REG[name], value & 0xFFFFFFFF) for name, value in writes]


def rate_change(cfg, old_rate):
    """Shadow writes and the commit that move a running instance to cfg's rate."""
    cfg = dict(cfg, rate_ratio=rate_ratio(old_rate, cfg["rate_bps"]))
    writes = datapath_writes(cfg)
    writes.append(("CTRL", CTRL_ENABLE | CTRL_COMMIT))
    return [(REG[name], value & 0xFFFFFFFF) for name, value in writes]
