import math

IRQ_BITS = ["LOCK", "LOCK_LOSS", "SLIP", "OVERFLOW", "OVR_BURST", "FRAME_LOCK", "FRAME_LOSS",
            "FALSE_LOCK", "EST_FAIL", "TIMEOUT", "EST_DONE", "HEAD_LOST", "COMMIT_DONE",
            "CLOSE_DONE", "FRAME_SKIP"]

COUNTERS = ["SLIP", "LOCK_LOSS", "FRAME_GOOD", "FRAME_FLAGGED", "OVERFLOW", "HEAD_LOST",
            "FALSE_LOCK", "EST_FAIL", "TIMEOUT", "OVR_BURST", "FRAME_SKIP"]

WIENER = (-0.0859984, 1.0116342, -0.0859984)


def q2_14(value):
    return round(value * 2**14) & 0xFFFF


def gain(kp_mant, kp_shift, ki_mant, ki_shift):
    return [("KP_MANT", 0, 8, kp_mant), ("KP_SHIFT", 8, 5, kp_shift),
            ("KI_MANT", 16, 8, ki_mant), ("KI_SHIFT", 24, 5, ki_shift)]


def lock(on, off, window):
    return [("ON", 0, 8, on), ("OFF", 8, 8, off), ("WINDOW", 16, 4, window)]


def whole(name, width, reset):
    return [(name, 0, width, reset)]


# Rate plan of the reset values: 10 Mbps at D = 8
BIT_RATE = 10e6
DECIM = 8
SPS_IN = 360e6 / DECIM / BIT_RATE
FARROW_RATIO = round(SPS_IN / 4 * 2**30)
NCO_SCALE = round(2**24 * 150e3 / BIT_RATE)
EST_SHIFT = round(BIT_RATE * 2**31 / 360e6)
EST_BIN = math.ceil(400e3 / (1.2e6 / 2048))
FALSE_LOCK = round(2**32 * 20e3 / (4 * BIT_RATE))
SETTLE = round(100e-6 * 360e6 / DECIM)

# (name, kind, fields); kind is one of ID, CTRL, RO, W1C, RW, CNT, C0DATA.
# A field is (name, lsb, width, reset).
REGISTERS = [
    ("ID", "ID", whole("ID", 32, 0x42474D4B)),
    ("CTRL", "CTRL", [("ENABLE", 0, 1, 0), ("SOFT_RESET", 1, 1, 0), ("COMMIT", 2, 1, 0),
                      ("EST_REQUEST", 3, 1, 0), ("CLEAR_COUNTERS", 4, 1, 0)]),
    ("STATUS", "RO", [("STATE", 0, 3, 0), ("PRESENCE", 3, 1, 0), ("CAR_LOCK", 4, 1, 0),
                      ("TIM_LOCK", 5, 1, 0), ("FRAME_LOCK", 6, 1, 0), ("BUSY", 7, 1, 0),
                      ("COMMIT_BUSY", 8, 1, 0), ("REWIND", 9, 1, 0), ("ROT", 10, 2, 0),
                      ("BURST", 12, 1, 0)]),
    ("IRQ_STATUS", "W1C", [(b, n, 1, 0) for n, b in enumerate(IRQ_BITS)]),
    ("IRQ_ENABLE", "RW", [(b, n, 1, 0) for n, b in enumerate(IRQ_BITS)]),
    ("FREQ", "RO", whole("VALUE", 32, 0)),
    ("FREQ_FRAC", "RO", whole("VALUE", 24, 0)),
    ("RAMP", "RO", whole("VALUE", 32, 0)),
    ("TIM_RATE", "RO", whole("VALUE", 32, 0)),
    ("AGC_GAIN", "RO", whole("VALUE", 16, 0)),
    ("EBN0", "RO", whole("VALUE", 16, 0)),
    ("EST_FREQ", "RO", whole("VALUE", 32, 0)),
    ("EST_PEAK", "RO", whole("VALUE", 32, 0)),
    ("EST_MEAN", "RO", whole("VALUE", 32, 0)),
    ("DOPPLER_RATE", "RO", whole("VALUE", 32, 0)),
    ("RING_LEVEL", "RO", whole("VALUE", 17, 0)),
] + [("CNT_" + c, "CNT", whole("COUNT", 32, 0)) for c in COUNTERS] + [
    ("DECIM", "RW", [("DLOG2", 0, 3, 3), ("REPLAY_EN", 8, 1, 1)]),
    ("DC_CFG", "RW", [("DC_SHIFT", 0, 4, 14), ("DC_BYPASS", 8, 1, 0)]),
    ("BURST_CFG", "RW", [("COUNT", 0, 16, 64), ("WINDOW", 16, 16, 256)]),
    ("AGC_TARGET", "RW", whole("TARGET", 12, 512)),
    ("AGC_RATE", "RW", [("ATTACK", 0, 4, 2), ("DECAY", 8, 4, 4), ("HOLD", 16, 1, 0)]),
    ("PRES_CFG", "RW", [("THRESH", 0, 8, 22), ("HYST", 8, 8, 3), ("WINDOW", 16, 4, 10),
                        ("FLOOR", 24, 4, 4)]),
    ("EST_CFG", "RW", [("SIZE", 0, 2, 1), ("LEAD", 16, 16, 128)]),
    ("EST_SHIFT", "RW", whole("SHIFT", 32, EST_SHIFT)),
    ("EST_BINS", "RW", [("BIN_LO", 0, 13, (-EST_BIN) & 0x1FFF), ("BIN_HI", 16, 13, EST_BIN)]),
    ("EST_THRESH", "RW", whole("THRESH", 16, round(10**(14 / 20) * 256))),
    ("FARROW_RATIO", "RW", whole("RATIO", 32, FARROW_RATIO)),
    ("NCO_SCALE", "RW", whole("SCALE", 32, NCO_SCALE)),
    ("RATE_RATIO", "RW", whole("RATIO", 32, 1 << 30)),
    ("CAR_GAIN_PULL", "RW", gain(201, 22, 164, 7)),
    ("CAR_GAIN_TRACK", "RW", gain(250, 22, 213, 7)),
    ("CAR_GAIN_RAMP", "RW", [("K3_MANT", 0, 8, 0), ("K3_SHIFT", 8, 5, 0),
                             ("RAMP_EN", 16, 1, 0)]),
    ("TIM_GAIN_PULL", "RW", gain(128, 10, 128, 18)),
    ("TIM_GAIN_TRACK", "RW", gain(128, 12, 128, 22)),
    ("CAR_LOCK_CFG", "RW", lock(32, 16, 6)),
    ("TIM_LOCK_CFG", "RW", lock(192, 128, 8)),
    ("EXCURSION_CFG", "RW", [("THRESH", 0, 16, 0x1B00), ("SHIFT", 16, 4, 12)]),
    ("C0_ADDR", "RW", whole("INDEX", 5, 0)),
    ("C0_DATA", "C0DATA", whole("TAP", 16, 0)),
    ("WIENER_W0", "RW", whole("TAP", 16, q2_14(WIENER[0]))),
    ("WIENER_W1", "RW", whole("TAP", 16, q2_14(WIENER[1]))),
    ("WIENER_W2", "RW", whole("TAP", 16, q2_14(WIENER[2]))),
    ("DET_CFG", "RW", [("Q_THRESH", 0, 8, 154), ("EBN0_SHIFT", 8, 4, 8),
                       ("SOFT_FIXED", 16, 1, 0)]),
    ("QUAL_CFG", "RW", [("FLOOR", 0, 8, 67), ("HYST", 8, 8, 24), ("WINDOW", 16, 4, 6)]),
    ("MARKER_LO", "RW", whole("MARKER", 32, 0x1ACFFC1D)),
    ("MARKER_HI", "RW", whole("MARKER", 32, 0)),
    ("FRAME_CFG", "RW", [("MARKER_LEN", 0, 7, 32), ("FRAME_LEN", 16, 16, 8952)]),
    ("FS_THRESH", "RW", [("TOLERANCE", 0, 6, 3), ("CHECK_COUNT", 8, 4, 2),
                         ("FLYWHEEL", 12, 4, 3)]),
    ("OUT_CFG", "RW", whole("RAW_MODE", 1, 0)),
    ("TICK_DIV", "RW", whole("DIV", 16, 360)),
    ("TO_PRESENCE", "RW", whole("TIME", 16, 5000)),
    ("TO_ESTIMATE", "RW", whole("TIME", 16, 4000)),
    ("TO_PULLIN", "RW", whole("TIME", 16, 1000)),
    ("TO_VERIFY", "RW", whole("TIME", 16, 500)),
    ("TO_HOLD", "RW", whole("TIME", 16, 300)),
    ("TO_REACQ", "RW", whole("TIME", 16, 500)),
    ("VERIFY_WINDOW", "RW", whole("TIME", 16, 100)),
    ("FALSE_LOCK_THRESH", "RW", whole("THRESH", 32, FALSE_LOCK)),
    ("SETTLE_LEN", "RW", whole("LEN", 16, SETTLE)),
    ("EST_PERIOD", "RW", whole("PERIOD", 32, 8192)),
    ("ACQ_CFG", "RW", [("EST_PERIODIC", 0, 1, 0), ("RAMP_PRELOAD", 1, 1, 0)]),
]


def mask_of(fields):
    mask = 0
    for _, lsb, width, _ in fields:
        mask |= ((1 << width) - 1) << lsb
    return mask


def reset_of(fields):
    value = 0
    for _, lsb, width, reset in fields:
        value |= (reset & ((1 << width) - 1)) << lsb
    return value


def c0_taps():
    """Reset taps 0 to 10 of the carrier unit's C0 table, Q1.15 with a centre tap of 0.5."""
    import os
    import sys
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "carrier"))
    import gmsk_model
    table = [int(t) & 0xFFFF for t in gmsk_model.c0_q15()]
    if table != table[::-1]:
        raise ValueError("the C0 table is not symmetric")
    return table[:len(table) // 2 + 1]


def package_offsets(path):
    """REG_* offsets, integer constants and the block ID from the SystemVerilog package."""
    return package_offsets_from_text(open(path).read())


def package_offsets_from_text(text):
    import re
    offsets = {m.group(1): int(m.group(2), 16) for m in
               re.finditer(r"localparam\s+logic\s*\[[^\]]*\]\s*REG_(\w+)\s*=\s*12'h([0-9A-Fa-f]+)",
                           text)}
    ints = {m.group(1): int(m.group(2)) for m in
            re.finditer(r"localparam\s+int\s+(\w+)\s*=\s*(\d+)\s*;", text)}
    block = re.search(r"BLOCK_ID\s*=\s*32'h([0-9A-Fa-f_]+)", text)
    return offsets, ints, int(block.group(1).replace("_", ""), 16)
