#!/usr/bin/env python3
# =============================================================================
# netlist_split.py
# One file per module of a hierarchical netlist
# =============================================================================

# Usage: netlist_split.py NETLIST OUTDIR [BOX ..]
# OUTDIR/<module>.v holds the module and every netlist module below it, but
# for the modules named as boxes. OUTDIR/cells.tsv gives the instances of
# each module.

import re
import shutil
import sys
from pathlib import Path

MODULE_START = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$\[\]]*)\s*\($")


class SplitError(Exception):
    pass


def read_modules(netlist, parts):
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
                    part = open(parts / f"{len(types)}.v", "w")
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
    if not types:
        raise SplitError(f"no module in {netlist}")
    return types


def below(name, types, boxes, seen):
    if name in seen or name in boxes:
        return
    seen.append(name)
    for kind in types[name]:
        if kind in types:
            below(kind, types, boxes, seen)


def main():
    if len(sys.argv) < 3:
        print("usage: netlist_split.py NETLIST OUTDIR [BOX ..]", file=sys.stderr)
        return 2
    netlist = Path(sys.argv[1])
    outdir = Path(sys.argv[2])
    boxes = set(sys.argv[3:])

    # Each module goes to a part file first, so that a large netlist is not
    # held in memory
    parts = outdir / "parts"
    parts.mkdir(parents=True, exist_ok=True)
    try:
        types = read_modules(netlist, parts)
    except (OSError, SplitError) as error:
        print(f"FAIL split: {error}", file=sys.stderr)
        return 1

    # A box without a module of its own is left to its proof, which fails
    for name in sorted(boxes - set(types)):
        print(f"no module {name} in {netlist}", file=sys.stderr)

    index = {name: parts / f"{number}.v" for number, name in enumerate(types, start=1)}
    rows = ["module\tcells\tmodules\n"]
    for name in types:
        seen = []
        below(name, types, boxes - {name}, seen)
        with open(outdir / f"{name}.v", "w") as out:
            for kind in seen:
                with open(index[kind]) as part:
                    shutil.copyfileobj(part, out)
        cells = sum(count for kind, count in types[name].items() if kind not in types)
        inner = sum(count for kind, count in types[name].items() if kind in types)
        rows.append(f"{name}\t{cells}\t{inner}\n")
    shutil.rmtree(parts)
    (outdir / "cells.tsv").write_text("".join(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
