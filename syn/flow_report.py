#!/usr/bin/env python3
# =============================================================================
# flow_report.py : unit results from the stock flow's reports
# =============================================================================
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold", "recovery", "removal")

# Cell budgets of the architecture, counted without the mapper's buffers
BUDGETS = {"lane": 200_000, "sched": 40_000, "cs": 240_000}


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def key_values(path):
    values = {}
    for line in read(path).splitlines():
        match = re.fullmatch(r"(\w+)\s+(-?[0-9.]+|INF|-INF)", line.strip())
        if not match:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        values[match.group(1)] = float(match.group(2).replace("INF", "inf"))
    return values


def need(values, key, path):
    if key not in values:
        raise ReportError(f"no {key} in {path}")
    return values[key]


# -----------------------------------------------------------------------------
# Synthesis, floorplan and placement
# -----------------------------------------------------------------------------
# The unit report of each step and the stock report whose worst slack it must
# match
STEPS = {
    "floorplan": ("2_1_floorplan_units.rpt", "2_floorplan_final.rpt"),
    "place": ("3_place_units.rpt", "3_detailed_place.rpt"),
}


def yosys_stat(path):
    text = read(path)
    # A hierarchical netlist is counted from the totals of the design hierarchy
    hierarchy = text.find("=== design hierarchy ===")
    if hierarchy >= 0:
        text = text[hierarchy:]
    cells = re.search(r"^\s*(\d+)\s+(?:[0-9.E+-]+\s+)?cells$", text, re.M)
    if not cells:
        raise ReportError(f"cell count not found in {path}")
    buffers = sum(int(count) for count in
                  re.findall(r"^\s*(\d+)\s+[0-9.E+-]+\s+sg13g2_buf_\d+$", text, re.M))
    return int(cells.group(1)), buffers


def flow_minutes(logs):
    # Every step log of the flow ends with its elapsed time
    minutes = 0.0
    paths = sorted(logs.glob("*.log"))
    if not paths:
        raise ReportError(f"no step logs in {logs}")
    for path in paths:
        times = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec", read(path), re.M)
        if len(times) != 1:
            raise ReportError(f"no single elapsed time in {path}")
        hours, mins, secs = times[0]
        minutes += int(hours or 0) * 60 + int(mins) + float(secs) / 60
    return minutes


def synth_row(unit_dir, unit, step):
    reports = unit_dir / "reports" / PLATFORM / unit / "base"
    summary_name, stock_name = STEPS[step]
    summary = reports / summary_name
    values = key_values(summary)
    yosys_cells, yosys_buffers = yosys_stat(reports / "synth_stat.txt")

    # The stock report of the step must be there and agree on the worst slack
    stock = read(reports / stock_name)
    match = re.search(r"report_worst_slack\n-+\nworst slack max (-?[0-9.]+|INF)", stock)
    if not match:
        raise ReportError(f"no worst setup slack in {reports / stock_name}")
    corners = min(need(values, f"{corner}_worst_slack_ns", summary) for corner in CORNERS)
    if match.group(1) != "INF" and abs(float(match.group(1)) - corners) > 0.01:
        raise ReportError(f"worst slack {match.group(1)} of the stock report differs from "
                          f"{corners:.3f} in {summary}")


    return {
        "unit": unit,
        "step": step,
        "yosys_cells": yosys_cells,
        "yosys_buffers": yosys_buffers,
        "cells": int(need(values, "cells", summary)),
        "logic": int(need(values, "cells", summary) - need(values, "buffers", summary)),
        "area_mm2": (need(values, "cell_area_um2", summary)
                     + need(values, "macro_area_um2", summary)) / 1e6,
        "macros": int(need(values, "macros", summary)),
        "slack": need(values, "slow_worst_slack_ns", summary),
        "failing": int(need(values, "slow_failing_endpoints", summary)),
        "minutes": flow_minutes(unit_dir / "logs" / PLATFORM / unit / "base"),
    }


def synth(build, units, step="floorplan", name="synth"):
    print(f"{'unit':<9} {'step':<9} {'yosys':>8} {'buffers':>8} {'cells':>8} {'logic':>8} "
          f"{'budget':>8} {'area_mm2':>9} {'macros':>6} {'slack_ns':>9} {'failing':>8} "
          f"{'minutes':>8}")
    failed = 0
    for unit in units:
        try:
            row = synth_row(build / unit, unit, step)
        except ReportError as error:
            print(f"{unit:<9} not reported: {error}")
            failed += 1
            continue
        budget = BUDGETS.get(unit)
        print(f"{unit:<9} {row['step']:<9} {row['yosys_cells']:>8,} {row['yosys_buffers']:>8,} "
              f"{row['cells']:>8,} {row['logic']:>8,} {budget or 0:>8,} {row['area_mm2']:>9.3f} "
              f"{row['macros']:>6} {row['slack']:>9.3f} {row['failing']:>8,} {row['minutes']:>8.1f}")
        if row["failing"] > 0 or row["slack"] < 0 or (budget and row["logic"] > budget):
            failed += 1
    print(f"{name}: {failed} of {len(units)} units missing, with negative setup slack "
          f"at the slow corner or over their cell budget")
    return failed == 0


def place(build, units):
    return synth(build, units, "place", "place")


# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
def drc_count(path):
    # Every violation of the router's report starts with its type line, and
    # the lines below it give its sources and box
    count = 0
    for line in read(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"\s+(srcs|bbox|congestion|comment)\b", line):
            raise ReportError(f"unparsed line in {path}: {line!r}")
    return count


def route_metric(path, key):
    text = read(path)
    match = re.search(rf'"{key}":\s*(-?\d+)', text)
    if not match:
        raise ReportError(f"no {key} in {path}")
    return int(match.group(1))


def pnr_row(unit_dir, unit):
    reports = unit_dir / "reports" / PLATFORM / unit / "base"
    logs = unit_dir / "logs" / PLATFORM / unit / "base"
    summary = reports / "6_units.rpt"
    values = key_values(summary)
    read(reports / "6_finish.rpt")

    # The router's own count must agree with its report
    drc = drc_count(reports / "5_route_drc.rpt")
    metric = route_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if metric != drc:
        raise ReportError(f"{drc} violations in {reports / '5_route_drc.rpt'}, "
                          f"{metric} in {logs / '5_2_route.json'}")

    row = {
        "unit": unit,
        "cells": int(need(values, "cells", summary)),
        "macros": int(need(values, "macros", summary)),
        "die_mm2": need(values, "die_area_um2", summary) / 1e6,
        "utilization": need(values, "utilization_percent", summary),
        "unrouted": int(need(values, "unrouted_nets", summary)),
        "drc": drc,
        "minutes": flow_minutes(logs),
    }
    for corner in CORNERS:
        for check in CHECKS:
            row[f"{corner}_{check}"] = need(values, f"{corner}_{check}_worst_slack_ns", summary)
            row[f"{corner}_{check}_failing"] = int(
                need(values, f"{corner}_{check}_failing_endpoints", summary))
    return row


def pnr(build, units):
    slack_columns = [f"{corner}_{check}" for corner in CORNERS for check in CHECKS]
    print(f"{'unit':<9} {'cells':>8} {'macros':>6} {'die_mm2':>8} {'util_%':>6} {'unrouted':>8} "
          f"{'drc':>6} " + " ".join(f"{column:>13}" for column in slack_columns) +
          f" {'minutes':>8}")
    failed = 0
    for unit in units:
        try:
            row = pnr_row(build / unit, unit)
        except ReportError as error:
            print(f"{unit:<9} not reported: {error}")
            failed += 1
            continue
        print(f"{unit:<9} {row['cells']:>8,} {row['macros']:>6} {row['die_mm2']:>8.3f} "
              f"{row['utilization']:>6.1f} {row['unrouted']:>8} {row['drc']:>6} " +
              " ".join(f"{row[column]:>13.3f}" for column in slack_columns) +
              f" {row['minutes']:>8.1f}")
        for column in slack_columns:
            if row[f"{column}_failing"]:
                print(f"{unit:<9} {column}: {row[f'{column}_failing']} failing endpoints, "
                      f"worst slack {row[column]:.3f} ns")
        misses = [row["unrouted"], row["drc"]]
        misses += [row[f"{column}_failing"] for column in slack_columns]
        if any(misses) or min(row[column] for column in slack_columns) < 0:
            failed += 1
    print(f"pnr: {failed} of {len(units)} units missing or with an unrouted net, a DRC "
          f"violation or negative setup, hold, recovery or removal slack")
    return failed == 0


# -----------------------------------------------------------------------------
# Kit DRC
# -----------------------------------------------------------------------------
def drc(build, units):
    failed = 0
    for unit in units:
        run_dir = build / unit / "drc"
        databases = sorted(run_dir.glob("*.lyrdb"))
        if len(databases) != 1:
            print(f"drc {unit}: expected one result database in {run_dir}, found {len(databases)}")
            failed += 1
            continue
        try:
            root = ElementTree.parse(databases[0]).getroot()
        except ElementTree.ParseError as error:
            print(f"drc {unit}: unreadable {databases[0]}: {error}")
            failed += 1
            continue
        items = root.find("items")
        if items is None:
            print(f"drc {unit}: no items section in {databases[0]}")
            failed += 1
            continue
        counts = {}
        for item in items.findall("item"):
            rule = (item.findtext("category") or "").strip("'")
            counts[rule] = counts.get(rule, 0) + 1
        for rule, count in sorted(counts.items()):
            print(f"drc {unit}: {rule:<24} {count:>8,}")
        print(f"drc {unit}: {sum(counts.values()):,} violations in {databases[0]}")
        if counts:
            failed += 1
    return failed == 0


if __name__ == "__main__":
    commands = {"synth": synth, "place": place, "pnr": pnr, "drc": drc}
    if len(sys.argv) < 4 or sys.argv[1] not in commands:
        sys.exit("usage: flow_report.py synth|place|pnr|drc BUILD_DIR UNIT...")
    sys.exit(0 if commands[sys.argv[1]](Path(sys.argv[2]), sys.argv[3:]) else 1)
