#!/usr/bin/env python3
# =============================================================================
# points.py
# Hit counts of the plan's cover points
# =============================================================================

import re
import os
import sys

SECTION = "Cover Points"


def plan_points(path):
    """Point names from the first column of the tables of the plan section."""
    lines = open(path, encoding="utf-8").read().splitlines()
    names = []
    inside = False
    rules = 0
    for index, line in enumerate(lines):
        if re.match(r"^\d+\.\s+" + SECTION + r"\s*$", line):
            inside = True
            continue
        if inside and re.match(r"^\d+\.\s+\S", line) and index + 1 < len(lines) \
                and lines[index + 1].startswith("="):
            break
        if not inside:
            continue
        if re.match(r"^\s+=+(\s+=+)+\s*$", line):
            rules += 1
            continue
        # Rows lie between the second and third rule of each table
        if rules % 3 == 2 and line.strip() and not line.startswith("   " + " "):
            names.append(line.split()[0])
    return names


def data_bins(path):
    """(point, bin) -> count for every covergroup bin of a coverage data file."""
    bins = {}
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\001"):
                if item:
                    key, _, value = item.partition("\002")
                    fields[key] = value
            if fields.get("t") != "covergroup":
                continue
            if "h" not in fields:
                raise ValueError(f"{path}:{number}: covergroup bin without a name")
            parts = fields["h"].split(".")
            if len(parts) < 3:
                raise ValueError(f"{path}:{number}: bin name {fields['h']} not group.point.bin")
            key = (parts[-2], parts[-1])
            bins[key] = bins.get(key, 0) + int(match.group(2))
    return bins


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: points.py PLAN DATA")
    try:
        plan = plan_points(sys.argv[1])
        bins = data_bins(sys.argv[2])
    except (OSError, ValueError) as error:
        print(f"FAIL functional coverage: {error}")
        return 1
    if not plan:
        print(f"FAIL functional coverage: no cover points found in {sys.argv[1]}")
        return 1

    # Bins listed in the README's known issues, as point.bin
    known_missing = set(os.environ.get("COVER_KNOWN_MISSING", "").split())

    failures = []
    print(f"{'Point':<26} {'Bin':<28} {'Hits':>12}")
    for point in plan:
        point_bins = sorted(name for (owner, name) in bins if owner == point)
        if not point_bins:
            failures.append(f"{point}: no data")
            print(f"{point:<26} {'(no data)':<28} {'-':>12}")
            continue
        for name in point_bins:
            count = bins[(point, name)]
            print(f"{point:<26} {name:<28} {count:>12}")
            if count == 0 and f"{point}.{name}" in known_missing:
                print(f"KNOWN ISSUE {point}.{name}: not hit, see the README")
            elif count == 0:
                failures.append(f"{point}.{name}: not hit")
    for point in sorted({owner for (owner, _) in bins} - set(plan)):
        failures.append(f"{point}: not in the plan")

    hit = sum(1 for count in bins.values() if count > 0)
    for failure in failures:
        print(f"MISS {failure}")
    verdict = "FAIL" if failures else "PASS"
    print(f"{verdict} functional coverage: {len(plan)} points, {hit} of {len(bins)} bins hit")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
