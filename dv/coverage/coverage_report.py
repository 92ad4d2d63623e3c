#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

RECORD = re.compile(r"^C '(.*)' (\d+)$")
# A cover point of the plan, bare or after the file name of its module (ub_pulse_seq.c_landing)
NAME = re.compile(r"``((?:\w+\.)?\w+)``")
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


def plan_cover_points(path):
    # Names in the cover-points column of every list-table of the plan that has one
    names = []
    lines = path.read_text().splitlines()
    number = 0
    while number < len(lines):
        if lines[number].strip() != ".. list-table::":
            number += 1
            continue
        rows = []
        number += 1
        while number < len(lines) and (not lines[number].strip() or lines[number].startswith(" ")):
            text = lines[number].strip()
            if text.startswith("* - "):
                rows.append([text[4:]])
            elif text == "* -":
                rows.append([""])
            elif rows and (text.startswith("- ") or text == "-"):
                rows[-1].append(text[2:])
            elif rows and text and not text.startswith(":"):
                rows[-1][-1] += " " + text
            number += 1
        if rows and "cover points" in [cell.strip() for cell in rows[0]]:
            column = [cell.strip() for cell in rows[0]].index("cover points")
            for row in rows[1:]:
                if len(row) != len(rows[0]):
                    raise SystemExit(f"{path}: row {row[0]!r} has {len(row)} cells, the header "
                                     f"{len(rows[0])}")
                names += [name for name in NAME.findall(row[column]) if name not in names]
    return names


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
    parser.add_argument("--plan", type=Path, required=True,
                        help="test plan whose cover-points column names the points to reach")
    parser.add_argument("--tests", default="", help="top-level tests that ran")
    parser.add_argument("--units", default="", help="coverage data of the unit benches that ran")
    parser.add_argument("--report", type=Path)
    args = parser.parse_args()

    root = args.root.resolve()
    exclusions = load_exclusions(args.exclusions)
    used_exclusions = set()

    # A point counts once per source position, hit if any instance hit it
    lines = defaultdict(lambda: defaultdict(dict))
    arms = defaultdict(dict)
    covers = defaultdict(lambda: defaultdict(int))
    for fields in parse(args.data):
        if fields["t"] == "user":
            covers[fields["o"]][Path(fields["f"]).stem] += fields["count"]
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

    tests = args.tests.split()
    units = [Path(data).parent.name for data in args.units.split()]
    out = [f"top-level tests on the small build ({len(tests)}): {' '.join(tests)}",
           f"unit benches ({len(units)}): {' '.join(units)}", "",
           f"{'file':40s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}"]
    for name, line_hit, line_all, arm_hit, arm_all in rows:
        out.append(f"{name:40s} {line_hit:6d}/{line_all:<6d} {percent(line_hit, line_all):6.1f} "
                   f"{arm_hit:6d}/{arm_all:<6d} {percent(arm_hit, arm_all):6.1f}")
    line_pct = percent(total[0], total[1])
    arm_pct = percent(total[2], total[3])
    out.append(f"{'total':40s} {total[0]:6d}/{total[1]:<6d} {line_pct:6.1f} "
               f"{total[2]:6d}/{total[3]:<6d} {arm_pct:6.1f}")
    out.append(f"target {args.target:.0f}% of lines and branches")
    out += ["", "excluded:"]
    for name, line in sorted(used_exclusions):
        out.append(f"  {name} {'whole file' if line == 0 else f'line {line}'}: "
                   f"{exclusions[(name, line)]}")
    # A bare name that two modules use cannot tell which one was reached, so it fails.
    planned = plan_cover_points(args.plan)
    counts = {}
    ambiguous = []
    for name in planned:
        module, _, point = name.rpartition(".")
        if point not in covers or (module and module not in covers[point]):
            counts[name] = None
        elif module:
            counts[name] = covers[point][module]
        else:
            counts[name] = sum(covers[point].values())
            if len(covers[point]) > 1:
                ambiguous.append(f"{name} ({', '.join(sorted(covers[point]))})")
    unreached = [name for name in planned if not counts[name]]
    out += ["", f"cover points of {args.plan}:"]
    for name in planned:
        count = counts[name]
        out.append(f"  {name:40s} {'not in the build' if count is None else count}")
    if not planned:
        out.append("  none, the plan has no cover-points column with names")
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
    for name in unreached:
        print(f"cover point {name} never reached")
    for name in ambiguous:
        print(f"cover point {name} is in more than one module, name its module")
    met = line_pct >= args.target and arm_pct >= args.target and not unused and not absent \
        and planned and not unreached and not ambiguous
    print(f"coverage {'met' if met else 'missed'}: lines {line_pct:.1f}%, branches {arm_pct:.1f}%, "
          f"{len(planned) - len(unreached)} of {len(planned)} planned cover points reached")
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
