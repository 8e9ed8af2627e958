#!/usr/bin/env python3
# =============================================================================
# netlist_split.py
# One file per module of a hierarchical netlist
# =============================================================================

# Usage: netlist_split.py NETLIST OUTDIR TOP
# Every module other than TOP is a unit, and OUTDIR/units.txt lists them.
# OUTDIR/cells.tsv gives the cells and unit instances of each module.

import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$\[\]]*)\s*\($")


class SplitError(Exception):
    pass


# Each module is written as it is read, so that a large netlist is not held
# in memory
def split_modules(netlist, outdir):
    types = {}
    name = None
    part = None
    with open(netlist) as handle:
        for line in handle:
            if name is None:
                match = MODULE_START.match(line)
                if match:
                    name = match.group(1)
                    if name in types:
                        raise SplitError(f"module {name} is defined twice")
                    types[name] = {}
                    part = open(outdir / f"{name}.v", "w")
                    part.write(line)
                continue
            part.write(line)
            if line.startswith("endmodule"):
                part.close()
                name = None
                continue
            match = INSTANCE.match(line)
            if match:
                kind = match.group(1)
                types[name][kind] = types[name].get(kind, 0) + 1
    if name is not None:
        raise SplitError(f"module {name} has no endmodule")
    return types


def main():
    if len(sys.argv) != 4:
        print("usage: netlist_split.py NETLIST OUTDIR TOP", file=sys.stderr)
        return 2
    netlist = Path(sys.argv[1])
    outdir = Path(sys.argv[2])
    top = sys.argv[3]

    outdir.mkdir(parents=True, exist_ok=True)
    try:
        types = split_modules(netlist, outdir)
        if top not in types:
            raise SplitError(f"no module {top} in {netlist}")
        units = [name for name in types if name != top]

        # A unit is proved against its RTL alone, so it must hold cells only
        for unit in units:
            inner = sorted(kind for kind in types[unit] if kind in types)
            if inner:
                raise SplitError(f"unit {unit} holds the modules " + " ".join(inner))
    except (OSError, SplitError) as error:
        print(f"FAIL split: {error}", file=sys.stderr)
        return 1

    rows = ["module\tcells\tunits\n"]
    for name in types:
        cells = sum(count for kind, count in types[name].items() if kind not in types)
        inner = sum(count for kind, count in types[name].items() if kind in types)
        rows.append(f"{name}\t{cells}\t{inner}\n")
    (outdir / "cells.tsv").write_text("".join(rows))
    (outdir / "units.txt").write_text("".join(f"{unit}\n" for unit in units))
    return 0


if __name__ == "__main__":
    sys.exit(main())
