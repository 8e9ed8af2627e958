#!/usr/bin/env python3
# =============================================================================
# gls_filelist.py
# File list with units swapped for their netlists
# =============================================================================

import os
import re
import sys
from pathlib import Path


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


def defines_module(path, module):
    return re.search(r"^\s*module\s+" + re.escape(module) + r"\b", Path(path).read_text(), re.M)


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: gls_filelist.py OUT.f BASE.f UNIT=NETLIST ..")
    out_file, base = sys.argv[1], sys.argv[2]
    swaps = dict(arg.split("=", 1) for arg in sys.argv[3:])

    entries = []
    expand(base, entries)

    # Drop the RTL file of each swapped unit; its submodules may stay, because
    # the netlist is flat and names none of them
    kept = []
    for entry in entries:
        if entry.startswith("+") or not entry.endswith(".sv"):
            kept.append(entry)
            continue
        if any(defines_module(entry, unit) for unit in swaps):
            continue
        kept.append(entry)

    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(str(path) for path in cells.glob("*RVT*.v")) + [str(cells / "empty.v")]
    macros = ["dv/macros/fakeregfile_64x64.sv"]

    missing = [unit for unit in swaps if not any(defines_module(e, unit) for e in entries
                                                 if e.endswith(".sv"))]
    if missing:
        sys.exit(f"gls_filelist.py: no RTL file defines {', '.join(missing)}")

    lines = models + macros + list(swaps.values()) + kept
    Path(out_file).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
