#!/usr/bin/env python3
"""Seeded case sets for the measured targets, and their verdicts from the bench logs.

Usage: targets.py write|judge acq|falselock|ber|jitter|recovery FOLDER [SET]
       targets.py band|delivered CASE.json FOLDER
"""
import json
import os
import re
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import program  # noqa: E402
import scenario  # noqa: E402
import yardstick  # noqa: E402

SEEDS = range(16)
BER_POINTS = (5.0, 6.0, 7.0, 8.0)
BER_BITS = 200000
JITTER_POINTS = (5.0, 7.0, 10.0)
JITTER_RATES = (10e6, 90e6, 1e6)
JITTER_BITS = 60000
JITTER_MIN_SAMPLES = 40000  # live samples after the last reader jump, ten thousand bits
RECOVERY_RATES = (1e6, 4e6, 10e6, 90e6)
RECOVERY_US = 500.0
DROPOUT_US = 100.0

# Timing error at the first timing lock of each acquisition seed, from the strobe record of
# dv/tb/bgm_tb_timlock.sv, against the bit centres of the model. The band is the specification's
# settled band. The strobes at the end of the run must sit in the same band, which also guards the
# fixed offset of the decimator below.
TIM_LOCK_BAND_BITS = 0.125
TIM_SETTLED_STROBES = 1000
TIM_RECORD = "tim_strobe.bin"


# Per rate: onset, frame length, estimate size, and the dropout start, which leaves room for a
# slow acquisition before it. The estimate is 2,048 points at 1 Mbps, where 1,024 has no margin.
# Recovery runs at 10 dB, where a long frame can carry a bit error, so a good frame only has to
# match its transmitted frame within the scoreboard's tolerance rather than exactly. Its channel has
# no slip, so CNT_SLIP must still read 0 at the end.
RATE_SETUP = {
    1e6: {"onset_us": 1520, "frame_len": 512, "est_points": 2048, "dropout_us": 4600},
    4e6: {"onset_us": 430, "frame_len": 1024, "est_points": 1024, "dropout_us": 2000},
    10e6: {"onset_us": 250, "frame_len": 2048, "est_points": 1024, "dropout_us": 1800},
    90e6: {"onset_us": 90, "frame_len": 8192, "est_points": 1024, "dropout_us": 1800},
}


# CASE SETS
# The BER and jitter sets only count a good frame over its error bound, because a timing slip at
# 5 dB is part of what they measure and would otherwise end the run before the BER is reported.

# Set 0 is the reference set of the README. Every later set draws its link from its own generator,
# takes its own noise seeds and moves each onset off the 10 us grid of set 0 by 1 to 9 us.
ACQ_SETS = 10


def acq_cases(draw=0):
    if not 0 <= draw < ACQ_SETS:
        raise ValueError("acquisition seed set %d outside 0 to %d" % (draw, ACQ_SETS - 1))
    rng = np.random.default_rng(2024 + draw)
    shift = np.random.default_rng(2100 + draw)
    for seed in SEEDS:
        onset = 430 + 10 * seed
        if draw:
            onset += round(float(shift.uniform(1.0, 9.0)), 1)
        yield "seed%02d" % seed, {
            "seed": 1000 + 100 * draw + seed, "rate_bps": 4e6, "duration_us": 3600, "onset_us": onset,
            "ebn0_db": 5.0, "freq_hz": float(rng.uniform(-200e3, 200e3)), "ramp_hz_s": float(rng.uniform(-3e3, 3e3)),
            "phase_deg": float(rng.uniform(0, 360)), "timing_offset": float(rng.uniform(0, 1)),
            "frame_len": 1024, "est_points": 2048, "bench": {"poll_us": 1},
            "expect": {"exact_bits": 0, "first_frame_after_onset": True, "lock_within_us": 2500,
                       "min_good_frames": 1, "max_ber": 0.05}}


def falselock_cases():
    for seed in SEEDS:
        yield "seed%02d" % seed, {
            "seed": 2000 + seed, "rate_bps": 4e6, "duration_us": 2000, "onset_us": None, "ebn0_db": 5.0,
            "est_points": 2048, "to_presence_us": 300, "bench": {"lock_poll_us": 10},
            "expect": {"no_lock": True}}


def ber_cases():
    for rate in (10e6, 90e6):
        for ebn0 in BER_POINTS:
            yield "r%02d_e%02d" % (rate / 1e6, ebn0), {
                "seed": 3000 + int(ebn0 * 10) + int(rate / 1e6), "rate_bps": rate,
                "duration_us": 2900 + BER_BITS / rate * 1e6 * 1.1, "onset_us": 250 if rate < 45e6 else 90,
                "ebn0_db": ebn0,
                "freq_hz": 200e3, "ramp_hz_s": 3000, "phase_deg": 20, "timing_offset": 0.4,
                "frame_len": 8192 if rate > 45e6 else 2048, "est_points": 2048,
                "expect": {"exact_bits": 0, "align_onset": False, "min_good_frames": 1, "frame_bound": False}}


def jitter_cases():
    for index, rate in enumerate(JITTER_RATES):
        setup = RATE_SETUP[rate]
        lead = setup["onset_us"] + 2650 if rate < 4e6 else 2900
        for ebn0 in JITTER_POINTS:
            yield "r%02d_e%02d" % (rate / 1e6, ebn0), {
                "seed": 4000 + 1000 * index + int(ebn0), "rate_bps": rate,
                "duration_us": lead + JITTER_BITS / rate * 1e6, "onset_us": setup["onset_us"],
                "ebn0_db": ebn0, "freq_hz": 10e3, "phase_deg": 50, "timing_offset": 0.2,
                "frame_len": setup["frame_len"], "est_points": 2048,
                "expect": {"exact_bits": 0, "min_good_frames": 1, "frame_bound": False}}


def recovery_cases():
    rng = np.random.default_rng(2031)
    for rate in RECOVERY_RATES:
        setup = RATE_SETUP[rate]
        back = setup["dropout_us"] + DROPOUT_US
        # Room for twice the bound, so that a seed that misses it still shows by how much, and for
        # the frame that follows and its flag lag
        tail = RECOVERY_US + (setup["frame_len"] + 256) / rate * 1e6 + 50.0
        for seed in SEEDS:
            yield "r%02d_seed%02d" % (rate / 1e6, seed), {
                "seed": 5000 + 100 * RECOVERY_RATES.index(rate) + seed, "rate_bps": rate,
                "duration_us": back + RECOVERY_US + tail, "onset_us": setup["onset_us"] + 5 * seed,
                "ebn0_db": 10.0, "freq_hz": float(rng.uniform(-200e3, 200e3)),
                "ramp_hz_s": float(rng.uniform(-3e3, 3e3)), "phase_deg": float(rng.uniform(0, 360)),
                "timing_offset": float(rng.uniform(0, 1)), "frame_len": setup["frame_len"],
                "est_points": setup["est_points"],
                "dropouts": [{"at_us": setup["dropout_us"], "length_us": DROPOUT_US}],
                "expect": {"exact_bits": 0, "first_frame_after_onset": False, "min_good_frames": 1,
                           "flag_dropouts": True, "recovery_within_us": RECOVERY_US,
                           "counters": {"CNT_SLIP": [0, 0]}}}


SETS = {"acq": acq_cases, "falselock": falselock_cases, "ber": ber_cases, "jitter": jitter_cases,
        "recovery": recovery_cases}


def write(kind, folder, draw=0):
    os.makedirs(folder, exist_ok=True)
    for name, case in (acq_cases(draw) if kind == "acq" else SETS[kind]()):
        sub = os.path.join(folder, name)
        os.makedirs(sub, exist_ok=True)
        with open(os.path.join(sub, "case.json"), "w") as out:
            json.dump(case, out, indent=1)
        subprocess.run([sys.executable, os.path.join(HERE, "case.py"), os.path.join(sub, "case.json"), sub], check=True)


# VERDICTS

def run_result(sub):
    path = os.path.join(sub, "run.log")
    if not os.path.exists(path):
        return {"passed": False, "ber": None, "bits": 0}
    text = open(path).read()
    ber = re.search(r"scoreboard: BER (\S+) over (\d+) bits", text)
    return {"passed": "TEST PASSED" in text, "ber": float(ber.group(1)) if ber else None,
            "bits": int(ber.group(2)) if ber else 0}


def run_ended(sub):
    """Whether the bench reached its final checks and left its exit status, and the bench verdict.
    The BER and jitter judges measure a run that ended with scoreboard errors, but never one that
    was cut short, because its figures would cover only part of the stimulus."""
    log = os.path.join(sub, "run.log")
    if not os.path.exists(log):
        return False, False, "no run log"
    text = open(log).read()
    rc_path = os.path.join(sub, "run.rc")
    rc = open(rc_path).read().strip() if os.path.exists(rc_path) else ""
    if not rc:
        return False, False, "run cut short (no exit status)"
    if not re.search(r"^(first TRACK seen at sample|TRACK never seen)", text, re.M):
        errors = re.findall(r"^(?:ERROR: |%Fatal|%Error).*$", text, re.M)
        return False, False, "run ended before its final checks (exit %s): %s" % (
            rc, "; ".join(errors[:3]) if errors else "no final report")
    if rc == "0" and "TEST PASSED" in text:
        return True, True, "bench passed"
    errors = re.findall(r"^ERROR: .*$", text, re.M)
    return True, False, "bench failed (exit %s, %d errors, first: %s)" % (
        rc, len(errors), errors[0][7:] if errors else "none listed")


def run_outcome(sub):
    """Whether the bench run of a seed ended, and passed, with a note on why not. A run counts as
    ended only with its exit status beside the log, so a log cut short by a crash, a kill or a
    time-out fails as well as a missing one."""
    log = os.path.join(sub, "run.log")
    if not os.path.exists(log):
        return False, "no run log"
    text = open(log).read()
    rc_path = os.path.join(sub, "run.rc")
    rc = open(rc_path).read().strip() if os.path.exists(rc_path) else ""
    if not rc:
        return False, "run cut short (no exit status)"
    if rc != "0" or "TEST PASSED" not in text:
        errors = re.findall(r"^(?:ERROR: |%Fatal|%Error).*$", text, re.M)
        return False, "run failed (exit %s): %s" % (rc, "; ".join(errors[:3]) if errors else "no TEST PASSED")
    return True, "run passed"


def judge_count(folder, names, need):
    passed = 0
    for name in names:
        good, note = run_outcome(os.path.join(folder, name))
        passed += good
        print("%s %s, %s" % (name, "pass" if good else "FAIL", note))
    print("%d of %d seeds passed, %d needed" % (passed, len(names), need))
    return passed >= need


def decimation(case):
    """D of a case, from its dlog2 when it sets one and otherwise the model's choice for its rate."""
    return program.rate_plan(case["rate_bps"], case.get("dlog2"))["d"]


def decimator_delay(d):
    """Group delay of the decimator in input samples (frontend section, table of delays)."""
    return {1: 0.0, 2: 5.0, 4: 13.0}.get(d, 16.5 * d / 4 + 0.5)


def strobe_seconds(rec, case):
    """Time of each recorded strobe instant on the input, in seconds. Ring sample j holds the
    decimator output completed by input sample j*D + D - 1, and its content lies the group delay
    before that."""
    d = decimation(case)
    ring = rec[:, 0] + rec[:, 1] * 2.0 ** 32 + rec[:, 2] / 2.0 ** 16
    return (ring * d + d - 1 - decimator_delay(d)) / program.F_CLK


def strobe_error_bits(rec, case):
    """Error of each recorded strobe instant against the nearest bit centre of the model, in bits."""
    segments, _ = scenario.build(case)
    seg = segments[0]
    bits = (strobe_seconds(rec, case) - seg.t_first) / seg.bit_period
    return bits - np.round(bits)


def timing_at_lock(sub, case):
    """Strobe error in bits at the first strobe under timing lock, and at the end of the run."""
    path = os.path.join(sub, TIM_RECORD)
    if not os.path.exists(path) or os.path.getsize(path) < 16:
        return None, None, "no strobe record from the timing probe"
    rec = np.fromfile(path, dtype="<u4")
    rec = rec[:rec.size - rec.size % 4].reshape(-1, 4).astype(np.float64)
    locked = np.nonzero(rec[:, 3] != 0)[0]
    if locked.size == 0:
        return None, None, "timing lock never declared"
    error = strobe_error_bits(rec, case)
    settled = None
    if rec.shape[0] - locked[0] >= TIM_SETTLED_STROBES:
        tail = error[-TIM_SETTLED_STROBES:]
        settled = float(np.angle(np.mean(np.exp(2j * np.pi * tail))) / (2.0 * np.pi))
    return float(error[locked[0]]), settled, "ok"


def track_delay_us(sub):
    """Time from the true onset to the first poll that shows TRACK, from the bench log."""
    path = os.path.join(sub, "run.log")
    text = open(path).read() if os.path.exists(path) else ""
    seen = re.search(r"first TRACK seen at sample (\d+) \(onset (\d+)\)", text)
    if not seen:
        return None
    return (int(seen.group(1)) - int(seen.group(2))) / program.F_CLK * 1e6


def judge_acq(folder, draw=0):
    """A seed passes when its run passes (TRACK within the bound, and every frame from the first after
    the onset delivered, good or flagged), and its strobe error at the first timing lock and over the
    last strobes of the run lies in the settled band. The set passes at 15 seeds of 16."""
    cases = dict(acq_cases(draw))
    passed = 0
    worst = 0.0
    for name in sorted(cases):
        sub = os.path.join(folder, name)
        run_ok, note = run_outcome(sub)
        delay = track_delay_us(sub)
        track_ok = delay is not None and delay <= cases[name]["expect"]["lock_within_us"]
        error, settled, tim_note = timing_at_lock(sub, cases[name])
        if error is None:
            tim_ok = False
            tim_text = "timing error at lock not measured (%s)" % tim_note
        else:
            worst = max(worst, abs(error))
            tim_ok = abs(error) <= TIM_LOCK_BAND_BITS and settled is not None and \
                abs(settled) <= TIM_LOCK_BAND_BITS
            tim_text = "error at lock %+.3f bit, at the end %s" % (
                error, "not measured" if settled is None else "%+.3f bit" % settled)
        good = run_ok and track_ok and tim_ok
        passed += good
        print("%s %s: %s, TRACK %s, %s%s" % (
            name, "pass" if good else "FAIL", note,
            "never seen" if delay is None else "%.0f us after the onset" % delay,
            tim_text, " (outside the %.3f bit band)" % TIM_LOCK_BAND_BITS if error is not None and not tim_ok
            else ""))
    print("timing error at lock: worst %.3f bit over the measured seeds" % worst)
    print("%d of %d seeds passed, 15 needed" % (passed, len(cases)))
    return passed >= 15


def judge_band(case_path, folder):
    """The strobe error at the first timing lock of one directed case, against the settled band."""
    with open(case_path) as f:
        case = json.load(f)
    error, settled, note = timing_at_lock(folder, case)
    if error is None:
        print("timing error at lock: %s: FAIL" % note)
        return False
    good = abs(error) <= TIM_LOCK_BAND_BITS and settled is not None and abs(settled) <= TIM_LOCK_BAND_BITS
    print("timing error at lock %+.3f bit, at the end %s, band %.3f bit: %s" % (
        error, "not measured" if settled is None else "%+.3f bit" % settled, TIM_LOCK_BAND_BITS,
        "pass" if good else "FAIL"))
    return good


# DELIVERED BITS IN THE SETTLED BAND
# Every bit delivered in TRACK under both locks must have been read inside the settled band. The
# strobe record carries the timing lock level at each strobe but not whether the strobe was
# delivered, so the passes are told apart by the reader's jumps: a rewind jumps back twice to one
# target, and the strobes of the second pass are delivered until the reader reaches the live point
# of the first jump. A strobe read live is delivered in TRACK when the status polls around its
# write time show TRACK with both locks. Strobes in a replay are judged on their own timing lock,
# because the polls then describe other samples.
REWIND_JUMP = 64  # ring samples, far more than a strobe ever steps back within one pass
LOWQ_REACH_BITS = 256  # the detector may flag the bits after a dropout for this long
EDGE_BITS = 16  # bits at the onset and the end of the signal that are left unjudged
FLAG_LAG = 256  # bits after a bit whose flags reach it (interface, output)
BEAT_BITS = 8


STATUS_LINE = r"^\[(\d+)\] STATUS (ST_\w+) presence (\d) carrier (\d) timing (\d) frame (\d)"


def status_polls(text):
    """Sample, state and carrier and timing lock of every STATUS line of the bench. The bench prints
    a line whenever a field of it changes, so the last line before a sample holds at that sample."""
    rows = re.findall(STATUS_LINE, text, re.M)
    return [(int(at), state, int(car), int(tim)) for at, state, _, car, tim, _ in rows]


def state_changes(text):
    """Sample and state of the STATUS lines that change the state, presence or frame lock, leaving
    out those that change only the carrier or timing lock."""
    changes = []
    last = None
    for at, state, presence, _, _, frame in re.findall(STATUS_LINE, text, re.M):
        if (state, presence, frame) != last:
            changes.append((at, state))
            last = (state, presence, frame)
    return changes


def tracked(polls, samples):
    """Whether TRACK with carrier and timing lock held at each sample, by the last poll before it."""
    at = np.array([p[0] for p in polls], dtype=np.int64)
    good = np.array([p[1] == "ST_TRACK" and p[2] == 1 and p[3] == 1 for p in polls], dtype=bool)
    last = np.searchsorted(at, samples, side="right") - 1
    return np.where(last >= 0, good[np.maximum(last, 0)], False)


def delivered_strobes(rec, case, polls):
    """Strobes delivered in TRACK (replayed or live) and whether they may go out unflagged."""
    d = decimation(case)
    index = rec[:, 0].astype(np.int64) + (rec[:, 1].astype(np.int64) << 32)
    written = index * d + d - 1
    replay = np.zeros(index.size, dtype=bool)
    settle = np.zeros(index.size, dtype=bool)
    jumps = np.nonzero(np.diff(index) < -REWIND_JUMP)[0]
    k = 0
    while k + 1 < jumps.size:
        first, second = jumps[k], jumps[k + 1]
        if abs(int(index[second + 1]) - int(index[first + 1])) > REWIND_JUMP:
            k += 1
            continue
        live = written[first]
        settle[first + 1:second + 1] = True
        stop = second + 1 + int(np.argmax(written[second + 1:] >= live)) if np.any(written[second + 1:] >= live) \
            else index.size
        replay[second + 1:stop] = True
        k += 2
    margin = int(round(2e-6 * program.F_CLK))
    live_ok = tracked(polls, written) & tracked(polls, written + margin) & ~settle & ~replay
    delivered = np.nonzero(replay | live_ok)[0]

    # A bit takes the flags raised on the FLAG_LAG bits delivered after it, in a raw beat as in a
    # frame, so a bit is left unflagged only when the whole reach read under lock.
    low = np.concatenate((rec[delivered, 3] == 0, np.zeros(FLAG_LAG + BEAT_BITS, dtype=bool)))
    count = np.concatenate(([0], np.cumsum(low)))
    reach = count[np.arange(delivered.size) + FLAG_LAG + BEAT_BITS] - count[:delivered.size]
    unflagged = np.zeros(index.size, dtype=bool)
    unflagged[delivered[reach == 0]] = True
    return replay | live_ok, unflagged


def on_signal(case, seconds):
    """Strobes that fall on the signal, away from its edges and from dropouts and blanks."""
    segments, _ = scenario.build(case)
    seg = segments[0]
    edge = EDGE_BITS * seg.bit_period
    keep = (seconds >= seg.onset + edge) & (seconds < seg.end - edge)
    for event in case.get("dropouts", []) + case.get("blanks", []) + case.get("fades", []):
        start = event["at_us"] * 1e-6 - edge
        end = (event["at_us"] + event["length_us"]) * 1e-6 + LOWQ_REACH_BITS * seg.bit_period
        keep &= (seconds < start) | (seconds >= end)
    return keep


def judge_delivered(case_path, folder):
    """Every bit delivered unflagged by the controller state and both locks must have been read in
    the settled band."""
    with open(case_path) as f:
        case = json.load(f)
    path = os.path.join(folder, TIM_RECORD)
    log = os.path.join(folder, "run.log")
    if not os.path.exists(path) or os.path.getsize(path) < 16 or not os.path.exists(log):
        print("delivered bits in the band: no strobe record or run log: FAIL")
        return False
    rec = np.fromfile(path, dtype="<u4")
    rec = rec[:rec.size - rec.size % 4].reshape(-1, 4)
    polls = status_polls(open(log).read())
    if not polls:
        print("delivered bits in the band: no status poll in the run log: FAIL")
        return False
    delivered, unflagged = delivered_strobes(rec, case, polls)
    seconds = strobe_seconds(rec.astype(np.float64), case)
    judged = unflagged & on_signal(case, seconds)
    if np.count_nonzero(judged) < TIM_SETTLED_STROBES:
        print("delivered bits in the band: %d delivered bits under lock on the signal, fewer than %d: FAIL" % (
            np.count_nonzero(judged), TIM_SETTLED_STROBES))
        return False

    # The band is centred on where the loop settles at the end of the run, as the timing section
    # measures it against the strobe line of the same run. At D = 8 every strobe of a run, live or
    # replayed, sits about a third of a bit from the model's bit centres, while the BER is that
    # of the model, so an absolute band would fail every 10 Mbps case alike.
    raw = strobe_error_bits(rec.astype(np.float64), case)
    tail = raw[np.nonzero(judged)[0][-TIM_SETTLED_STROBES:]]
    settled = float(np.angle(np.mean(np.exp(2j * np.pi * tail))) / (2.0 * np.pi))
    error = raw - settled
    error -= np.round(error)
    outside = judged & (np.abs(error) > TIM_LOCK_BAND_BITS)
    for n in np.nonzero(outside)[0][:10]:
        print("strobe %d at %.2f us on the input, delivered under lock %+.3f bit off" % (
            n, seconds[n] * 1e6, error[n]))
    worst = float(np.max(np.abs(error[judged])))
    print("delivered bits in the band: %d of %d delivered strobes judged, settled %+.3f bit from the model, "
          "%d outside the %.3f bit band without a flag, worst %.3f bit: %s" % (
              np.count_nonzero(judged), np.count_nonzero(delivered), settled, np.count_nonzero(outside),
              TIM_LOCK_BAND_BITS, worst, "FAIL" if np.any(outside) else "pass"))
    return not np.any(outside)


def judge_ber(folder):
    """Each point needs a finished run and at least BER_BITS delivered bits compared with the
    transmitted frames. Flagged frames without a readable number are left out of the scoreboard's
    count, and a good frame far over its bound is most likely matched to the wrong frame, so both
    numbers are printed beside each point."""
    model_path = os.path.join(os.path.dirname(os.path.normpath(folder)), "..", "model", "yardstick.json")
    with open(model_path) as f:
        model = json.load(f)
    ok = True
    for rate in (10e6, 90e6):
        points = []
        complete = True
        for ebn0 in BER_POINTS:
            sub = os.path.join(folder, "r%02d_e%02d" % (rate / 1e6, ebn0))
            ended, _, note = run_ended(sub)
            res = run_result(sub)
            text = open(os.path.join(sub, "run.log")).read() if os.path.exists(os.path.join(sub, "run.log")) else ""
            left_out = len(re.findall(r"flagged frame, .* by position$", text, re.M))
            over = re.search(r"scoreboard: (\d+) good frames over their error bound", text)
            print("%g Mbps %4.1f dB: BER %s over %d bits, %d flagged frames not counted, %s good frames over "
                  "their bound, %s" % (
                      rate / 1e6, ebn0, "not reported" if res["ber"] is None else "%.3e" % res["ber"], res["bits"],
                      left_out, over.group(1) if over else "no count of", note))
            if not ended or res["ber"] is None or res["bits"] < BER_BITS:
                print("%g Mbps %4.1f dB: FAIL, %s" % (
                    rate / 1e6, ebn0, note if not ended else "fewer than %d bits counted" % BER_BITS))
                complete = False
                continue
            points.append({"ebn0_db": ebn0, "ber": res["ber"]})
        rtl = yardstick.ebn0_at(points)
        ref = model["ber"]["%d" % rate]["ebn0_at_1e-3"]
        good = complete and rtl is not None and ref is not None and rtl - ref <= 0.5
        print("%g Mbps: Eb/N0 at 1e-3 RTL %s dB, model %s dB%s: %s" % (
            rate / 1e6, "not reached" if rtl is None else "%.2f" % rtl, "not reached" if ref is None else "%.2f" % ref,
            "" if complete else ", points missing", "pass" if good else "FAIL"))
        ok = ok and good
    return ok


def judge_jitter(folder):
    ok = True
    for name, case in jitter_cases():
        sub = os.path.join(folder, name)
        ended, _, note = run_ended(sub)
        if not ended:
            print("%s: %s: FAIL" % (name, note))
            ok = False
            continue
        path = os.path.join(sub, "phase.bin")
        if not os.path.exists(path) or os.path.getsize(path) < 8 * JITTER_BITS:
            print("%s: no phase record: FAIL" % name)
            ok = False
            continue
        rec = np.fromfile(path, dtype="<u4").reshape(-1, 2)
        index = rec[:, 0].astype(np.int64)
        phase = rec[:, 1].astype(np.float64) * 2.0 * np.pi / 2.0 ** 32
        d = decimation(case)
        changes = state_changes(open(os.path.join(sub, "run.log")).read())
        track = next((n for n, (_, state) in enumerate(changes) if state == "ST_TRACK"), None)
        if track is None or track == 0:
            print("%s: %s: FAIL" % (name, "never in TRACK" if track is None else "TRACK at the first poll"))
            ok = False
            continue

        # A point is measured only in track, so a run that leaves TRACK after its first TRACK fails,
        # because the stretch below would then take in a loss of lock or a second pull-in.
        left = [(at, state) for at, state in changes[track:] if state != "ST_TRACK"]
        if left:
            print("%s: leaves TRACK for %s at sample %s after its first TRACK at sample %s: FAIL" % (
                name, left[0][1], left[0][0], changes[track][0]))
            ok = False
            continue
        # The first record can come from before reset, when there is no ring index yet. Measure from
        # the last reader jump after the reader passed the sample of the status change before the
        # first TRACK, or from that sample when there is no rewind (D = 1), and skip the first 20,000
        # samples of the stretch.
        start = 1 if index.size > 1 and index[1] < index[0] else 0
        live = start + int(np.argmax(index[start:] >= int(changes[track - 1][0]) // d))
        jumps = np.nonzero(np.diff(index[live:]) < 0)[0]
        first = live + (jumps[-1] + 1 if jumps.size else 0) + 20000
        if index.size - first < JITTER_MIN_SAMPLES:
            print("%s: %d phase samples in the measured stretch, fewer than %d: FAIL" % (
                name, max(index.size - first, 0), JITTER_MIN_SAMPLES))
            ok = False
            continue
        segments, chan = scenario.build(case)

        # The probe's ring index moves in steps of four samples, which at 1 Mbps and 10 kHz stamps
        # a sawtooth of 0.045 rad on the error. Each record is timed from a straight line through
        # the index instead, and the largest distance from that line is printed.
        count = np.arange(index.size - first, dtype=np.float64)
        slope, offset = np.polyfit(count, index[first:].astype(np.float64), 1)
        spread = float(np.max(np.abs(index[first:] - (offset + slope * count))))
        t = (offset + slope * count) * d / program.F_CLK
        err = chan.carrier_phase(t) - phase[first:]
        err = np.angle(np.exp(4j * err)) / 4.0
        err -= np.angle(np.mean(np.exp(4j * err))) / 4.0
        bound = program.CAR_TRACK_BLT / 10.0 ** (case["ebn0_db"] / 10.0)
        ratio = np.var(err) / bound
        # Within a factor of two of the bound on either side. A variance far below a lower bound
        # means that the record or its alignment to the channel phase is wrong.
        good = 0.5 <= ratio <= 2.0
        print("%s: %g Mbps, %4.1f dB: variance %.3e rad^2, bound %.3e, ratio %.2f over %d samples "
              "(index within %.1f samples of its line), %s: %s" % (
                  name, case["rate_bps"] / 1e6, case["ebn0_db"], np.var(err), bound, ratio, index.size - first,
                  spread, note, "pass" if good else "FAIL"))
        ok = ok and good
    return ok


def judge_recovery(folder):
    """Every seed must pass. The worst return time is taken over the seeds that were locked when
    the dropout began. A return not seen within the run counts as the worst."""
    ok = True
    for rate in RECOVERY_RATES:
        worst = None
        missed = 0
        unlocked = 0
        passed = 0
        for seed in SEEDS:
            name = "r%02d_seed%02d" % (rate / 1e6, seed)
            sub = os.path.join(folder, name)
            res = run_result(sub)
            path = os.path.join(sub, "run.log")
            text = open(path).read() if os.path.exists(path) else ""
            back = re.search(r"recovery: locks and frame sync back at sample \d+, (\d+) samples after", text)
            figure = int(back.group(1)) / program.F_CLK * 1e6 if back else None
            passed += int(res["passed"])
            if not text:
                note = "no run log"
            elif "no TRACK with all locks before the fault" in text:
                unlocked += 1
                note = "not locked when the dropout began"
            elif figure is None:
                missed += 1
                note = "locks and frame sync not back within the run"
            else:
                worst = figure if worst is None else max(worst, figure)
                note = "back after %.1f us" % figure
            print("%s %s, %s" % (name, "pass" if res["passed"] else "FAIL", note))
        good = passed == len(SEEDS)
        if missed:
            figure_text = "not back within the run on %d seeds" % missed
        elif worst is None:
            figure_text = "none measured"
        else:
            figure_text = "%.1f us" % worst
        print("%g Mbps: %d of %d seeds passed, %d not locked when the dropout began, worst return %s "
              "(bound %.0f us): %s" % (rate / 1e6, passed, len(SEEDS), unlocked, figure_text, RECOVERY_US,
                                       "pass" if good else "FAIL"))
        if missed and worst is not None:
            print("%g Mbps: worst return among the seeds that came back: %.1f us" % (rate / 1e6, worst))
        ok = ok and good
    return ok


def judge(kind, folder, draw=0):
    if kind == "acq":
        return judge_acq(folder, draw)
    if kind == "falselock":
        return judge_count(folder, [name for name, _ in falselock_cases()], 16)
    if kind == "ber":
        return judge_ber(folder)
    if kind == "recovery":
        return judge_recovery(folder)
    return judge_jitter(folder)


if __name__ == "__main__":
    if sys.argv[1] == "band":
        sys.exit(0 if judge_band(sys.argv[2], sys.argv[3]) else 1)
    if sys.argv[1] == "delivered":
        sys.exit(0 if judge_delivered(sys.argv[2], sys.argv[3]) else 1)
    action, kind, folder = sys.argv[1:4]
    draw = int(sys.argv[4]) if len(sys.argv) > 4 else 0
    if action == "write":
        write(kind, folder, draw)
    else:
        verdict = judge(kind, folder, draw)
        print("target %s: %s" % (kind, "MET" if verdict else "NOT MET"))
        sys.exit(0 if verdict else 1)
