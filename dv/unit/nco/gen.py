#!/usr/bin/env python3
"""Expected rewind step-back for tb_nco from an integer model of the frequency and ramp words."""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen_sincos_table  # noqa: E402

OUT = Path(sys.argv[1])
OUT.mkdir(parents=True, exist_ok=True)

# The committed sine table must be the generator's output
TABLE = Path(__file__).resolve().parents[3] / "rtl" / "bgm_sincos_table.sv"
if TABLE.read_text() != gen_sincos_table.render():
    sys.exit(f"{TABLE.name} differs from gen_sincos_table.py output")

LEAD = 50  # samples sent between the loads and the settle pass

CASES = [
    # est_freq, nco_scale, ramp word (RAMP register), settle samples
    (123456789, 2237, 5000, 300),
    (-987654321, 9000, -70000, 1000),
    (2000000000, 65535, 123456, 4000),
]


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


with open(OUT / "nco_rewind.txt", "w") as fh:
    for est, scale, ramp, n in CASES:
        ramp_ext = wrap(ramp << 8, 40)
        freq = wrap(est * scale, 56)
        for _ in range(LEAD):
            freq = wrap(freq + (ramp_ext >> 8), 56)
        exact = 0
        f = freq
        # The increments between the first settle sample and the first delivery sample are
        # the words in effect after each settle sample.
        for _ in range(n):
            f = wrap(f + (ramp_ext >> 8), 56)
            exact += f >> 24
        closed = (n * freq + n * (n + 1) // 2 * (ramp_ext >> 8)) >> 24
        fh.write(f"{est} {scale} {ramp} {n} {exact % 2**32} {closed % 2**32}\n")
