import numpy as np

import channel
import gmsk

DEFAULT_MARKER = 0x1ACFFC1D
DEFAULT_MARKER_LEN = 32


class Segment:
    """One stretch of transmission at a fixed bit rate, with its frames."""

    def __init__(self, rate, onset, end, frame_len, marker, marker_len, first_frame, start_bit, rng,
                 timing_offset=0.0, rate_ppm=0.0):
        self.rate = rate
        self.onset = onset
        self.end = end
        self.frame_len = frame_len
        self.marker = marker
        self.marker_len = marker_len
        self.bit_period = 1.0 / (rate * (1.0 + rate_ppm * 1e-6))
        self.t_first = onset + (0.5 + timing_offset) * self.bit_period
        nbits = int(np.ceil((end - onset) / self.bit_period)) + 2 * gmsk.SPAN + 2
        count = (start_bit + nbits) // frame_len + 2
        stream, self.payload = gmsk.make_frames(rng, marker, marker_len, frame_len, count, first_frame)
        self.bits = stream[start_bit:start_bit + nbits]
        self.symbols = gmsk.bits_to_symbols(self.bits)
        self.precoded = gmsk.precode(self.symbols)
        self.start_bit = start_bit
        self.first_frame = first_frame
        # Frame f begins at stream bit f * frame_len, i.e. tx bit f * frame_len - start_bit
        self.frame_start = np.array([self.bit_time(f * frame_len - start_bit) for f in range(count)])

    def bit_time(self, k):
        """Start of tx bit k in seconds (its frequency pulse begins half a bit before its centre)."""
        return self.t_first + (k - 0.5) * self.bit_period

    def baseband(self, t):
        return gmsk.modulate(self.precoded, t, self.bit_period, self.t_first)


def build(case):
    """Segments and channel of a case. All times in the case are in microseconds."""
    rng = np.random.default_rng(case["seed"])
    duration = case["duration_us"] * 1e-6
    frame_len = case.get("frame_len", 1024)
    marker = int(str(case.get("marker", hex(DEFAULT_MARKER))), 16)
    marker_len = case.get("marker_len", DEFAULT_MARKER_LEN)
    segments = []
    onset = case.get("onset_us")
    if onset is not None:
        rates = case.get("rate_changes", [])
        edges = [onset * 1e-6] + [r["at_us"] * 1e-6 for r in rates] + [duration]
        bit_rates = [case["rate_bps"]] + [r["rate_bps"] for r in rates]
        framings = [(frame_len, marker, marker_len)]
        for r in rates:
            last = framings[-1]
            framings.append((r.get("frame_len", last[0]),
                             int(str(r["marker"]), 16) if "marker" in r else last[1],
                             r.get("marker_len", last[2])))
        first = 0
        for i, rate in enumerate(bit_rates):
            seg_frame_len, seg_marker, seg_marker_len = framings[i]
            start_bit = int(case.get("start_bit", rng.integers(1, seg_frame_len))) if i == 0 else 0
            seg = Segment(rate, edges[i], edges[i + 1], seg_frame_len, seg_marker, seg_marker_len, first,
                          start_bit, rng, case.get("timing_offset", 0.0), case.get("rate_ppm", 0.0))
            segments.append(seg)
            first += len(seg.payload)
    chan = channel.Channel(case, case["rate_bps"], rng)
    return segments, chan


def samples(case, segments, chan, chunk=channel.CHUNK):
    """Yield (t, i, q, ovr) chunks of the stimulus at 360 MS/s."""
    total = int(round(case["duration_us"] * 1e-6 * gmsk.F_CLK))
    for s0 in range(0, total, chunk):
        n = np.arange(s0, min(total, s0 + chunk))
        t = n / gmsk.F_CLK
        base = np.zeros(t.size, dtype=complex)
        present = np.zeros(t.size)
        for seg in segments:
            win = (t >= seg.onset) & (t < seg.end)
            if np.any(win):
                base[win] = seg.baseband(t[win])
                present[win] = 1.0
        x = chan.apply(base, t, present)
        i, q, ovr = channel.quantize(x)
        yield n, i, q, ovr
