#!/usr/bin/env python3
# =============================================================================
# equiv_report.py
# One line of equivalence figures per unit
# =============================================================================

# Usage: equiv_report.py [--order] EQUIV_DIR TOP

import json
import re
import sys
from pathlib import Path

RESULTS = {
    0: "pass",
    1: "differ",
    2: "no answer",
    3: "netlist refused",
    4: "job refused",
    5: "not run",
}


class ReportError(Exception):
    pass


def read_cells(equiv_dir):
    path = equiv_dir / "modules" / "cells.tsv"
    if not path.is_file():
        raise ReportError(f"missing {path}")
    cells = {}
    for line in path.read_text().splitlines()[1:]:
        fields = line.split("\t")
        if len(fields) != 3:
            raise ReportError(f"cannot parse '{line}' in {path}")
        cells[fields[0]] = (int(fields[1]), int(fields[2]))
    return cells


def run_order(equiv_dir, top):
    cells = read_cells(equiv_dir)
    units = (equiv_dir / "modules" / "units.txt").read_text().split()
    return [top] + sorted(units, key=lambda unit: cells[unit][0])


def read_time(path):
    text = path.read_text()
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not elapsed or not peak:
        raise ReportError(f"cannot parse {path}")
    seconds = 0.0
    for part in elapsed.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(peak.group(1)) / 1024 / 1024


def reason(work):
    path = work / "report.json"
    if not path.is_file():
        return "no report"
    try:
        report = json.loads(path.read_text())
    except json.JSONDecodeError:
        return "report unreadable"
    why = " ".join(str(report.get("why") or report.get("end") or "").split())
    budget = report.get("budget")
    return (f"{budget} budget: {why}" if budget else why)[:72]


def unit_row(equiv_dir, unit, cells):
    folder = equiv_dir / unit
    status_file = folder / "equiv.status"
    time_file = folder / "time.txt"
    count, inner = cells[unit]
    size = f"{count:,}" + (f" + {inner} units" if inner else "")
    if not status_file.is_file() or not time_file.is_file():
        return [unit, size, "-", "-", "not run", ""], False
    status = int(status_file.read_text().split()[0])
    seconds, peak = read_time(time_file)
    result = RESULTS.get(status, f"exit {status}")
    detail = "" if status == 0 else reason(folder / "work")
    return [unit, size, f"{seconds:.0f} s", f"{peak:.1f} GB", result, detail], status == 0


def main():
    args = sys.argv[1:]
    order = args[:1] == ["--order"]
    if order:
        args = args[1:]
    if len(args) != 2:
        print("usage: equiv_report.py [--order] EQUIV_DIR TOP", file=sys.stderr)
        return 2
    equiv_dir = Path(args[0])
    top = args[1]

    try:
        if order:
            print(" ".join(run_order(equiv_dir, top)))
            return 0
        cells = read_cells(equiv_dir)
        rows = []
        passed = True
        for unit in run_order(equiv_dir, top):
            row, unit_passed = unit_row(equiv_dir, unit, cells)
            rows.append(row)
            passed = passed and unit_passed
    except (OSError, ValueError, ReportError) as error:
        print(f"FAIL equiv report: {error}")
        return 1

    header = ["Unit", "Cells", "Time", "Peak", "Result", "Reason"]
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(field.ljust(width) for field, width in zip(row, widths)).rstrip())
    print("PASS equiv" if passed else "FAIL equiv")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
