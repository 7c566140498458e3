import argparse
import collections
import pathlib
import re
import sys


def read_points(path):
    # A point is a string of key/value pairs: \x01 before each key, \x02 between key and value
    points = []
    for line in open(path, encoding="latin-1"):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    # A file named without lines is excluded whole
    exclusions = collections.defaultdict(set)
    whole = set()
    problems = []
    if not path.exists():
        return exclusions, whole, problems
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"([^\s:]+)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
        if not match:
            problems.append(f"{path}:{number}: needs <file>[:<line>[-<line>]] and a reason")
            continue
        source = match.group(1)
        if not pathlib.Path(source).is_file():
            problems.append(f"{path}:{number}: {source} does not exist")
            continue
        if match.group(2) is None:
            whole.add(source)
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions[source].update(range(first, last + 1))
    return exclusions, whole, problems


def ranges(lines):
    spans = []
    for line in sorted(lines):
        if spans and line == spans[-1][1] + 1:
            spans[-1][1] = line
        else:
            spans.append([line, line])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Plan rows of doc/verification.rst, named by the second word of a bench cover point (c_<row>_<event>)
PLAN_ROWS = [
    "clean",
    "doppler",
    "backpressure",
    "hw_reset",
    "soft_reset",
    "bin_edge",
    "quarter_rate",
    "phase_jump",
    "agc_burst",
    "rate_change",
    "dropout",
    "noise",
    "disable",
    "apb",
]


def plan_row(name):
    for row in PLAN_ROWS:
        if name.startswith(f"c_{row}_"):
            return row
    return "?"


def cover_name(page, comment):
    # Verilator puts the label of a cover property in the comment and the scope in the page
    return comment or page.split("/", 1)[-1]


def read_unhit(path):
    allowed = {}
    problems = []
    if path is None or not path.exists():
        return allowed, problems
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            problems.append(f"{path}:{number}: needs a cover point and a reason")
            continue
        allowed[parts[0]] = parts[1]
    return allowed, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--filelist", type=pathlib.Path)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--label", help="print only the total, under this name")
    parser.add_argument("--unhit", type=pathlib.Path, help="cover points allowed to stay unhit")
    parser.add_argument("--bench", help="source prefix whose cover points must all be hit")
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions, whole, problems = read_exclusions(args.exclusions)
    for problem in problems:
        print(problem)

    # Merge instances and runs
    # A line is covered when every line point spanning it was hit in some instance. Branches are
    # the v_branch points (both arms of each if and ?:, the implicit else included) and case items.
    line_hits = collections.defaultdict(lambda: collections.defaultdict(int))
    branch_hits = collections.defaultdict(lambda: collections.defaultdict(int))
    branch_lines = collections.defaultdict(dict)
    excluded_keys = collections.defaultdict(set)
    user_hits = collections.defaultdict(int)
    for point in points:
        source = point.get("f", "")
        kind = point.get("page", "").split("/")[0]
        if kind == "v_user":
            user_hits[(source, point.get("l"), point.get("page"), point.get("o", ""))] += point["count"]
            continue
        if not source.startswith("rtl/"):
            continue
        lines = line_set(point.get("S", point.get("l", "")))
        key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
        if source in whole or lines & exclusions.get(source, set()):
            excluded_keys[source].add(key)
        if kind == "v_line":
            for line in lines:
                line_hits[source][(line, key)] += point["count"]
            if point.get("o") == "case":
                branch_hits[source][key] += point["count"]
                branch_lines[source][key] = lines
        elif kind == "v_branch":
            branch_hits[source][key] += point["count"]
            branch_lines[source][key] = lines

    def measure(source, keep):
        covered = collections.defaultdict(lambda: True)
        for (line, key), count in line_hits[source].items():
            if keep(key):
                covered[line] = covered[line] and count > 0
        missed_lines = {line for line, hit in covered.items() if not hit}
        branches = {key: count for key, count in branch_hits[source].items() if keep(key)}
        for key, count in branches.items():
            if count == 0:
                missed_lines |= branch_lines[source][key]
        lines_hit = len(covered) - sum(1 for hit in covered.values() if not hit)
        branches_hit = sum(1 for count in branches.values() if count > 0)
        return [lines_hit, len(covered), branches_hit, len(branches)], missed_lines

    def figures(counts):
        return (
            f"{counts[0]:5}/{counts[1]:<5}{percent(*counts[:2]):6.1f}%"
            f" {counts[2]:5}/{counts[3]:<5}{percent(*counts[2:]):6.1f}%"
        )

    # Per file
    # An excluded file still shows its own figures, and only the reference total counts them.
    show = print if args.label is None else (lambda *_: None)
    show(f"{'file':30} {'lines':>18} {'branches':>18}  uncovered lines")
    total = [0, 0, 0, 0]
    reference = [0, 0, 0, 0]
    for source in sorted(set(line_hits) | set(branch_hits)):
        everything, _ = measure(source, lambda key: True)
        reference = [a + b for a, b in zip(reference, everything)]
        if source in whole:
            show(f"{source:30} {figures(everything)}  excluded, see {args.exclusions}")
            continue
        counts, missed_lines = measure(source, lambda key: key not in excluded_keys[source])
        total = [a + b for a, b in zip(total, counts)]
        note = f" ({len(excluded_keys[source])} points excluded)" if excluded_keys[source] else ""
        show(f"{source:30} {figures(counts)}  {ranges(missed_lines)}{note}")

    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{args.label or 'hand-written total':30} {figures(total)}")

    if args.label is not None:
        return 0

    print(f"{'including the exclusions':30} {figures(reference)}  for reference only")
    for source in sorted(whole | set(exclusions)):
        if source not in line_hits and source not in branch_hits:
            print(f"{args.exclusions}: {source} is excluded but no run measured it")

    # Files of the design that no run compiled
    if args.filelist:
        design = [name for name in args.filelist.read_text().split() if name.startswith("rtl/")]
        absent = [name for name in design if name not in line_hits and name not in branch_hits]
        if absent:
            print("not measured (no run compiles them or they hold no code): " + " ".join(absent))

    # Cover points of the benches
    allowed, unhit_problems = read_unhit(args.unhit)
    problems += unhit_problems
    for problem in unhit_problems:
        print(problem)
    names = collections.defaultdict(int)
    rows = {}
    for (source, line, page, comment), count in user_hits.items():
        name = cover_name(page, comment)
        names[(source, name)] += count
        rows[(source, name)] = line
    print(f"cover points: {len(names)}")
    print(f"  {'hits':>10}  {'plan row':14} {'cover point':34} source")
    missed = []
    for (source, name), count in sorted(names.items()):
        gated = args.bench is not None and source.startswith(args.bench)
        note = ""
        if gated and count == 0:
            if name in allowed:
                note = f"  unhit, listed: {allowed[name]}"
            else:
                note = "  UNHIT"
                missed.append(name)
        elif gated and name in allowed:
            note = "  hit but listed in the unhit file"
        row = plan_row(name) if gated else "-"
        print(f"  {count:10}  {row:14} {name:34} {source}:{rows[(source, name)]}{note}")
    if args.bench is not None:
        bench_names = {name for source, name in names if source.startswith(args.bench)}
        for name in sorted(set(allowed) - bench_names):
            problems.append(f"{args.unhit}: {name} is not a cover point of {args.bench}")
            print(problems[-1])
    if missed:
        print(f"cover points unhit and not listed in {args.unhit}: {' '.join(missed)}")

    ok = not problems and not missed and line_total >= args.minimum and branch_total >= args.minimum
    print(f"coverage {'PASS' if ok else 'FAIL'}: hand-written lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"required {args.minimum:.0f}% each, {len(missed)} cover points unhit")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
