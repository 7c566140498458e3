#!/usr/bin/env python3
"""Float-model yardsticks: BER against Eb/N0 and phase-error variance against the MCRB.

Usage: yardstick.py OUTDIR [--bits N]
"""
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import receiver  # noqa: E402
import scenario  # noqa: E402

ONSET_US = 20.0
PULL_BITS = 2000
SKIP_BITS = 4000


def simulate(rate, ebn0_db, nbits, seed, freq_hz=200e3, ramp_hz_s=3000.0, points=2048, track_ted="arm"):
    """BER, slips and phase-error variance of the float receiver on one seeded run."""
    duration = (nbits + SKIP_BITS + 200) / rate * 1e6 + ONSET_US
    case = {"seed": seed, "rate_bps": rate, "duration_us": duration, "onset_us": ONSET_US,
            "ebn0_db": ebn0_db, "freq_hz": freq_hz, "ramp_hz_s": ramp_hz_s, "phase_deg": 11.0 * seed,
            "timing_offset": (0.37 * seed) % 1.0, "start_bit": 0}
    segments, chan = scenario.build(case)
    x = np.concatenate([i.astype(float) + 1j * q.astype(float) for _, i, q, _ in scenario.samples(case, segments, chan)])
    rx = receiver.Receiver(rate, track_ted=track_ted)
    xd = rx.decimate(x / chan.amplitude)
    start = int(ONSET_US * 1e-6 * rx.fs) + 8
    freq, peak_to_mean = rx.estimate(xd, start, points)
    out = rx.run(xd, start, freq, pull_bits=PULL_BITS, carrier=chan.carrier_phase)
    hard = (receiver.equalize(out["soft"]) < 0).astype(np.uint8)
    errors, total, slips = receiver.count_errors(hard[SKIP_BITS:], segments[0].bits, near=SKIP_BITS)

    err = np.angle(np.exp(4j * out["phase_err"][SKIP_BITS * receiver.SPS:])) / 4.0
    err -= np.angle(np.mean(np.exp(4j * err))) / 4.0
    bound = rx.car_track_blt / 10.0 ** (ebn0_db / 10.0)
    return {"rate": rate, "ebn0_db": ebn0_db, "errors": errors, "bits": total, "slips": slips,
            "ber": errors / max(total, 1), "est_error_hz": freq - freq_hz, "peak_to_mean_db": peak_to_mean,
            "phase_var": float(np.var(err)), "mcrb": bound, "jitter_ratio": float(np.var(err) / bound)}


def ebn0_at(points, target=1e-3):
    """Eb/N0 where the BER crosses target, by interpolation of log10(BER)."""
    pts = sorted((p["ebn0_db"], p["ber"]) for p in points if p["ber"] > 0)
    for (e0, b0), (e1, b1) in zip(pts, pts[1:]):
        if b0 >= target >= b1:
            t = (np.log10(b0) - np.log10(target)) / (np.log10(b0) - np.log10(b1))
            return e0 + t * (e1 - e0)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--track-ted", default="arm", choices=("arm", "squared"),
                        help="timing detector in track: the active arm as in the RTL, or the squared signal")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)

    result = {"ber": {}, "jitter": []}
    for rate in (10e6, 90e6):
        points = [simulate(rate, e, args.bits, seed=7, track_ted=args.track_ted) for e in (5.0, 6.0, 7.0, 8.0)]
        for p in points:
            print("BER %5.1f Mbps %4.1f dB: %.3e (%d/%d, %d slips)" % (rate / 1e6, p["ebn0_db"], p["ber"], p["errors"],
                                                                     p["bits"], p["slips"]))
        result["ber"]["%d" % rate] = {"points": points, "ebn0_at_1e-3": ebn0_at(points)}
        print("Eb/N0 at BER 1e-3, %g Mbps: %s dB" % (rate / 1e6, result["ber"]["%d" % rate]["ebn0_at_1e-3"]))

    for ebn0 in (5.0, 7.0, 10.0):
        ratios = [simulate(10e6, ebn0, min(args.bits, 60000), seed=s, track_ted=args.track_ted)["jitter_ratio"]
                  for s in (1, 2, 3, 4)]
        result["jitter"].append({"ebn0_db": ebn0, "ratios": ratios, "mean_ratio": float(np.mean(ratios))})
        print("phase variance / MCRB at %4.1f dB: %.2f (seeds %s)" % (ebn0, np.mean(ratios),
                                                                       " ".join("%.2f" % r for r in ratios)))

    name = "yardstick.json" if args.track_ted == "arm" else "yardstick_%s.json" % args.track_ted
    with open(os.path.join(args.outdir, name), "w") as out:
        json.dump(result, out, indent=1)


if __name__ == "__main__":
    main()
