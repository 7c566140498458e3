import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(HERE, "..", "regs"))
import regmap  # noqa: E402


def parse_header(text):
    defines = {}
    for m in re.finditer(r"^#define\s+(BGM_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", text, re.M):
        if m.group(1) in defines:
            raise ValueError("duplicate define " + m.group(1))
        defines[m.group(1)] = int(m.group(2), 0)
    loose = [line for line in text.splitlines()
             if line.startswith("#define BGM_") and len(line.split()) > 2
             and line.split()[1] not in defines]
    return defines, loose


def expected(pkg_text):
    offsets, ints, block_id = regmap.package_offsets_from_text(pkg_text)
    want = {"BGM_BLOCK_ID": block_id, "BGM_C0_TAPS": ints["C0_TAPS"],
            "BGM_C0_COEFS": ints["C0_COEFS"], "BGM_NUM_COUNTERS": ints["NUM_COUNTERS"]}
    for name, value in offsets.items():
        want["BGM_REG_" + name] = value
    for key, value in ints.items():
        if key.startswith("USER_") and key != "USER_FAULT_W":
            field = key[5:-4] if key.endswith("_LSB") else key[5:]
            width = 2 if field == "ROT" else 1
            want["BGM_TUSER_%s_SHIFT" % field] = value
            want["BGM_TUSER_%s_MASK" % field] = ((1 << width) - 1) << value
    want["BGM_TUSER_FLAGGED_MASK"] = ((1 << ints["USER_FAULT_W"]) - 1) | (1 << ints["USER_SKIP"])
    for name, kind, fields in regmap.REGISTERS:
        if kind in ("CNT", "ID"):
            continue
        if kind == "RW":
            want["BGM_%s_RESET" % name] = regmap.reset_of(fields)
        for field, lsb, width, _ in fields:
            want["BGM_%s_%s_SHIFT" % (name, field)] = lsb
            want["BGM_%s_%s_MASK" % (name, field)] = ((1 << width) - 1) << lsb
    return want, ints


def package_bits(ints):
    """Bit positions that the package itself fixes, by header name."""
    bits = {}
    for key, value in ints.items():
        for prefix, reg in (("CTRL_", "CTRL"), ("STATUS_", "STATUS"), ("IRQ_", None)):
            if key.startswith(prefix) and key != "IRQ_W" and not key.startswith("NUM_"):
                field = key[len(prefix):]
                if field.endswith("_LSB"):
                    field = field[:-4]
                if reg is None:
                    bits["BGM_IRQ_STATUS_%s_SHIFT" % field] = value
                    bits["BGM_IRQ_ENABLE_%s_SHIFT" % field] = value
                else:
                    bits["BGM_%s_%s_SHIFT" % (reg, field)] = value
    return bits


def check(header_text, pkg_text):
    errors = []
    have, loose = parse_header(header_text)
    for line in loose:
        errors.append("unparsed define: " + line)
    want, ints = expected(pkg_text)
    for name, value in want.items():
        if name not in have:
            errors.append("missing " + name)
        elif have[name] != value:
            errors.append("%s is 0x%X, expected 0x%X" % (name, have[name], value))
    for name in have:
        if name not in want:
            errors.append("unexpected " + name)
    for name, value in package_bits(ints).items():
        if have.get(name) != value:
            errors.append("%s differs from the package (%s)" % (name, value))
    if len([k for k in ints if k.startswith("IRQ_") and k != "IRQ_W"]) != ints["NUM_IRQ"]:
        errors.append("package interrupt count")
    return errors


def main():
    out = sys.argv[1]
    header = open(os.path.join(ROOT, "sw", "bgm_regs.h")).read()
    pkg = open(os.path.join(ROOT, "rtl", "bgm_pkg.sv")).read()
    errors = check(header, pkg)

    # The checker must reject a header with one offset, one mask and one reset value changed.
    for old, new in ((r"(#define BGM_REG_DECIM )0x100u", r"\g<1>0x104u"),
                     (r"(#define BGM_CTRL_COMMIT_MASK )0x00000004u", r"\g<1>0x00000008u"),
                     (r"(#define BGM_TICK_DIV_RESET )0x00000168u", r"\g<1>0x00000167u"),
                     (r"(#define BGM_TUSER_SKIP_SHIFT )12u", r"\g<1>11u")):
        broken = re.sub(old, new, header)
        if broken == header or not check(broken, pkg):
            errors.append("checker accepted a corrupted header (%s)" % old)

    with open(os.path.join(out, "header_check.txt"), "w") as f:
        f.write("PASS\n" if not errors else "FAIL\n")
        for error in errors:
            f.write(error + "\n")
    with open(os.path.join(out, "offsets.txt"), "w") as f:
        have, _ = parse_header(header)
        for name, value in sorted(have.items()):
            if name.startswith("BGM_REG_"):
                f.write("%s %x\n" % (name[8:], value))
    for error in errors:
        print(error)


if __name__ == "__main__":
    main()
