#!/usr/bin/env python3
"""Figures of the place-and-route runs of make pnr, one line per block.

Fails when a figure is missing or unreadable, when a corner has negative setup or hold
slack, when a slew or capacitance limit is exceeded, when the router left DRC
violations or unrouted nets, or when the power-grid check of syn/pnr/power_grid.tcl
is missing or found a supply pin off VDD or VSS or an instance not connected to the
grid. Drivers over the platform's fanout limit are counted but
do not fail a block, because that limit only steers repair and the slew and load it
protects are checked themselves.
"""

import argparse
import json
import math
import pathlib
import re
import sys

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
SUPPLIES = ("VDD", "VSS")


def read_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return None


def metric(data, key):
    if data is None or key not in data:
        return None
    try:
        value = float(data[key])
    except (TypeError, ValueError):
        return None
    return value if math.isfinite(value) else None


def block_report(path):
    # lines of "name value" or "check corner value" from syn/pnr/corner_report.tcl
    figures = {}
    try:
        lines = path.read_text().splitlines()
    except OSError:
        return figures
    for line in lines:
        words = line.split()
        try:
            value = float(words[-1])
        except (ValueError, IndexError):
            continue
        # sta reports a slack of about 1e30 when no path is constrained
        if not math.isfinite(value) or abs(value) > 1e6:
            continue
        if len(words) == 3 and words[0] in ("setup", "hold", "pg_pins", "pg_grid"):
            figures[f"{words[0]} {words[1]}"] = value
        elif len(words) == 2:
            figures[words[0]] = value
    return figures


def run_time(log_dir):
    # "Elapsed time: 1:02:03.45[h:]min:sec" in every stage log
    total = 0.0
    found = False
    for log in sorted(log_dir.glob("*.log")):
        for match in re.finditer(r"Elapsed time: ([0-9:.]+)", log.read_text(errors="replace")):
            seconds = 0.0
            for part in match.group(1).split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
            found = True
    return total if found else None


def block_figures(work, block):
    base = work / block
    log_dir = base / "logs" / PLATFORM / block / "base"
    report = block_report(base / "reports" / PLATFORM / block / "base" / "6_block.rpt")
    route = read_json(log_dir / "5_2_route.json")
    final = read_json(log_dir / "6_report.json")

    figures = {name: report.get(name) for name in ("cells", "macros", "area")}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            figures[f"{check} {corner}"] = report.get(f"{check} {corner}")
    figures["drc"] = metric(route, "detailedroute__route__drc_errors")
    figures["unrouted"] = report.get("unrouted")
    for net in SUPPLIES:
        figures[f"pg_pins {net}"] = report.get(f"pg_pins {net}")
        figures[f"pg_grid {net}"] = report.get(f"pg_grid {net}")
    figures["slew"] = metric(final, "finish__timing__drv__max_slew")
    figures["capacitance"] = metric(final, "finish__timing__drv__max_cap")
    figures["fanout"] = metric(final, "finish__timing__drv__max_fanout")
    figures["time"] = run_time(log_dir)
    return figures


def problems(figures):
    found = [f"{name} missing" for name, value in figures.items() if value is None]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{check} {corner}"]
            if slack is not None and slack < 0:
                found.append(f"{check} slack {slack:.3f} ns at {corner}")
    if figures["drc"]:
        found.append(f"{figures['drc']:.0f} DRC violations")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']:.0f} unrouted nets")
    for check in ("slew", "capacitance"):
        if figures[check]:
            found.append(f"{figures[check]:.0f} {check} violations")
    return found + supply_problems(figures)


def supply_problems(figures):
    found = []
    for net in SUPPLIES:
        if figures[f"pg_pins {net}"]:
            found.append(f"{figures[f'pg_pins {net}']:.0f} supply pins off {net}")
        if figures[f"pg_grid {net}"] is not None and figures[f"pg_grid {net}"] != 1:
            found.append(f"{net} grid not connected")
    return found


def show(value, form):
    return "-" if value is None else format(value, form)


def grid_state(figures):
    values = [figures[f"{check} {net}"] for net in SUPPLIES for check in ("pg_pins", "pg_grid")]
    if any(value is None for value in values):
        return "-"
    return "FAULT" if supply_problems(figures) else "connected"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=pathlib.Path)
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    header = ["block", "cells", "macros", "area um2"]
    header += [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    header += ["drc", "unrouted", "slew", "cap", "fanout", "power grid", "minutes", "result"]
    print(" | ".join(header))

    failed = False
    for block in args.blocks:
        figures = block_figures(args.work, block)
        found = problems(figures)
        failed |= bool(found)
        row = [
            block,
            show(figures["cells"], ".0f"),
            show(figures["macros"], ".0f"),
            show(figures["area"], ".0f"),
        ]
        row += [show(figures[f"{check} {corner}"], ".3f")
                for corner in CORNERS for check in ("setup", "hold")]
        row += [
            show(figures["drc"], ".0f"),
            show(figures["unrouted"], ".0f"),
            show(figures["slew"], ".0f"),
            show(figures["capacitance"], ".0f"),
            show(figures["fanout"], ".0f"),
            grid_state(figures),
            show(None if figures["time"] is None else figures["time"] / 60, ".0f"),
            "pass" if not found else "FAIL: " + ", ".join(found),
        ]
        print(" | ".join(row))

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
