#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its catching test.

These are deliberate test bugs. Each lives only in a copy under the build folder, never in the product.
A mutant is killed when its test fails at run time (a check or the cycle watchdog). A build error or a
wall-clock time-out is not a kill. The run fails if a mutant survives without a waiver, or if a row
cannot be applied.
"""
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
WORK = ROOT / "build" / "mutants"
TIMEOUT = 900


def waived():
    if not WAIVERS.exists():
        return {}
    with WAIVERS.open() as handle:
        return {r["id"]: r["reason"] for r in csv.DictReader(handle, delimiter="\t")}


def run_one(row):
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in ("rtl", "dv", "Makefile", "syn"):
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name)
        elif source.exists():
            shutil.copy(source, copy / name)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # The file may have moved since the draw: take the line only where its text is unique.
        matches = [k for k, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    test = row["test"]
    unit = test.removeprefix("unit-")
    env = dict(os.environ, TMPDIR="/tmp")
    # Verilator accepts some out-of-range selects that the shipped build refuses, so a mutant must
    # first pass slang on the whole design, or it does not build and leaves the table.
    check = subprocess.run(["slang", "-q", "-f", "rtl/bgm_top.f", "--top", "bgm_top"], cwd=copy,
                           capture_output=True, text=True, env=env)
    if check.returncode != 0:
        (copy / "result.log").write_text(check.stdout + check.stderr)
        return row, "does not build"
    try:
        build = subprocess.run(
            ["make", "--no-print-directory", "-C", str(copy), test, "BUILD=build"],
            capture_output=True, text=True, timeout=TIMEOUT, env=env)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    log = build.stdout + build.stderr
    (copy / "result.log").write_text(log)
    run_log = copy / "build" / "unit" / unit / "run.log"
    if build.returncode == 0:
        return row, "survived"
    if not run_log.exists():
        return row, "build error"
    return row, "killed"


def main():
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    only = set(sys.argv[1:])
    if only:
        rows = [r for r in rows if r["test"] in only or r["id"] in only]
    if not rows:
        print("mutants: no rows to run")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    waivers = waived()
    bad = 0
    killed = 0
    # The first mutant of each test is started ahead of the rest, so that its build fills the
    # compiler cache for the later mutants of the same bench. Verdicts are printed in table order.
    first = {}
    for row in rows:
        first.setdefault(row["test"], row["id"])
    order = sorted(rows, key=lambda r: first[r["test"]] != r["id"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        futures = {row["id"]: pool.submit(run_one, row) for row in order}
        for row, verdict in (futures[r["id"]].result() for r in rows):
            note = ""
            if verdict == "killed":
                killed += 1
            elif verdict == "survived" and row["id"] in waivers:
                note = f" (waived: {waivers[row['id']]})"
            else:
                bad += 1
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {verdict}{note}")
    if len(waivers) > 2:
        print("mutants: more than two waivers")
        bad += 1
    print(f"mutants: {killed} of {len(rows)} killed")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
