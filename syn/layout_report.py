#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
NUMBER = r"-?\d+(?:\.\d+)?"
SLACK_LINE = re.compile(rf"^(setup|hold) (\w+) worst ({NUMBER}) total ({NUMBER})$")
DRC_KEY = "detailedroute__route__drc_errors"
CELL_LINE = re.compile(r"^\s*(sg13g2_|RM_IHPSG13_)\w*\s+\S+\s*\(")
UNIT_CELL_LIMIT = 40000


class ReportError(Exception):
    pass


def flow_folders(layout_dir, unit):
    base = Path(layout_dir) / unit
    suffix = Path("ihp-sg13g2") / f"umbriel_{unit}" / "base"
    return [base / kind / suffix for kind in ("reports", "logs", "results")]


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip():
            continue
        match = SLACK_LINE.match(line)
        if match:
            check, corner, worst, total = match.groups()
            figures[(check, corner)] = (float(worst), float(total))
            continue
        words = line.split()
        if len(words) == 2 and words[0] in ("cells", "open_nets") and words[1].isdigit():
            figures[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] in ("area", "utilisation") and re.fullmatch(NUMBER, words[1]):
            figures[words[0]] = float(words[1])
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    needed = ["cells", "area", "utilisation", "open_nets"]
    needed += [(check, corner) for corner in CORNERS for check in CHECKS]
    for key in needed:
        if key not in figures:
            name = key if isinstance(key, str) else " ".join(key)
            raise ReportError(f"{path}: no line for {name}")
    return figures


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    if DRC_KEY not in metrics or not isinstance(metrics[DRC_KEY], int):
        raise ReportError(f"{path}: no integer {DRC_KEY}")
    return metrics[DRC_KEY]


# The netlist is flat, so every cell of the kit is one line of its only module.
def count_netlist_cells(path):
    if not path.is_file():
        raise ReportError(f"missing netlist {path}")
    text = path.read_text().splitlines()
    modules = sum(1 for line in text if line.startswith("module "))
    if modules != 1:
        raise ReportError(f"{path}: {modules} modules, expected one flat module")
    return sum(1 for line in text if CELL_LINE.match(line))


def unit_row(layout_dir, unit):
    reports, logs, results = flow_folders(layout_dir, unit)
    netlist_cells = count_netlist_cells(Path(layout_dir) / unit / "synth" / f"{unit}.v")
    figures = read_signoff(reports / "6_signoff.rpt")
    if not (results / "6_final.gds").is_file():
        raise ReportError(f"missing layout {results / '6_final.gds'}")
    drc = read_drc(logs / "5_2_route.json")
    passed = figures["open_nets"] == 0 and drc == 0 and netlist_cells <= UNIT_CELL_LIMIT
    cells = [unit, str(netlist_cells), str(figures["cells"]), f"{figures['area']:.0f}",
             f"{figures['utilisation']:.1f}",
             "yes" if figures["open_nets"] == 0 else f"{figures['open_nets']} open", str(drc)]
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = figures[(check, corner)]
            passed = passed and worst >= 0.0
            cells.append(f"{worst:.3f} / {total:.3f}")
    cells.append("pass" if passed else "FAIL")
    return cells, passed


def main(argv):
    if len(argv) < 3:
        print("usage: layout_report.py LAYOUT_DIR UNIT [UNIT ...]", file=sys.stderr)
        return 1
    layout_dir, units = argv[1], argv[2:]
    header = ["unit", "netlist cells", "layout cells", "area um2", "util %", "routed", "DRC"]
    header += [f"{check} {corner} ns" for corner in CORNERS for check in CHECKS]
    header.append("result")
    rows = []
    status = 0
    for unit in units:
        try:
            row, passed = unit_row(layout_dir, unit)
        except ReportError as error:
            print(f"FAIL: {unit}: {error}", file=sys.stderr)
            row, passed = [unit, "no report"] + [""] * (len(header) - 3) + ["FAIL"], False
        rows.append(row)
        status |= 0 if passed else 1

    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    print(rule)
    print(" ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print(" ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    print(rule)
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
