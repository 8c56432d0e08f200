#!/usr/bin/env python3
"""Read the layout reports of each unit and fail on any miss or missing section.

Cells are counted in the synthesized netlist and in the routed layout, fill cells left out.
"""

import json
import re
import sys
from pathlib import Path

# Largest synthesized netlist of one layout run
CELL_LIMIT = 40000


def metrics(path):
    if not path.is_file():
        raise LookupError(f"missing report {path.name}")
    return json.loads(path.read_text())


def netlist_cells(path):
    """Count the cell instances of a flat gate netlist, macros included."""
    if not path.is_file():
        raise LookupError(f"missing netlist {path.name}")
    keywords = {"module", "input", "output", "inout", "wire", "assign", "endmodule", "supply0", "supply1"}
    count = 0
    for line in path.read_text().splitlines():
        match = re.match(r"\s*(\S+)\s+\S+\s*\($", line)
        if match and match.group(1) not in keywords:
            count += 1
    return count


def need(table, key, report):
    if key not in table:
        raise LookupError(f"{report} has no {key}")
    return table[key]


def check_unit(build, unit):
    """Return (figures, faults) of one unit's layout."""
    work = build / unit
    logs = work / "flow" / "logs" / "asap7" / unit / "base"
    faults = []

    status = (work / "flow.status").read_text().strip() if (work / "flow.status").is_file() else "missing"
    if status != "0":
        faults.append(f"layout flow exit {status}")

    figures = {}
    try:
        grt = metrics(logs / "5_1_grt.json")
        route = metrics(logs / "5_2_route.json")
        final = metrics(logs / "6_report.json")
        nets = need(grt, "globalroute__design__nets", "5_1_grt")
        routed = (need(route, "detailedroute__route__net", "5_2_route")
                  + need(route, "detailedroute__route__net__special", "5_2_route"))
        macros = need(final, "finish__design__instance__count__macros", "6_report")
        # The floorplan adds tie cells, so the synthesized count comes from the netlist itself
        figures = {
            "netlist": netlist_cells(work / f"{unit}.v") - macros,
            "cells": need(final, "finish__design__instance__count__stdcell", "6_report"),
            "macros": macros,
            "nets": nets,
            "routed": routed,
            "drc": need(route, "detailedroute__route__drc_errors", "5_2_route"),
            "antenna": need(route, "detailedroute__antenna__violating__nets", "5_2_route"),
            "setup_ps": need(final, "finish__timing__setup__ws", "6_report"),
            "hold_ps": need(final, "finish__timing__hold__ws", "6_report"),
        }
        if figures["netlist"] > CELL_LIMIT:
            faults.append(f"{figures['netlist']} synthesized cells, over the limit of {CELL_LIMIT}")
        if routed < nets:
            faults.append(f"{nets - routed} nets not routed")
        if figures["drc"]:
            faults.append(f"{figures['drc']} router DRC violations")
        if figures["antenna"]:
            faults.append(f"{figures['antenna']} antenna violations")
        if figures["setup_ps"] < 0:
            faults.append(f"setup slack {figures['setup_ps']:.1f} ps")
        if figures["hold_ps"] < 0:
            faults.append(f"hold slack {figures['hold_ps']:.1f} ps")
        # The worst slacks cover both corners only if both were timed
        finish = logs.parent.parent.parent.parent / "reports" / "asap7" / unit / "base" / "6_finish.rpt"
        text = finish.read_text() if finish.is_file() else ""
        for corner in ("WC", "BC"):
            if f"Corner: {corner}" not in text:
                faults.append(f"6_finish.rpt has no paths of corner {corner}")
        # Setup and hold at each corner, from the final database
        corners = work / "corners.txt"
        if not corners.is_file():
            raise LookupError("missing corners.txt")
        for line in corners.read_text().splitlines():
            corner, setup, hold = line.split()
            figures[f"setup_{corner}"], figures[f"hold_{corner}"] = float(setup), float(hold)
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                value = need(figures, f"{check}_{corner}", "corners.txt")
                if value < 0:
                    faults.append(f"{check} slack {value:.1f} ps at {corner}")
    except (LookupError, ValueError, json.JSONDecodeError) as error:
        faults.append(str(error))

    eq_status = work / "eq" / "status"
    verdict = eq_status.read_text().strip() if eq_status.is_file() else "missing"
    wall = work / "wall_s"
    figures["wall_s"] = wall.read_text().strip() if wall.is_file() else "-"
    figures["equivalence"] = "equal" if verdict == "0" else f"exit {verdict}"
    if verdict != "0":
        faults.append(f"equivalence check {figures['equivalence']}")
    return figures, faults


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    failed = 0
    print(f"{'unit':20} {'synth':>7} {'routed':>7} {'macros':>6} {'drc':>5} {'setup WC':>9} {'hold WC':>8} "
          f"{'setup BC':>9} {'hold BC':>8} {'wall s':>7}  equivalence")
    nan = float("nan")
    for unit in units:
        figures, faults = check_unit(build, unit)
        print(f"{unit:20} {figures.get('netlist', '-'):>7} {figures.get('cells', '-'):>7} {figures.get('macros', '-'):>6} "
              f"{figures.get('drc', '-'):>5} {figures.get('setup_WC', nan):>9.1f} {figures.get('hold_WC', nan):>8.1f} "
              f"{figures.get('setup_BC', nan):>9.1f} {figures.get('hold_BC', nan):>8.1f} "
              f"{figures['wall_s']:>7}  {figures['equivalence']}")
        for fault in faults:
            print(f"  FAIL {fault}")
        failed += bool(faults)
    print(f"{len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
