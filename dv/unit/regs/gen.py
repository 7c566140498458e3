import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import regmap  # noqa: E402

KIND_CODE = {"ID": 1, "CTRL": 2, "RO": 3, "W1C": 4, "RW": 5, "CNT": 6, "C0DATA": 7}


def main():
    out = sys.argv[1]
    root = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
    offsets, _, _ = regmap.package_offsets(os.path.join(root, "rtl", "bgm_pkg.sv"))
    with open(os.path.join(out, "regmap.txt"), "w") as f:
        for name, kind, fields in regmap.REGISTERS:
            f.write("%03x %d %08x %08x\n" % (offsets[name], KIND_CODE[kind],
                                            regmap.mask_of(fields), regmap.reset_of(fields)))
    with open(os.path.join(out, "c0.txt"), "w") as f:
        for tap in regmap.c0_taps():
            f.write("%04x\n" % tap)


if __name__ == "__main__":
    main()
