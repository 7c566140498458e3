#!/usr/bin/env python3
import json
import sys

FLOP_LIMIT = 4096  # bits, larger RAMs must go through bgm_spram to a macro


def main():
    with open(sys.argv[1], encoding="utf-8") as handle:
        design = json.load(handle)

    rows = []
    for module, body in design["modules"].items():
        for name, cell in body["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            params = cell["parameters"]
            depth = int(params["SIZE"], 2)
            width = int(params["WIDTH"], 2)
            writable = int(params.get("WR_PORTS", "1"), 2) > 0
            rows.append((depth * width, depth, width, writable, module.split("$")[-1], name))

    failed = False
    print("== ARRAYS")
    for bits, depth, width, writable, module, name in sorted(rows, reverse=True):
        kind = "RAM" if writable else "ROM"
        note = ""
        if writable and bits > FLOP_LIMIT:
            note = "  over the flop limit"
            failed = True
        print(f"{kind} {depth:5d} x {width:3d} {bits:6d} bits  {module} {name}{note}")
    print("FAIL writable array over 4096 bits" if failed else "arrays PASS")


if __name__ == "__main__":
    main()
