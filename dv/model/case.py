#!/usr/bin/env python3
"""Write the stimulus, register programming, frames, events and checks of one top-level case.

Usage: case.py CASE.json OUTDIR
"""
import json
import os
import sys

import numpy as np

import gmsk
import program
import quality
import scenario

US = gmsk.F_CLK * 1e-6  # clocks per microsecond

# Bit positions of TUSER, IRQ_STATUS and STATUS, and the controller state codes
USER_BITS = {"ABORT": 0, "SLIP": 1, "MISSED": 2, "OVR": 3, "GAP": 4, "LOWQ": 5, "PARITY": 6, "EXCURSION": 7,
             "NOTRACK": 8, "SKIP": 12}
IRQ_BITS = {"LOCK": 0, "LOCK_LOSS": 1, "SLIP": 2, "OVERFLOW": 3, "OVR_BURST": 4, "FRAME_LOCK": 5, "FRAME_LOSS": 6,
            "FALSE_LOCK": 7, "EST_FAIL": 8, "TIMEOUT": 9, "EST_DONE": 10, "HEAD_LOST": 11, "COMMIT_DONE": 12,
            "CLOSE_DONE": 13, "FRAME_SKIP": 14}
STATUS_BITS = {"PRESENCE": 3, "CAR_LOCK": 4, "TIM_LOCK": 5, "FRAME_LOCK": 6, "BUSY": 7, "COMMIT_BUSY": 8,
               "REWIND": 9}
STATES = {"IDLE": 0, "PRESENCE": 1, "ESTIMATE": 2, "PULLIN": 3, "VERIFY": 4, "TRACK": 5, "HOLD": 6, "REACQUIRE": 7}


def to_sample(seconds):
    return int(round(seconds * gmsk.F_CLK))


def pack_words(i, q, ovr):
    word = (ovr.astype(np.uint32) << 24) | ((i.astype(np.int32) & 0xFFF).astype(np.uint32) << 12) \
        | (q.astype(np.int32) & 0xFFF).astype(np.uint32)
    return word.astype(">u4").tobytes()


def write_stimulus(folder, case, segments, chan):
    """One 32-bit big-endian word per clock: ovr at bit 24, I at 23:12, Q at 11:0. A case with
    triggered dropouts also gets the noise alone (noise.bin) and the noise at the input level
    (level.bin), sample for sample beside the stimulus."""
    count = 0
    ovr_count = 0
    kinds = set(t["kind"] for t in case.get("triggers", []))
    alone = bool(kinds & {"dropout", "noise"})
    names = ["stim.bin"] + (["noise.bin", "level.bin"] if alone else [])
    outs = [open(os.path.join(folder, name), "wb") for name in names]
    for chunk in scenario.samples(case, segments, chan, alone=alone):
        streams = chunk if alone else [chunk]
        for out, (_, i, q, ovr) in zip(outs, streams):
            out.write(pack_words(i, q, ovr))
        _, i, _, ovr = streams[0]
        count += i.size
        ovr_count += int(np.count_nonzero(ovr))
    for out in outs:
        out.close()
    return count, ovr_count


# TRIGGERED EVENTS
TRIGGER_KINDS = ("dropout", "noise", "blank", "phase_jump", "freq_step")
JUMP_TAIL_BITS = 64  # bits after a phase or frequency step that belong to its touched range


def write_triggers(folder, case, segments):
    """Events the bench starts from a controller state it reads over APB, in samples."""
    seg = segments[0] if segments else None
    bit = seg.bit_period * gmsk.F_CLK if seg else 0.0
    lines = ["marker %d" % int(round(seg.marker_len * bit)) if seg else "marker 0",
             "tail %d" % int(round(JUMP_TAIL_BITS * bit))]
    for k, trig in enumerate(case.get("triggers", [])):
        kind = trig["kind"]
        if kind not in TRIGGER_KINDS:
            raise ValueError("trigger %d: unknown kind %s" % (k, kind))
        state = STATES[trig["state"]] if "state" in trig else -1
        arg = {"phase_jump": trig.get("deg", 0.0), "freq_step": trig.get("hz", 0.0)}.get(kind, 0.0)
        length = to_sample(trig["length_us"] * 1e-6) if kind in ("dropout", "noise", "blank") else 0
        exp = trig.get("expect", {})
        bound = lambda key: to_sample(exp[key] * 1e-6) if key in exp else -1
        anchor = {"end": 0, "start": 1}[trig.get("anchor", "end")]
        lines.append("trigger %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
            kind, state, anchor, trig.get("occurrence", 1), to_sample(trig.get("after_us", 0.0) * 1e-6),
            max(1, to_sample(trig.get("poll_us", 1.0) * 1e-6)), length, int(round(arg * 1000)),
            int(trig.get("stay", True)), int(exp.get("flag", True)), bound("loss_us"), bound("hold_us"),
            bound("relock_us"), exp.get("good_after", 0), to_sample(exp.get("good_after_us", 0.0) * 1e-6)))
        for name, us in exp.get("state_within", []):
            lines.append("within %d %d %d 1" % (k, STATES[name], to_sample(us * 1e-6)))
        for name, us in exp.get("no_state_within", []):
            lines.append("within %d %d %d 0" % (k, STATES[name], to_sample(us * 1e-6)))
    with open(os.path.join(folder, "triggers.txt"), "w") as out:
        out.write("".join(line + "\n" for line in lines))


def write_frames(folder, case, segments, chan, total):
    """Frame table and payload bytes of every frame of every segment, with the most wrong bits the
    channel explains in a good one. Frames that start after the stream are kept, as incomplete, so
    that the table index is the frame number sent in the payload."""
    rows = []
    with open(os.path.join(folder, "payload.bin"), "wb") as out:
        index = 0
        for seg in segments:
            for f, payload in enumerate(seg.payload):
                start = to_sample(seg.frame_start[f])
                end = to_sample(seg.frame_start[f] + seg.frame_len * seg.bit_period)
                complete = int(end <= to_sample(seg.end) and end <= total)
                limit = quality.frame_limit(case, chan, quality.payload_times(seg, f))
                rows.append((index, start, end, payload.size, complete, limit))
                out.write(np.packbits(payload).tobytes())
                index += 1
    with open(os.path.join(folder, "frames.txt"), "w") as out:
        for row in rows:
            out.write("%d %d %d %d %d %d\n" % row)
    return rows


def fade_windows(case, segments, chan):
    """Sample ranges where the fade rule of the detector requires a flag."""
    out = []
    for seg in segments:
        count = int(np.ceil((seg.end - seg.t_first) / seg.bit_period))
        t = seg.t_first + np.arange(max(count, 0)) * seg.bit_period
        for first, last in quality.low_stretches(case, chan, t):
            out.append((to_sample(t[first]), to_sample(t[last])))
    return out


def write_stream(folder, segments, total):
    """Transmitted bits of every segment, for raw mode: first bit, bit period and count per segment."""
    offset = 0
    with open(os.path.join(folder, "stream.bin"), "wb") as out, \
            open(os.path.join(folder, "stream.txt"), "w") as table:
        for seg in segments:
            centres = seg.t_first + np.arange(seg.bits.size) * seg.bit_period
            count = int(np.count_nonzero((centres < seg.end) & (centres * gmsk.F_CLK < total)))
            bits = np.zeros(8 * ((count + 7) // 8), dtype=np.uint8)
            bits[:count] = seg.bits[:count]
            out.write(np.packbits(bits).tobytes())
            table.write("%d %d %d\n" % (offset, to_sample(seg.t_first), count))
            offset += 8 * ((count + 7) // 8)
    return offset


def bit_index(segments, seconds):
    """Stream bit index (as written by write_stream) of the first bit sent at or after a time."""
    offset = 0
    for seg in segments:
        centres = seg.t_first + np.arange(seg.bits.size) * seg.bit_period
        count = int(np.count_nonzero(centres < seg.end))
        if seconds < seg.end:
            return offset + int(np.searchsorted(centres[:count], seconds))
        offset += 8 * ((count + 7) // 8)
    return offset


def frames_spanning(rows, start, end):
    return [r[0] for r in rows if r[1] < end and r[2] > start]


def main(case_path, folder):
    with open(case_path) as f:
        case = json.load(f)
    os.makedirs(folder, exist_ok=True)
    onset = case.get("onset_us")
    warm_up = 8 * 1024 * program.rate_plan(case["rate_bps"], case.get("dlog2"))["d"] / 360.0
    if onset is not None and onset < warm_up:
        print("warning: onset at %.0f us falls in the presence warm-up of %.0f us" % (onset, warm_up))
    segments, chan = scenario.build(case)
    total, ovr_count = write_stimulus(folder, case, segments, chan)
    write_triggers(folder, case, segments)
    rows = write_frames(folder, case, segments, chan, total)
    write_stream(folder, segments, total)
    scenario.write_event_checks(folder, case, segments, rows)
    scenario.write_blank_checks(folder, case, segments)

    # REGISTER PROGRAMMING
    with open(os.path.join(folder, "writes.txt"), "w") as out:
        for offset, value in program.startup(case):
            out.write("%03x %08x\n" % (offset, value))

    # BENCH ACTIONS
    actions = []
    for act in case.get("actions", []):
        at = int(round(act["at_us"] * US))
        kind = act["kind"]
        if kind == "ready":
            actions.append((at, "ready %d" % act["percent"]))
        elif kind == "stall":
            actions.append((at, "stall %d" % int(round(act["length_us"] * US))))
        elif kind == "soft_reset":
            actions.append((at, kind))
        elif kind == "hw_reset":
            actions.append((at, "hw_reset %d %d" % (act.get("cycles", 4), int(act.get("in_lock", False)))))
        elif kind == "close":
            actions.append((at, "close %08x %d" % (act["value"], act["clear_cycles"])))
        elif kind == "read":
            offset = program.REG[act["reg"]] if "reg" in act else int(act["offset"])
            actions.append((at, "read %03x %08x %08x" % (offset, act["value"], act.get("mask", 0xFFFFFFFF))))
        elif kind == "disable":
            actions.append((at, "apb %03x %08x" % (program.REG["CTRL"], 0)))
        elif kind == "disable_close":
            actions.append((at, "disable"))
        elif kind in ("write", "refused"):
            offset = program.REG[act["reg"]] if "reg" in act else int(act["offset"])
            actions.append((at, "%s %03x %08x" % ("apb" if kind == "write" else "refused", offset, act["value"])))
        elif kind == "slot":
            actions.append((at, "slot %d" % int(round(act["length_us"] * US))))
        elif kind == "backpressure":
            actions.append((at, "backpressure %d %d" % (int(round(act["length_us"] * US)),
                                                        int(round(act["stall_max_us"] * US)))))
        elif kind == "est_request":
            actions.append((at, "apb %03x %08x" % (program.REG["CTRL"], program.CTRL_ENABLE | program.CTRL_EST_REQUEST)))
        else:
            raise ValueError("action at %.1f us: unknown kind %s" % (act["at_us"], kind))
    old_rate = case["rate_bps"]
    for change in case.get("rate_changes", []):
        at = int(round(change["commit_us"] * US))
        cfg = dict(case, rate_bps=change["rate_bps"])
        for key in ("dlog2", "frame_len", "marker", "marker_len", "fs_tolerance"):
            if key in change:
                cfg[key] = change[key]
            elif key == "dlog2":
                cfg.pop(key, None)
        for offset, value in program.rate_change(cfg, old_rate):
            actions.append((at, "apb %03x %08x" % (offset, value)))
        old_rate = change["rate_bps"]
    with open(os.path.join(folder, "actions.txt"), "w") as out:
        for at, text in sorted(actions, key=lambda a: a[0]):
            out.write("%d %s\n" % (at, text))

    # EVENTS
    events = []
    if onset is not None:
        events.append((int(round(onset * US)), "onset"))
    for d in case.get("dropouts", []):
        events.append((int(round(d["at_us"] * US)), "dropout %d" % int(round((d["at_us"] + d["length_us"]) * US))))
    for fade in case.get("fades", []):
        events.append((int(round(fade["at_us"] * US)), "fade %d" % int(round((fade["at_us"] + fade["length_us"]) * US))))
    for j in case.get("phase_jumps", []):
        events.append((int(round(j["at_us"] * US)), "phase_jump %d" % j["deg"]))
    for b in case.get("bursts", []):
        events.append((int(round(b["at_us"] * US)), "burst %d" % int(round((b["at_us"] + b["length_us"]) * US))))
    for b in case.get("blanks", []):
        events.append((int(round(b["at_us"] * US)), "blank %d" % int(round((b["at_us"] + b["length_us"]) * US))))
    for f in case.get("freq_steps", []):
        events.append((int(round(f["at_us"] * US)), "freq_step %d" % f["hz"]))
    for s in case.get("bit_slips", []):
        events.append((int(round(s["at_us"] * US)), "bit_slip %d" % s["bits"]))
    for r in case.get("rate_changes", []):
        events.append((int(round(r["at_us"] * US)), "rate_change %d" % r["rate_bps"]))
    with open(os.path.join(folder, "events.txt"), "w") as out:
        for at, text in sorted(events):
            out.write("%d %s\n" % (at, text))

    # CHECKS
    exp = case.get("expect", {})
    checks = []
    checks.append(("exact_bits", int(exp.get("exact_bits", 1))))
    checks.append(("frame_bound", int(exp.get("frame_bound", True))))
    # The ring keeps every bit from the onset only up to 4 Mbps
    replay = program.rate_plan(case["rate_bps"], case.get("dlog2"))["d"] > 1 and case.get("replay", 1) and case["rate_bps"] <= 4e6
    checks.append(("align_onset", int(exp.get("align_onset", replay))))
    if onset is not None and exp.get("first_frame_after_onset", False):
        first = next(r[0] for r in rows if r[1] >= int(round(onset * US)))
        checks.append(("first_frame", first))
        if exp.get("first_frame_good", False):
            checks.append(("first_good", first))
    if "lock_within_us" in exp:
        checks.append(("lock_by", int(round((onset + exp["lock_within_us"]) * US))))
    if exp.get("no_lock", False):
        checks.append(("no_lock", 1))
    checks.append(("min_good_frames", exp.get("min_good_frames", 0)))
    if exp.get("abort", False):
        checks.append(("abort", 1))
    flag_windows = []
    for d in case.get("dropouts", []) if exp.get("flag_dropouts", False) else []:
        flag_windows.append((d["at_us"], d["at_us"] + d["length_us"]))
    for j in case.get("phase_jumps", []) if exp.get("flag_jumps", False) else []:
        flag_windows.append((j["at_us"], j["at_us"]))
    for s in case.get("bit_slips", []) if exp.get("flag_slips", False) else []:
        flag_windows.append((s["at_us"], s["at_us"]))
    for b in case.get("bursts", []) if exp.get("flag_bursts", False) else []:
        flag_windows.append((b["at_us"], b["at_us"] + b["length_us"]))
    windows = [(int(round(start * US)), int(round(end * US)) + 1) for start, end in flag_windows]
    # A fade must be flagged where it leaves less than the quality floor for long enough
    if exp.get("flag_fades", False):
        windows += fade_windows(case, segments, chan)
    if case.get("raw_mode", 0):
        windows = []
    for start, end in windows:
        for idx in frames_spanning(rows, start, end):
            checks.append(("flagged", idx))
    if "relock_within_us" in exp:
        for d in case.get("dropouts", []):
            end = d["at_us"] + d["length_us"]
            checks.append(("relock", "%d %d %d" % (int(round(d["at_us"] * US)), int(round(end * US)),
                                                   int(round((end + exp["relock_within_us"]) * US)))))
    if "recovery_within_us" in exp:
        for d in case.get("dropouts", []):
            end = d["at_us"] + d["length_us"]
            checks.append(("recovery", "%d %d %d" % (int(round(d["at_us"] * US)), int(round(end * US)),
                                                     int(round((end + exp["recovery_within_us"]) * US)))))
        for r in case.get("rate_changes", []):
            at = int(round(r["at_us"] * US))
            checks.append(("recovery", "%d %d %d" % (at, at, int(round((r["at_us"] + exp["recovery_within_us"]) * US)))))
    for name in exp.get("user_seen", []):
        checks.append(("user_seen", USER_BITS[name]))
    for name in exp.get("irq_seen", []):
        checks.append(("irq_seen", IRQ_BITS[name]))
    for name, from_us, to_us in exp.get("no_state", []):
        checks.append(("no_state", "%d %d %d" % (STATES[name], int(round(from_us * US)), int(round(to_us * US)))))
    for names, from_us, to_us in exp.get("status_low", []):
        mask = sum(1 << STATUS_BITS[name] for name in names)
        checks.append(("status_low", "%08x %d %d" % (mask, int(round(from_us * US)), int(round(to_us * US)))))
    for name, from_us, to_us in exp.get("state_seen", []):
        checks.append(("state_seen", "%d %d %d" % (STATES[name], int(round(from_us * US)), int(round(to_us * US)))))
    # Every timed state must be left within its timeout, with one poll interval for the read
    if exp.get("state_bounds", False):
        poll_us = case.get("bench", {}).get("poll_us", 5)
        timeouts = dict((name, value) for name, value in program.controller_writes(case) if name.startswith("TO_"))
        for name in ("PRESENCE", "ESTIMATE", "PULLIN", "VERIFY", "HOLD", "REACQUIRE"):
            limit = timeouts["TO_" + {"REACQUIRE": "REACQ"}.get(name, name)] + poll_us
            checks.append(("state_bound", "%d %d" % (STATES[name], int(round(limit * US)))))
    if "status_final" in exp:
        mask = sum(1 << STATUS_BITS[name] for name in exp["status_final"])
        value = sum(int(bit) << STATUS_BITS[name] for name, bit in exp["status_final"].items())
        checks.append(("status_final", "%08x %08x" % (mask, value)))
    for at_us, count in exp.get("good_after", []):
        checks.append(("good_after", "%d %d" % (int(round(at_us * US)), count)))
    for at_us, until_us, count in exp.get("good_between", []):
        if case.get("raw_mode", 0):
            checks.append(("raw_between", "%d %d %d" % (bit_index(segments, at_us * 1e-6),
                                                        bit_index(segments, until_us * 1e-6), count)))
        else:
            checks.append(("good_between", "%d %d %d" % (int(round(at_us * US)), int(round(until_us * US)), count)))
    for name, (low, high) in exp.get("counters", {}).items():
        checks.append(("counter", "%03x %d %d" % (program.REG[name], low, high)))
    stepped = any(t["kind"] == "freq_step" for t in case.get("triggers", []))
    if onset is not None and not case.get("freq_steps") and not case.get("rate_changes") and not stepped:
        checks.append(("carrier", "%d %d %d" % (int(round(case.get("freq_hz", 0.0) * 1000)),
                                               int(round(case.get("ramp_hz_s", 0.0) * 1000)), int(case["rate_bps"]))))
    if "max_ber" in exp:
        checks.append(("max_ber_ppm", int(round(exp["max_ber"] * 1e6))))
    with open(os.path.join(folder, "expect.txt"), "w") as out:
        for key, value in checks:
            out.write("%s %s\n" % (key, value))

    # BENCH SETTINGS
    bench = case.get("bench", {})
    with open(os.path.join(folder, "bench.txt"), "w") as out:
        out.write("samples %d\n" % total)
        out.write("ready %d\n" % bench.get("ready_percent", 100))
        out.write("seed %d\n" % bench.get("seed", case["seed"]))
        out.write("drain %d\n" % int(round(bench.get("drain_us", 50) * US)))
        out.write("poll %d\n" % int(round(bench.get("poll_us", 5) * US)))
        if bench.get("lock_poll_us"):
            out.write("lock_poll %d\n" % int(round(bench["lock_poll_us"] * US)))
        out.write("raw %d\n" % case.get("raw_mode", 0))
        if bench.get("random", 0):
            out.write("random 1\n")
            out.write("quiet %d\n" % int(round(bench["quiet_us"] * US)))
            out.write("window %d\n" % bench.get("match_window", 64))
            out.write("rate %d\n" % case["rate_bps"])
            out.write("dlog2 %d\n" % program.rate_plan(case["rate_bps"], case.get("dlog2"))["dlog2"])

    with open(os.path.join(folder, "summary.json"), "w") as out:
        json.dump({"samples": total, "frames": len(rows), "overrange_samples": ovr_count,
                   "amplitude_lsb": chan.amplitude, "noise_rms_lsb": chan.sigma}, out, indent=1)


if __name__ == "__main__":
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    main(sys.argv[1], sys.argv[2])
