import os

import numpy as np

import channel
import gmsk
import program

DEFAULT_MARKER = 0x1ACFFC1D
DEFAULT_MARKER_LEN = 32
READ_LATENCY_BITS = 16  # input to ring read in live operation, at most, with room to spare


class Segment:
    """One stretch of transmission at a fixed bit rate, with its frames."""

    def __init__(self, rate, onset, end, frame_len, marker, marker_len, first_frame, start_bit, rng,
                 timing_offset=0.0, rate_ppm=0.0, slips=(), bad_markers=()):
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
        for f in bad_markers:
            if 0 <= f - first_frame < count:
                at = (f - first_frame) * frame_len
                stream[at:at + marker_len] ^= gmsk.BAD_MARKER[:marker_len]
        self.slips = []
        bits = stream[start_bit:]
        for at, step in sorted(slips):
            bits = self._slip(bits, at, step)
        self.bits = bits[:nbits]
        self.symbols = gmsk.bits_to_symbols(self.bits)
        self.precoded = gmsk.precode(self.symbols)
        self.start_bit = start_bit
        self.first_frame = first_frame
        # Frame f begins at stream bit f * frame_len, i.e. tx bit f * frame_len - start_bit
        self.frame_start = np.array([self.bit_time(self.tx_index(f * frame_len - start_bit))
                                     for f in range(count)])

    def _slip(self, bits, at, step):
        """Delete (step -1) or repeat (step +1) the bit that the transmitter sends first at or after
        time `at`, so every later bit goes out one bit period earlier or later."""
        k = max(0, int(np.ceil((at - self.t_first) / self.bit_period)))
        stream_bit = k - sum(s for _, s in self.slips)
        self.slips.append((stream_bit, step))
        return gmsk.slip(bits, k, step)

    def tx_index(self, stream_bit):
        """Tx bit index of stream bits (counted from start_bit), after the slips before them."""
        index = np.asarray(stream_bit)
        return index + sum(step * (index > at) for at, step in self.slips)

    def bit_time(self, k):
        """Start of tx bit k in seconds (its frequency pulse begins half a bit before its centre)."""
        return self.t_first + (k - 0.5) * self.bit_period

    def baseband(self, t):
        return gmsk.modulate(self.precoded, t, self.bit_period, self.t_first)


def build(case):
    """Segments and channel of a case. All times in the case are in microseconds."""
    rng = np.random.default_rng(case["seed"])
    duration = case.get("drawn_us", case["duration_us"]) * 1e-6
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
            slips = [(s["at_us"] * 1e-6, s["bits"]) for s in case.get("bit_slips", [])
                     if edges[i] <= s["at_us"] * 1e-6 < edges[i + 1]]
            seg = Segment(rate, edges[i], edges[i + 1], seg_frame_len, seg_marker, seg_marker_len, first,
                          start_bit, rng, case.get("timing_offset", 0.0), case.get("rate_ppm", 0.0), slips,
                          case.get("bad_markers", []))
            segments.append(seg)
            first += len(seg.payload)
    place_on_markers(case, segments)
    chan = channel.Channel(case, case["rate_bps"], rng)
    return segments, chan


# MARKER-ANCHORED EVENTS

def marker_time(segments, frame, bit):
    """Middle of bit `bit` of the leading marker of frame `frame` (frame index over all segments), in s."""
    for seg in segments:
        if seg.first_frame <= frame < seg.first_frame + len(seg.payload):
            start = seg.frame_start[frame - seg.first_frame]
            return start + (bit + 0.5) * seg.bit_period
    raise ValueError("frame %d is not sent" % frame)


def place_on_markers(case, segments):
    """Give at_us to dropouts and fades placed by a marker bit.

    "end_in_marker": [frame, bit] ends the event inside the leading marker of that frame, and
    "start_in_marker": [frame, bit] starts it inside the trailing marker of the frame before.
    """
    for event in case.get("dropouts", []) + case.get("fades", []):
        ramp = event.get("ramp_us", 10.0) if event in case.get("fades", []) else 0.0
        if "end_in_marker" in event:
            end = marker_time(segments, *event["end_in_marker"]) * 1e6
            event["at_us"] = end - ramp - event["length_us"]
        elif "start_in_marker" in event:
            event["at_us"] = marker_time(segments, *event["start_in_marker"]) * 1e6 + ramp


def samples(case, segments, chan, chunk=channel.CHUNK, alone=False):
    """Yield (t, i, q, ovr) chunks of the stimulus at 360 MS/s. With alone set, each chunk is a list
    of three such tuples: the stimulus, the noise alone and the noise at the input level."""
    total = int(round(case["duration_us"] * 1e-6 * gmsk.F_CLK))
    # A case cut short with drawn_us set keeps the payload and the noise chunks of the length it was
    # drawn for, so its stimulus is the old one up to the new end.
    drawn = int(round(case.get("drawn_us", case["duration_us"]) * 1e-6 * gmsk.F_CLK))
    for s0 in range(0, total, chunk):
        n = np.arange(s0, min(drawn, s0 + chunk))
        keep = int(np.count_nonzero(n < total))
        t = n / gmsk.F_CLK
        base = np.zeros(t.size, dtype=complex)
        present = np.zeros(t.size)
        for seg in segments:
            win = (t >= seg.onset) & (t < seg.end)
            if np.any(win):
                base[win] = seg.baseband(t[win])
                present[win] = 1.0
        if alone:
            yield [(n[:keep],) + tuple(a[:keep] for a in channel.quantize(x))
                   for x in chan.apply(base, t, present, alone=True)]
        else:
            x = chan.apply(base, t, present)
            i, q, ovr = channel.quantize(x)
            yield n[:keep], i[:keep], q[:keep], ovr[:keep]


# EVENT CHECKS
# Checks of the event bench (dv/tb/bgm_tb_events.sv), from the case's "event_checks", in samples.

def _fade_depth_db(case, t):
    """Attenuation of the fades alone, in dB, at times t in seconds."""
    chan = channel.Channel(dict(case, dropouts=[], blanks=[]), case["rate_bps"], np.random.default_rng(0))
    return -20.0 * np.log10(np.maximum(chan.gain(t), 1e-6))


def _frames_over(rows, start, end, tail=0):
    """Frames whose samples, with `tail` samples after their end, meet [start, end)."""
    return [r[0] for r in rows if r[1] < end and r[2] + tail > start]


def write_event_checks(folder, case, segments, rows):
    spec = case.get("event_checks", {})
    lines = []
    to_sample = lambda seconds: int(round(seconds * gmsk.F_CLK))
    marker = segments[0].marker_len * segments[0].bit_period * gmsk.F_CLK if segments else 0
    must_flag = set()
    must_good = set()

    # Dropouts: the spanning frames and those with a marker bit inside
    if spec.get("flag_dropout_markers", False):
        for d in case.get("dropouts", []):
            start = to_sample(d["at_us"] * 1e-6)
            end = to_sample((d["at_us"] + d["length_us"]) * 1e-6)
            must_flag.update(_frames_over(rows, start, end, int(round(marker))))

    # Fades: frames over the stretch below the floor must be flagged, the others over a fade good
    floor = spec.get("flag_below_db")
    for fade in case.get("fades", []):
        ramp = fade.get("ramp_us", 10.0)
        t = np.arange(fade["at_us"] - ramp, fade["at_us"] + fade["length_us"] + ramp, 0.1) * 1e-6
        left = case["ebn0_db"] - _fade_depth_db(case, t)
        if floor is not None and np.any(left < floor):
            low = t[left < floor]
            must_flag.update(_frames_over(rows, to_sample(low[0]), to_sample(low[-1]) + 1))
        if spec.get("good_over_fades", False):
            must_good.update(_frames_over(rows, to_sample(t[0]), to_sample(t[-1]) + 1))
    for index in sorted(must_flag):
        lines.append("must_flag %d" % index)
    for index in sorted(must_good - must_flag):
        lines.append("must_good %d" % index)

    if "no_skip_us" in spec:
        begin, until = (to_sample(x * 1e-6) for x in spec["no_skip_us"])
        inside = [r[0] for r in rows if begin <= r[1] < until and r[4]]
        if inside:
            lines.append("no_skip %d %d" % (inside[0], inside[-1]))
    if "recover_within_us" in spec:
        edges = sorted((d["at_us"], d["at_us"] + d["length_us"]) for d in case.get("dropouts", []))
        for k, (lost, back) in enumerate(edges):
            until = edges[k + 1][0] if k + 1 < len(edges) else case["duration_us"]
            lines.append("recover %d %d %d %d" % (to_sample(lost * 1e-6), to_sample(back * 1e-6),
                                                  to_sample(until * 1e-6),
                                                  to_sample(spec["recover_within_us"] * 1e-6)))
    if spec.get("strict_raw", False):
        lines.append("raw_strict 1")
    for name, at_us, bound_lock_us, bound_hold_us, bound_flag_us in spec.get("detect", []):
        lines.append("detect %s %d %d %d %d" % (name, to_sample(at_us * 1e-6), to_sample(bound_lock_us * 1e-6),
                                                to_sample(bound_hold_us * 1e-6), to_sample(bound_flag_us * 1e-6)))
    for at_us, reg, value in spec.get("readback", []):
        lines.append("readback %d %03x %08x" % (to_sample(at_us * 1e-6), program.REG[reg], value))
    with open(os.path.join(folder, "event_checks.txt"), "w") as out:
        out.write("".join(line + "\n" for line in lines))
    return lines


def write_blank_checks(folder, case, segments):
    """Blank checks of bgm_tb_blank.sv, in samples. The loss-of-signal bound applies to a blank at
    least as long as the bound, and a HOLD timeout must follow when it also outlasts the bound
    plus TO_HOLD."""
    spec = case.get("event_checks", {})
    lines = []
    to_sample = lambda seconds: int(round(seconds * gmsk.F_CLK))
    marker = segments[0].marker_len * segments[0].bit_period * gmsk.F_CLK if segments else 0
    blanks = case.get("blanks", [])
    if blanks:
        bound = spec.get("blank_loss_us")
        to_hold = dict(program.controller_writes(case))["TO_HOLD"]
        latency = to_sample(READ_LATENCY_BITS / case["rate_bps"])
        for blank, back_us in zip(blanks, spec["blank_return_us"], strict=True):
            start = to_sample(blank["at_us"] * 1e-6)
            end = to_sample((blank["at_us"] + blank["length_us"]) * 1e-6)
            loss = bound is not None and blank["length_us"] >= bound
            timeout = loss and blank["length_us"] >= bound + to_hold
            lines.append("blank %d %d %d %d %d %d %d" % (start, end, to_sample(bound * 1e-6) if loss else -1,
                                                         int(timeout), to_sample(back_us * 1e-6), latency,
                                                         int(round(marker))))
    with open(os.path.join(folder, "blank_checks.txt"), "w") as out:
        out.write("".join(line + "\n" for line in lines))
    return lines
