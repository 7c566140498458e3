#!/usr/bin/env python3
import re
import sys

LITERAL = re.compile(r"(-?)\s*(\d+)'s?([dhb])([0-9a-fA-F_]+)")
BASES = {"d": 10, "h": 16, "b": 2}


def main(path, name):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"localparam\s+logic\s+[^=]*\b%s\s*=\s*\{([^;]*)\};" % re.escape(name), text)
    if not match:
        sys.exit("%s: no packed localparam %s" % (path, name))
    value = 0
    total = 0
    for sign, width, base, digits in LITERAL.findall(match.group(1)):
        width = int(width)
        number = int(digits.replace("_", ""), BASES[base])
        if sign:
            number = -number
        value = (value << width) | (number & ((1 << width) - 1))
        total += width
    if total == 0:
        sys.exit("%s: %s has no sized literals" % (path, name))
    print("%d'h%0*X" % (total, (total + 3) // 4, value))


if __name__ == "__main__":
    main(*sys.argv[1:])
