import numpy as np

GAIN_FRAC = 18
GAIN_MIN = 1 << 8
GAIN_MAX = (1 << 24) - 1
BLOCK = 32
RING_W = 12
RING_MAX = (1 << (RING_W - 1)) - 1


def agc(samples, target, attack, decay):
    """Bit-true AGC. samples: (i, q, ovr, frozen) rows.

    Returns an array of rows (i, q, ovr, gain used) and the final gain in UQ6.10. The gain is
    constant over each block of 32 samples, so the model works a block at a time.
    """
    data = np.asarray(samples, dtype=np.int64).reshape(-1, 4)
    target = target or 1
    power = target * target
    norm = 2 * (target.bit_length() - 1)
    gain = 1 << GAIN_FRAC
    pending = (0, True)
    out = np.zeros((len(data), 4), dtype=np.int64)
    for first in range(0, len(data), BLOCK):
        block = data[first:first + BLOCK]
        mul = gain >> 8
        scaled = (block[:, :2] * mul + (1 << 9)) >> 10
        sat = np.clip(scaled, -RING_MAX - 1, RING_MAX)
        clip = np.any(sat != scaled, axis=1)
        out[first:first + len(block), :2] = sat
        out[first:first + len(block), 2] = (block[:, 2] != 0) | clip
        out[first:first + len(block), 3] = mul
        if len(block) < BLOCK:
            break

        # last sample of the block: apply the previous block's correction, then measure this one
        delta, pending_void = pending
        if not block[-1, 3] and not pending_void:
            gain = max(GAIN_MIN, min(GAIN_MAX, gain + delta))
        block_power = int(np.sum(sat * sat)) >> 5
        error = power - block_power
        norm_error = max(-(1 << 14), min((1 << 15) - 1, (error << 14) >> norm))
        shift = 6 + (attack if block_power > 2 * power else decay)
        pending = ((mul * norm_error) >> shift, bool(np.any(block[:, 3])))
    return out, gain >> 8
