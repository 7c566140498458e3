import numpy as np
from scipy.special import ndtr

F_CLK = 360e6
BT = 0.25
SPAN = 3  # bits either side of a bit centre that its phase pulse reaches

_C = 2.0 * np.pi * BT / np.sqrt(np.log(2.0))


def _phase_integral(u):
    return u * ndtr(_C * u) + np.exp(-0.5 * (_C * u) ** 2) / (np.sqrt(2.0 * np.pi) * _C)


def phase_pulse(x):
    """Gaussian phase pulse q(x), x in bits from the bit centre, rising from 0 to 1/2."""
    return 0.5 * (_phase_integral(x + 0.5) - _phase_integral(x - 0.5))


def c0_pulse(sps=4, length=4):
    """Laurent C0 for h = 1/2 and a phase pulse truncated to `length` bits, sampled at sps."""
    t = np.arange(0, (length + 1) * sps + 1) / sps

    def s(tt):
        out = np.zeros_like(tt)
        rise = (tt >= 0) & (tt <= length)
        out[rise] = np.sin(np.pi * phase_pulse(tt[rise] - length / 2.0))
        fall = (tt > length) & (tt <= 2 * length)
        out[fall] = np.sin(np.pi * phase_pulse(2 * length - tt[fall] - length / 2.0))
        return out

    c0 = np.ones_like(t)
    for i in range(length):
        c0 *= s(t + i)
    return c0


# BITS AND FRAMES

def bits_to_symbols(bits):
    return 1.0 - 2.0 * np.asarray(bits, dtype=float)


def precode(d, d_prev=1.0):
    """a[k] = (-1)^k d[k] d[k-1] on +-1 symbols."""
    d = np.asarray(d, dtype=float)
    prev = np.concatenate(([d_prev], d[:-1]))
    sign = np.where(np.arange(d.size) % 2 == 0, 1.0, -1.0)
    return sign * d * prev


def marker_bits(marker, length):
    return np.array([(marker >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.uint8)


# FRAME NUMBERS
# The first 32 payload bits hold the frame number and its CRC-16 (CCITT, initial value 0xFFFF),
# XORed with a fixed word so that the field does not start every frame with a run of zeros. The
# code has a Hamming distance of 4, so up to three wrong bits never turn one number into another.
SEQ_BITS = 32
SEQ_WHITEN = 0x5A3C96E1


def crc16(value):
    crc = 0xFFFF
    for byte in (value >> 8, value & 0xFF):
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
    return crc


def seq_field(number):
    word = ((number & 0xFFFF) << 16 | crc16(number & 0xFFFF)) ^ SEQ_WHITEN
    return np.array([(word >> (SEQ_BITS - 1 - i)) & 1 for i in range(SEQ_BITS)], dtype=np.uint8)


def read_seq(bits):
    """Frame number held in the first payload bits, or None when the field fails its check."""
    word = 0
    for b in bits[:SEQ_BITS]:
        word = (word << 1) | int(b)
    word ^= SEQ_WHITEN
    return word >> 16 if crc16(word >> 16) == word & 0xFFFF else None


# Pattern added to a marker that a case corrupts. Every rotation of the marker then differs from it in
# half of its bits.
BAD_MARKER = np.tile(np.array([1, 1, 0, 0], dtype=np.uint8), 16)


def make_frames(rng, marker, marker_len, frame_len, count, first=0):
    """Frames of [marker][payload], numbered from `first`; returns the bit stream and the payload of
    each frame."""
    assert 16 <= marker_len <= 64 and frame_len % 8 == 0 and marker_len % 8 == 0
    assert frame_len - marker_len >= SEQ_BITS
    mbits = marker_bits(marker, marker_len)
    payload = rng.integers(0, 2, size=(count, frame_len - marker_len), dtype=np.uint8)
    for f in range(count):
        payload[f, :SEQ_BITS] = seq_field(first + f)
    stream = np.concatenate([np.concatenate((mbits, p)) for p in payload])
    return stream, payload


def slip(bits, k, step):
    """The stream as a transmitter sends it when it drops bit k (step -1) or sends it twice (step +1)."""
    if step < 0:
        return np.delete(bits, k)
    return np.insert(bits, k, bits[k])


# MODULATOR

def modulate(a, t, bit_period, t_first):
    """Unit-amplitude GMSK at times t for symbols a, bit k centred at t_first + k*bit_period.

    The phase is pi * sum a[k] q((t - t_k)/T) with h = 1/2. Times before the first bit give the
    phase of bit 0's rising edge only, so the caller gates the amplitude.
    """
    a = np.asarray(a, dtype=float)
    nbits = a.size
    x = (np.asarray(t, dtype=float) - t_first) / bit_period
    m = np.floor(x).astype(np.int64)

    pad = SPAN + 2
    a_pad = np.concatenate((np.zeros(pad), a, np.zeros(pad)))
    cum = np.concatenate(([0.0], np.cumsum(a_pad)))  # cum[i] = sum a_pad[:i]

    m_clip = np.clip(m, -pad + SPAN + 1, nbits + pad - SPAN - 2)
    phase = 0.5 * np.pi * cum[m_clip - SPAN + pad]  # bits up to m - SPAN - 1 have settled at 1/2
    for j in range(-SPAN, SPAN + 1):
        k = m_clip + j
        phase += np.pi * a_pad[k + pad] * phase_pulse(x - k)
    return np.exp(1j * phase)
