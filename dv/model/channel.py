import numpy as np

import gmsk

FULL_SCALE = 2047
INPUT_RMS = 256.0  # per component, signal plus noise after onset (-18 dBFS)
CHUNK = 1 << 20


def noise_sigma(amplitude, rate, ebn0_db):
    """Complex noise RMS at 360 MS/s for a signal of the given amplitude."""
    ebn0 = 10.0 ** (ebn0_db / 10.0)
    return amplitude * np.sqrt(gmsk.F_CLK / (rate * ebn0))


def input_scale(rate, ebn0_db):
    """Signal amplitude and noise RMS in LSB so that both together sit at INPUT_RMS per component."""
    sigma_rel = noise_sigma(1.0, rate, ebn0_db)
    amplitude = INPUT_RMS * np.sqrt(2.0) / np.sqrt(1.0 + sigma_rel ** 2)
    return amplitude, amplitude * sigma_rel


def _raised_cosine(t, start, length, ramp):
    """1 inside [start, start+length], falling to 0 over `ramp` outside it."""
    out = np.zeros_like(t)
    inside = (t >= start) & (t <= start + length)
    out[inside] = 1.0
    if ramp > 0:
        lead = (t > start - ramp) & (t < start)
        out[lead] = 0.5 - 0.5 * np.cos(np.pi * (t[lead] - start + ramp) / ramp)
        tail = (t > start + length) & (t < start + length + ramp)
        out[tail] = 0.5 + 0.5 * np.cos(np.pi * (t[tail] - start - length) / ramp)
    return out


class Channel:
    """Carrier offset and ramp, frequency and ramp steps, phase jumps, fades, dropouts, bursts, AWGN,
    a static DC offset, blanking and the 12-bit ADC.

    Times are in seconds from the first streamed sample.
    """

    def __init__(self, params, rate, rng):
        self.p = params
        self.rate = rate
        self.rng = rng
        self.amplitude, self.sigma = input_scale(rate, params.get("ebn0_db", 100.0))
        self.freq = params.get("freq_hz", 0.0)
        self.ramp = params.get("ramp_hz_s", 0.0)
        self.phase0 = np.deg2rad(params.get("phase_deg", 0.0))
        self.steps = sorted((f["at_us"] * 1e-6, f["hz"]) for f in params.get("freq_steps", []))
        self.ramp_steps = sorted((r["at_us"] * 1e-6, r["hz_s"]) for r in params.get("ramp_steps", []))
        self.jumps = sorted((j["at_us"] * 1e-6, np.deg2rad(j["deg"])) for j in params.get("phase_jumps", []))
        self.fades = params.get("fades", [])
        self.dropouts = params.get("dropouts", [])
        self.bursts = params.get("bursts", [])
        self.blanks = params.get("blanks", [])
        # Fractions of full scale on I and Q, added at the converter after the burst gain
        dc_i, dc_q = params.get("dc_offset", (0.0, 0.0))
        self.dc = FULL_SCALE * complex(dc_i, dc_q)

    def carrier_phase(self, t):
        phase = self.phase0 + 2.0 * np.pi * (self.freq * t + 0.5 * self.ramp * t * t)
        for at, hz in self.steps:
            phase = phase + np.where(t >= at, 2.0 * np.pi * hz * (t - at), 0.0)
        for at, hz_s in self.ramp_steps:
            phase = phase + np.where(t >= at, np.pi * hz_s * (t - at) ** 2, 0.0)
        for at, step in self.jumps:
            phase = phase + np.where(t >= at, step, 0.0)
        return phase

    def gain(self, t):
        g = np.ones_like(t)
        for fade in self.fades:
            depth = 1.0 - 10.0 ** (-fade["depth_db"] / 20.0)
            shape = _raised_cosine(t, fade["at_us"] * 1e-6, fade["length_us"] * 1e-6, fade.get("ramp_us", 10.0) * 1e-6)
            g *= 1.0 - depth * shape
        for drop in self.dropouts + self.blanks:
            start = drop["at_us"] * 1e-6
            g[(t >= start) & (t < start + drop["length_us"] * 1e-6)] = 0.0
        return g

    def blanked(self, t):
        out = np.zeros(t.size, dtype=bool)
        for blank in self.blanks:
            start = blank["at_us"] * 1e-6
            out |= (t >= start) & (t < start + blank["length_us"] * 1e-6)
        return out

    def noise_gain(self, t):
        """Noise raised inside a dropout with hold_level, so that the input keeps its total power."""
        g = np.ones_like(t)
        for drop in self.dropouts:
            if drop.get("hold_level", False):
                start = drop["at_us"] * 1e-6
                inside = (t >= start) & (t < start + drop["length_us"] * 1e-6)
                g[inside] = np.sqrt(1.0 + (self.amplitude / self.sigma) ** 2)
        return g

    def burst_gain(self, t):
        g = np.ones_like(t)
        for burst in self.bursts:
            start = burst["at_us"] * 1e-6
            g[(t >= start) & (t < start + burst["length_us"] * 1e-6)] = 10.0 ** (burst["level_db"] / 20.0)
        return g

    def apply(self, baseband, t, present, alone=False):
        """Received complex samples in LSB (float) for unit-amplitude baseband. With alone set, also
        the same noise without the signal, and that noise raised to the input level of signal and
        noise together, which the bench switches to for its own dropouts."""
        signal = self.amplitude * baseband * self.gain(t) * present * np.exp(1j * self.carrier_phase(t))
        noise = self.sigma / np.sqrt(2.0) * (self.rng.standard_normal(t.size) + 1j * self.rng.standard_normal(t.size))
        level = noise * np.sqrt(1.0 + (self.amplitude / self.sigma) ** 2)
        noise *= self.noise_gain(t)
        burst = self.burst_gain(t)
        out = (signal + noise) * burst + self.dc

        # A down-converter that loses its antenna chain sends exact zeros, without noise or DC
        blank = self.blanked(t)
        out[blank] = 0.0
        if not alone:
            return out
        parts = [out]
        for x in (noise, level):
            x = x * burst + self.dc
            x[blank] = 0.0
            parts.append(x)
        return parts


def quantize(x):
    """12-bit ADC: round, clip, and flag samples that were out of range."""
    i = np.rint(x.real)
    q = np.rint(x.imag)
    ovr = (np.abs(i) > FULL_SCALE) | (np.abs(q) > FULL_SCALE)
    i = np.clip(i, -FULL_SCALE - 1, FULL_SCALE).astype(np.int16)
    q = np.clip(q, -FULL_SCALE - 1, FULL_SCALE).astype(np.int16)
    return i, q, ovr
