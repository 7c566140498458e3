#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table.

Candidate lines are drawn with shuf from the units' RTL, half from control logic and half from the
datapath. Each drawn line gets the first fault from a fixed operator list that applies to it. Rows
already in the table are kept; a later draw only adds rows, enough to bring each kind back to
PER_KIND after rows have left the table, with ids after the highest one used.
"""
import csv
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
RETIRED = ROOT / "dv" / "mutants" / "retired.tsv"  # rows that left the table, never drawn again
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in order on each drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<=(?=[^=])", ">"),
    (r">=", "<"),
    (r"(?<![<-])<(?![<=])", ">="),
    (r"(?<![->])>(?![>=])", "<="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![->:])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"<<<", ">>>"),
    (r"<<", ">>"),
    (r">>>", "<<<"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r"\^", "&"),
]

CONTROL_WORDS = re.compile(
    r"state|_st\b|valid|ready|enable|count|cnt|busy|done|start|clear|lock|flag|pend|commit|"
    r"credit|take|last|mark|rewind|settle|close|timeout|\bif\b|case|irq|wr_|rd_|ptr|full|empty")

# Unit test that runs against mutants of each file, by file name prefix.
TEST_OF = [
    ("bgm_cond_front", "cond_front"),
    ("bgm_cic", "decim"),
    ("bgm_halfband", "decim"),
    ("bgm_decim", "decim"),
    ("bgm_fir", "decim"),
    ("bgm_agc", "agc"),
    ("bgm_presence", "presence"),
    ("bgm_est", "estimator"),
    ("bgm_fft", "estimator"),
    ("bgm_twiddle", "estimator"),
    ("bgm_replay", "replay"),
    ("bgm_spram", "replay"),
    ("bgm_timing", "timing"),
    ("bgm_farrow", "timing"),
    ("bgm_ted", "timing"),
    ("bgm_nco", "nco"),
    ("bgm_sincos", "nco"),
    ("bgm_derotator", "nco"),
    ("bgm_carrier", "carrier"),
    ("bgm_c0", "carrier"),
    ("bgm_costas", "carrier"),
    ("bgm_phase_lock", "carrier"),
    ("bgm_detector", "detector"),
    ("bgm_wiener", "detector"),
    ("bgm_ebn0", "detector"),
    ("bgm_framesync", "framesync"),
    ("bgm_output", "output"),
    ("bgm_regs", "regs"),
    ("bgm_acq_ctrl", "acq_ctrl"),
]


def test_for(name):
    for prefix, test in TEST_OF:
        if name.startswith(prefix):
            return test
    return None


def candidates(files):
    """Logic lines: assignments and conditions outside declarations, comments and assertions."""
    out = []
    for path in files:
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0].rstrip()
            stripped = code.strip()
            if "ifndef SYNTHESIS" in stripped:
                in_assert = True
            if in_assert:
                if stripped.startswith("`endif"):
                    in_assert = False
                continue
            if not stripped or stripped.startswith(("logic", "localparam", "parameter", "input",
                                                     "output", "typedef", "import", "module",
                                                     "end", "begin", "`", "genvar", "function",
                                                     "return", "assert", "assume", "cover")):
                continue
            if not re.search(r"<=|=|\bif\b", stripped):
                continue
            if "{" in stripped and "'{" not in stripped and "=" not in stripped:
                continue
            out.append((path, number, text))
    return out


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        # Skip the assignment operator itself when looking for relational faults.
        head, body = "", code
        match = re.match(r"(\s*[\w\.\[\]:\s]+?\s*(?:<=|=)\s*)(.*)", code)
        if match and pattern in (r"(?<![<>=!])<=(?=[^=])", r"(?<![-])-(?![->:])"):
            head, body = match.group(1), match.group(2)
        new_body, count = re.subn(pattern, replacement, body, count=1)
        if count:
            return head + new_body + sep + comment
    return None


def shuffled(lines, seed_name):
    """Order candidate lines with shuf and a fixed random source."""
    stream = b"".join(hashlib.sha256(f"{seed_name}{i}".encode()).digest() for i in range(8192))
    source = pathlib.Path(tempfile.mkstemp()[1])
    source.write_bytes(stream)
    data = "\n".join(f"{p.relative_to(ROOT)}:{n}" for p, n, _ in lines) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=data, text=True,
                            capture_output=True, check=True)
    source.unlink()
    order = result.stdout.split()
    index = {f"{p.relative_to(ROOT)}:{n}": (p, n, t) for p, n, t in lines}
    return [index[key] for key in order]


def main():
    files = sorted(p for p in (ROOT / "rtl").glob("bgm_*.sv")
                   if p.name not in ("bgm_pkg.sv", "bgm_top.sv") and test_for(p.stem))
    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows}
    retired_rows = []
    if RETIRED.exists():
        with RETIRED.open() as handle:
            retired_rows = list(csv.DictReader(handle, delimiter="\t"))
    retired = {(r["file"], r["old"]) for r in retired_rows}
    lines = [c for c in candidates(files) if (str(c[0].relative_to(ROOT)), str(c[1])) not in taken
             and (str(c[0].relative_to(ROOT)), c[2].strip()) not in retired]
    control = [c for c in lines if CONTROL_WORDS.search(c[2])]
    datapath = [c for c in lines if not CONTROL_WORDS.search(c[2])]
    next_id = max((int(r["id"][1:]) for r in rows + retired_rows), default=0) + 1
    for kind, pool in (("control", control), ("datapath", datapath)):
        drawn = sum(1 for r in rows if r["kind"] == kind)
        for path, number, text in shuffled(pool, "bilby-mutants"):
            if drawn >= PER_KIND:
                break
            new = mutate(text)
            if new is None or new == text:
                continue
            drawn += 1
            rows.append({"id": f"M{next_id:02d}", "file": str(path.relative_to(ROOT)),
                         "line": str(number), "kind": kind, "old": text.strip(),
                         "new": new.strip(), "test": f"unit-{test_for(path.stem)}"})
            next_id += 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


PER_KIND = 15

if __name__ == "__main__":
    main()
