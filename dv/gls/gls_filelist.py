#!/usr/bin/env python3
# =============================================================================
# gls_filelist.py
# File list with RTL modules replaced by netlists
# =============================================================================

import os
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)", re.M)
BIND = re.compile(r"^\s*bind\s+([A-Za-z_][A-Za-z0-9_$]*)", re.M)


def expand(list_file, out):
    words = re.sub(r"//[^\n]*", "", Path(list_file).read_text()).split()
    pending = False
    for word in words:
        if pending:
            expand(word, out)
            pending = False
        elif word == "-f":
            pending = True
        else:
            out.append(word)


def rtl_modules(path):
    return set(MODULE.findall(Path(path).read_text()))


def bind_targets(path):
    return set(BIND.findall(Path(path).read_text()))


# Line by line, because the whole-block netlist is far too large to read at once
def netlist_modules(path):
    names = set()
    with open(path, "rb") as handle:
        for line in handle:
            if line.startswith(b"module "):
                names.add(re.match(rb"module\s+([A-Za-z_][A-Za-z0-9_$]*)", line).group(1).decode())
    return names


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: gls_filelist.py OUT.f BASE.f NETLIST ..")
    out_file, base, netlists = sys.argv[1], sys.argv[2], sys.argv[3:]

    entries = []
    expand(base, entries)
    sources = {entry: rtl_modules(entry) for entry in entries if entry.endswith(".sv")}

    # Every netlist must stand in for some RTL module
    replaced = set()
    for netlist in netlists:
        if not Path(netlist).is_file():
            sys.exit(f"gls_filelist.py: no netlist {netlist}")
        names = netlist_modules(netlist)
        known = {name for name in names if any(name in found for found in sources.values())}
        if not known:
            sys.exit(f"gls_filelist.py: {netlist} defines no module of the RTL")
        replaced |= known
        print(f"{netlist}: {', '.join(sorted(known))}")

    # Drop every RTL file that defines a replaced module. Its submodules and the
    # packages stay, because the testbench imports the packages and a unit
    # netlist names no submodule.
    kept = [entry for entry in entries if not (sources.get(entry, set()) & replaced)]

    # Checkers bound into a replaced module read its internal signals, which
    # the netlist no longer has, so their bind files go as well
    binds = {entry: bind_targets(entry) for entry in kept if entry.endswith(".sv")}
    for entry, targets in binds.items():
        if targets & replaced:
            print(f"{entry}: bound into {', '.join(sorted(targets & replaced))}, left out")
    kept = [entry for entry in kept if not (binds.get(entry, set()) & replaced)]

    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(str(path) for path in cells.glob("*RVT*.v")) + [str(cells / "empty.v")]
    macros = ["dv/macros/fakeregfile_64x64.sv"]

    lines = models + macros + netlists + kept
    Path(out_file).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
