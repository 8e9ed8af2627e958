#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# One line of layout figures per unit
# =============================================================================

import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def section(text, title, path):
    pattern = re.compile(r"^finish " + re.escape(title) + r"\n-+\n(.*?)(?=\n=+\n|\Z)", re.S | re.M)
    match = pattern.search(text)
    if not match:
        raise ReportError(f"no section '{title}' in {path}")
    return match.group(1)


def match_one(pattern, text, what):
    match = re.search(pattern, text, re.M)
    if not match:
        raise ReportError(f"cannot parse {what}")
    return match


# A section holds the worst path of each path group (clk, and asynchronous
# for the reset checks), and the worst of them counts
def worst_path(text, title, path):
    body = section(text, title, path)
    rows = []
    for part in re.split(r"^(?=Startpoint: )", body, flags=re.M):
        if not part.startswith("Startpoint: "):
            continue
        start = match_one(r"^Startpoint: (\S+)", part, f"start of '{title}' in {path}").group(1)
        end = match_one(r"^Endpoint: (\S+)", part, f"end of '{title}' in {path}").group(1)
        corner = match_one(r"^Corner: (\S+)", part, f"corner of '{title}' in {path}").group(1)
        slack = float(match_one(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", part,
                                f"slack of '{title}' in {path}").group(1))
        rows.append({"start": start, "end": end, "corner": corner, "slack": slack})
    if not rows:
        raise ReportError(f"no path in '{title}' in {path}")
    return min(rows, key=lambda row: row["slack"])


# Recovery and removal of rst_ni at both corners (syn/reset_checks.tcl)
RESET_CHECKS = (("recovery", "max"), ("removal", "min"))
CORNERS = ("WC", "BC")


def reset_checks(text, path):
    checks = {}
    for check, _ in RESET_CHECKS:
        for corner in CORNERS:
            title = f"rst_ni {check} {corner}"
            row = worst_path(text, title, path)
            body = section(text, title, path)
            if row["start"] != "rst_ni" or row["corner"] != corner:
                raise ReportError(f"'{title}' in {path} starts at {row['start']} at {row['corner']}")
            if not re.search(r"^\s*-?[\d.]+\s+-?[\d.]+\s+library " + check + " time$", body, re.M):
                raise ReportError(f"'{title}' in {path} is no {check} check")
            checks[(check, corner)] = row
    return checks


def violators(text, path):
    body = section(text, "report_check_types -max_slew -max_cap -max_fanout -violators", path)
    tables = {}
    check = None
    for line in body.splitlines():
        line = line.strip()
        if not line or line.startswith("Pin ") or set(line) == {"-"}:
            continue
        if re.fullmatch(r"max (slew|capacitance|fanout)", line):
            check = line.split()[1]
            tables[check] = []
            continue
        row = re.fullmatch(r"(\S+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \(VIOLATED\)", line)
        if not row or check is None:
            raise ReportError(f"cannot parse '{line}' of the electrical rules in {path}")
        tables[check].append({"pin": row.group(1), "limit": float(row.group(2)),
                              "value": float(row.group(3)), "slack": float(row.group(4))})
    return tables


def electrical(tables, check, count, unit, path):
    rows = tables.get(check, [])
    if len(rows) != count:
        raise ReportError(f"{unit}: {count} max {check} violations in the metrics, "
                          f"{len(rows)} in {path}")
    if not rows:
        return None
    return min(rows, key=lambda row: row["slack"])


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no metric {key} in {path}")
    return metrics[key]


# =============================================================================
# One unit
# =============================================================================

def unit_figures(pnr_dir, unit):
    unit_dir = pnr_dir / unit
    flow = unit_dir / "flow"
    reports = flow / "reports" / "asap7" / unit / "base"
    logs = flow / "logs" / "asap7" / unit / "base"

    finish_path = reports / "6_finish.rpt"
    finish = read_text(finish_path)
    tns = float(match_one(r"^tns max (-?[\d.]+)$", section(finish, "report_tns", finish_path),
                          f"tns in {finish_path}").group(1))
    setup = worst_path(finish, "report_checks -path_delay max", finish_path)
    hold = worst_path(finish, "report_checks -path_delay min", finish_path)

    resets = reset_checks(finish, finish_path)

    # Both corners must be timed. The worst hold path is usually at BC, but an
    # input path can be worse at WC, where the clock reaches the register
    # later against the same port delay.
    for row in (setup, hold):
        if row["corner"] not in CORNERS:
            raise ReportError(f"{unit}: worst path at corner {row['corner']}")

    metrics_path = logs / "6_report.json"
    metrics = json.loads(read_text(metrics_path))
    cells = metric(metrics, "finish__design__instance__count__stdcell", metrics_path) \
        + metric(metrics, "finish__design__instance__count__macros", metrics_path)
    area = metric(metrics, "finish__design__instance__area", metrics_path)
    utilization = metric(metrics, "finish__design__instance__utilization", metrics_path)

    # The counts come from the metrics and the worst pin from the report, and
    # the two must agree.
    tables = violators(finish, finish_path)
    slew = metric(metrics, "finish__timing__drv__max_slew", metrics_path)
    cap = metric(metrics, "finish__timing__drv__max_cap", metrics_path)
    worst_slew = electrical(tables, "slew", slew, unit, finish_path)
    worst_cap = electrical(tables, "capacitance", cap, unit, finish_path)

    drc_path = reports / "5_route_drc.rpt"
    drc = len(re.findall(r"^\s*violation type:", read_text(drc_path), re.M))
    route_path = logs / "5_2_route.json"
    route_drc = metric(json.loads(read_text(route_path)), "detailedroute__route__drc_errors", route_path)
    if drc != route_drc:
        raise ReportError(f"{unit}: {drc} violations in {drc_path}, {route_drc} in {route_path}")

    unrouted_path = reports / "6_unrouted.rpt"
    unrouted = int(match_one(r"^unrouted nets (\d+)$", read_text(unrouted_path),
                             f"unrouted nets in {unrouted_path}").group(1))

    # Every port delay of the final constraints must count from the clock at
    # the reference register (syn/port_clock.tcl), not from an ideal edge.
    sdc_path = flow / "results" / "asap7" / unit / "base" / "6_final.sdc"
    port_delays = re.findall(r"^set_(?:input|output)_delay .*$", read_text(sdc_path), re.M)
    if not port_delays:
        raise ReportError(f"no port delay in {sdc_path}")
    unreferred = [line for line in port_delays if "-reference_pin" not in line]
    if unreferred:
        raise ReportError(f"{unit}: {len(unreferred)} of {len(port_delays)} port delays "
                          f"without a reference pin in {sdc_path}")

    # rst_ni keeps both input delays and no exception to the end
    sdc = re.sub(r"\\\n\s*", " ", read_text(sdc_path))
    for delay in ("-max", "-min"):
        if not re.search(r"^set_input_delay .*" + delay + r" .*\{rst_ni\}", sdc, re.M):
            raise ReportError(f"{unit}: no {delay} input delay on rst_ni in {sdc_path}")
    if re.search(r"^set_(?:false_path|multicycle_path|max_delay|min_delay) .*rst_ni", sdc, re.M):
        raise ReportError(f"{unit}: a timing exception names rst_ni in {sdc_path}")

    equiv_path = unit_dir / "equiv.status"
    equiv_status = int(read_text(equiv_path).strip())
    runtime = int(read_text(unit_dir / "runtime.txt").strip())
    params = read_text(unit_dir / "params.txt").strip() or "full"

    return {
        "unit": unit, "params": params, "cells": cells,
        "area": area, "utilization": utilization, "wns": setup["slack"], "tns": tns,
        "hold": hold["slack"], "slew": slew, "cap": cap, "worst_slew": worst_slew,
        "worst_cap": worst_cap, "drc": drc, "unrouted": unrouted, "equiv": equiv_status,
        "runtime": runtime, "setup_path": setup, "hold_path": hold, "resets": resets,
    }


# =============================================================================
# Table
# =============================================================================

def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py PNR_DIR UNIT ..")
    pnr_dir = Path(sys.argv[1])
    failed = False

    print(f"{'unit':<15} {'size':<16} {'cells':>9} {'area um2':>10} {'util':>5} "
          f"{'WNS':>8} {'TNS':>10} {'hold':>8} {'slew':>5} {'cap':>5} "
          f"{'DRC':>5} {'unrouted':>8} {'equiv':>6} {'min':>5}")
    for unit in sys.argv[2:]:
        try:
            row = unit_figures(pnr_dir, unit)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"{unit:<15} FAIL {error}")
            failed = True
            continue

        equiv = "pass" if row["equiv"] == 0 else f"exit{row['equiv']}"
        print(f"{unit:<15} {row['params']:<16} {row['cells']:>9,} {row['area']:>10,.0f} "
              f"{row['utilization'] * 100:>4.0f}% {row['wns']:>8.1f} {row['tns']:>10.1f} "
              f"{row['hold']:>8.1f} {row['slew']:>5} {row['cap']:>5} "
              f"{row['drc']:>5} {row['unrouted']:>8} {equiv:>6} {row['runtime'] / 60:>5.1f}")
        resets = row["resets"]
        figures = [f"{check} " + " ".join(f"{corner} {resets[(check, corner)]['slack']:.1f}"
                                           for corner in CORNERS)
                   for check, _ in RESET_CHECKS]
        print(f"  worst setup at {row['setup_path']['corner']}, worst hold at {row['hold_path']['corner']}, "
              f"rst_ni slack {', '.join(figures)}")

        misses = []
        if row["wns"] < 0:
            path = row["setup_path"]
            misses.append(f"setup {path['slack']} ps from {path['start']} to {path['end']}")
        if row["hold"] < 0:
            path = row["hold_path"]
            misses.append(f"hold {path['slack']} ps from {path['start']} to {path['end']}")
        for (check, corner), path in row["resets"].items():
            if path["slack"] < 0:
                misses.append(f"{check} at {corner} {path['slack']} ps from rst_ni to {path['end']}")
        for check, count, worst, units in (("slew", row["slew"], row["worst_slew"], "ps"),
                                           ("capacitance", row["cap"], row["worst_cap"], "fF")):
            if count:
                pins = "pin" if count == 1 else "pins"
                misses.append(f"max {check} at {count} {pins}, worst {worst['pin']} "
                              f"at {worst['value']} {units} against {worst['limit']} {units}")
        if row["drc"] or row["unrouted"] or row["equiv"]:
            misses.append("routing or equivalence")
        for miss in misses:
            print(f"  MISS {miss}")
        failed = failed or bool(misses)

    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
