#!/usr/bin/env python3
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
MODEL = os.path.join(ROOT, "dv", "model")
sys.path.insert(0, MODEL)

import targets  # noqa: E402

SEED_STEP = 7919  # keeps the drawn seeds apart from every case's own seed


def runs(seeds, names):
    for name in names:
        with open(os.path.join(ROOT, "dv", "tests", "cases", name + ".json")) as f:
            case = json.load(f)
        for k in range(seeds):
            yield "%s_s%d" % (name, k), dict(case, seed=case["seed"] + SEED_STEP * (k + 1))


def write(folder, seeds, names):
    os.makedirs(folder, exist_ok=True)
    for run, case in runs(seeds, names):
        sub = os.path.join(folder, run)
        os.makedirs(sub, exist_ok=True)
        with open(os.path.join(sub, "case.json"), "w") as out:
            json.dump(case, out, indent=1)
        subprocess.run([sys.executable, os.path.join(MODEL, "case.py"), os.path.join(sub, "case.json"), sub],
                       check=True)


def judge(folder, seeds, names):
    failed = 0
    for run, case in runs(seeds, names):
        res = targets.run_result(os.path.join(folder, run))
        failed += not res["passed"]
        print("%s (seed %d) %s" % (run, case["seed"], "pass" if res["passed"] else "FAIL"))
    total = seeds * len(names)
    print("%d of %d runs passed" % (total - failed, total))
    return failed == 0


if __name__ == "__main__":
    action, folder, seeds, names = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4:]
    if action == "write":
        write(folder, seeds, names)
    else:
        verdict = judge(folder, seeds, names)
        print("target margins: %s" % ("MET" if verdict else "NOT MET"))
        sys.exit(0 if verdict else 1)
