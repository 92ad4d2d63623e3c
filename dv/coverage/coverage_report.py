#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

RECORD = re.compile(r"^C '(.*)' (\d+)$")
# Line points with these comments open one arm of an if or a case
ARM_COMMENTS = {"if", "else", "elsif", "case"}


def parse(path):
    points = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = RECORD.match(line)
        if not match:
            raise SystemExit(f"{path}:{number}: cannot parse: {line[:120]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                raise SystemExit(f"{path}:{number}: field without a value: {item!r}")
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise SystemExit(f"{path}:{number}: record without '{key}'")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def load_exclusions(path):
    # Each line names a file, a line and a reason: rtl/ub_x.sv 120 reason. Line 0 stands for
    # a whole file that has no points at all.
    rules = {}
    if path is None:
        return rules
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or not parts[1].isdigit():
            raise SystemExit(f"{path}:{number}: want 'file line reason': {line}")
        rules[(parts[0], int(parts[1]))] = parts[2]
    return rules


def span_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL.")
    parser.add_argument("data", type=Path)
    parser.add_argument("--root", type=Path, required=True, help="the repository")
    parser.add_argument("--exclusions", type=Path)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--report", type=Path)
    args = parser.parse_args()

    root = args.root.resolve()
    exclusions = load_exclusions(args.exclusions)
    used_exclusions = set()

    # A point counts once per source position, hit if any instance hit it
    lines = defaultdict(lambda: defaultdict(dict))
    arms = defaultdict(dict)
    for fields in parse(args.data):
        source = Path(os.path.normpath(root / fields["f"])) if not os.path.isabs(fields["f"]) \
            else Path(os.path.normpath(fields["f"]))
        try:
            name = str(source.relative_to(root))
        except ValueError:
            continue
        if not name.startswith("rtl/"):
            continue
        line = int(fields["l"])
        if (name, line) in exclusions:
            used_exclusions.add((name, line))
            continue
        hit = fields["count"] > 0
        key = (line, fields.get("n", ""), fields["o"])
        if fields["t"] == "line":
            for covered in span_lines(fields):
                lines[name][covered][key] = lines[name][covered].get(key, False) or hit
        if fields["t"] == "branch" or fields["o"] in ARM_COMMENTS:
            arms[name][key] = arms[name].get(key, False) or hit

    if not lines:
        raise SystemExit(f"{args.data}: no RTL coverage points under {root / 'rtl'}")
    # A module that no bench reached has no points at all and would drop out of the totals
    absent = []
    for source in sorted((root / "rtl").glob("*.sv")):
        name = str(source.relative_to(root))
        if re.search(r"^\s*module\s", source.read_text(), re.MULTILINE) and name not in lines \
                and name not in arms:
            if (name, 0) in exclusions:
                used_exclusions.add((name, 0))
            else:
                absent.append(name)
    for name in absent:
        print(f"{name}: no coverage points, no bench reaches it")
    unused = set(exclusions) - used_exclusions
    for name, line in sorted(unused):
        print(f"exclusion {name}:{line} matches no point")

    rows = []
    total = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(arms)):
        # A line is covered when every point that spans it was hit
        line_hit = sum(1 for hits in lines[name].values() if all(hits.values()))
        line_all = len(lines[name])
        arm_hit = sum(1 for hit in arms[name].values() if hit)
        arm_all = len(arms[name])
        total = [total[0] + line_hit, total[1] + line_all, total[2] + arm_hit, total[3] + arm_all]
        rows.append((name, line_hit, line_all, arm_hit, arm_all))

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    out = [f"{'file':40s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}"]
    for name, line_hit, line_all, arm_hit, arm_all in rows:
        out.append(f"{name:40s} {line_hit:6d}/{line_all:<6d} {percent(line_hit, line_all):6.1f} "
                   f"{arm_hit:6d}/{arm_all:<6d} {percent(arm_hit, arm_all):6.1f}")
    line_pct = percent(total[0], total[1])
    arm_pct = percent(total[2], total[3])
    out.append(f"{'total':40s} {total[0]:6d}/{total[1]:<6d} {line_pct:6.1f} "
               f"{total[2]:6d}/{total[3]:<6d} {arm_pct:6.1f}")
    out.append(f"{len(used_exclusions)} exclusions used, target {args.target:.0f}% of lines and "
               f"branches")
    if args.report:
        missed = []
        for name in sorted(lines):
            for line in sorted(lines[name]):
                if not all(lines[name][line].values()):
                    missed.append(f"{name}:{line} line")
        for name in sorted(arms):
            for (line, column, comment), hit in sorted(arms[name].items()):
                if not hit:
                    missed.append(f"{name}:{line}:{column} {comment}")
        args.report.write_text("\n".join(out + ["", "missed:"] + missed) + "\n")
    print("\n".join(out))
    met = line_pct >= args.target and arm_pct >= args.target and not unused and not absent
    print(f"coverage {'met' if met else 'missed'}: lines {line_pct:.1f}%, branches {arm_pct:.1f}%")
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
