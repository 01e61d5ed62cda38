#!/usr/bin/env python3
# =============================================================================
# synth_report.py: timing and per-unit cells of a synthesis log
# =============================================================================
"""Summarize a log of tools/synth.tcl: the timing estimate, the worst slack
and path of the timing report, and the cell count of each kept unit.

The top module is wsc_slice where the log names it anywhere, and otherwise
the first module of the estimate. A log of the slice must hold the cell
count of every unit, and a log of a unit synthesized alone must hold the
count of that unit and of no other.

Exits with 1 when a section is missing or cannot be parsed, so that a run
that did not finish never reads as a result. With --check it also exits
with 1, after the summary, when the timing report or the estimate of the
layout shows negative slack.
"""

import re
import sys

SLICE = "wsc_slice"
UNITS = ("wsc_ctrl", "wsc_ingress", "wsc_butterfly", "wsc_blind_error",
         "wsc_dd_error", "wsc_gradient", "wsc_false_lock", "wsc_carrier",
         "wsc_freq_est", "wsc_pilot", "wsc_demap")


def section(text, name):
    match = re.search(r"^=== REPORT " + name + r"\n(.*?)^=== REPORT ", text,
                      re.S | re.M)
    if not match:
        sys.exit(f"synthesis log: no {name} report")
    return match.group(1)


def main():
    arguments = sys.argv[1:]
    check = "--check" in arguments
    if check:
        arguments.remove("--check")
    if len(arguments) != 1:
        sys.exit("usage: synth_report.py [--check] SYNTH_LOG")
    with open(arguments[0], encoding="utf-8") as handle:
        text = handle.read()
    for line in text.splitlines():
        if line.startswith("Error") or "[ERROR" in line:
            sys.exit(f"synthesis log: {line}")

    estimate = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                         r"the clock of (\d+) ps is (met with|missed by) (\d+) ps", text)
    if not estimate:
        sys.exit("synthesis log: no timing estimate")
    cells, registers, area, period, verdict, margin = estimate.groups()
    estimate_slack = int(margin) if verdict == "met with" else -int(margin)

    latest = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]", text)
    if not latest:
        sys.exit("synthesis log: no latest path of the estimate")

    slack = re.search(r"^worst slack (-?[\d.]+)", section(text, "slack"), re.M)
    worst = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)\nStartpoint (\S+),",
                      section(text, "worst"), re.M)
    if not slack or not worst:
        sys.exit("synthesis log: no worst slack or path")

    # Worst endpoint of each unit among the listed endpoints of the report
    unit_slack = {}
    listed = 0
    for endpoint, value in re.findall(r"^Endpoint (\S+), slack (-?[\d.]+)",
                                      section(text, "paths"), re.M):
        listed += 1
        unit = endpoint.split("/", 1)[0] if "/" in endpoint else "top level"
        unit_slack.setdefault(unit, float(value))
    if listed == 0:
        sys.exit("synthesis log: no endpoints in the path report")
    last = float(value)

    counts = {}
    for name, count in re.findall(r"^=== (\w+) ===\n(?:.*\n){0,6}?\s+(\d+)\s+[\d.]+ cells$",
                                  section(text, "cells"), re.M):
        counts[name] = int(count)
    if not counts:
        sys.exit("synthesis log: no cell count in the cell report")

    # The top is the slice wherever the log names it, else the first module
    # of the estimate, which lists the modules built apart after the top
    modules = re.findall(r"^Module (\w+): period ", section(text, "estimate"), re.M)
    if SLICE in modules or SLICE in counts:
        top = SLICE
    elif modules:
        top = modules[0]
    else:
        sys.exit("synthesis log: no top module named in the estimate")
    if top != SLICE and top not in counts:
        sys.exit(f"synthesis log: no cell count of the top {top}")

    # The slice keeps every unit apart, a unit synthesized alone keeps none
    alone = top != SLICE
    kept = [unit for unit in UNITS if unit in counts and unit != top]
    missing = [unit for unit in UNITS if unit not in counts]
    if alone and kept:
        sys.exit(f"synthesis log: top {top} with the cell counts of " + ", ".join(kept))
    if not alone and missing:
        sys.exit("synthesis log: no cell count of " + ", ".join(missing))
    rest = int(cells) - sum(counts[unit] for unit in UNITS if unit in counts)
    if rest < 0:
        sys.exit(f"synthesis log: the units hold more cells than the {cells} of the estimate")

    print(f"period {period} ps")
    print(f"estimate of the layout: slack {estimate_slack} ps, {cells} cells, "
          f"{registers} registers, area {area} um2")
    print(f"  from {latest.group(1)}")
    print(f"  to   {latest.group(2)}")
    print(f"timing report: worst slack {float(slack.group(1)):.1f} ps")
    print(f"  from {worst.group(3)}")
    print(f"  to   {worst.group(1)}")
    if alone:
        print(f"top {top} alone: {counts[top]} cells")
    else:
        print(f"cells and worst slack per unit (report over the {listed} worst endpoints):")
        for unit in UNITS:
            instance = "u_" + unit[len("wsc_"):]
            worst_unit = unit_slack.get(instance)
            slack_text = f"{worst_unit:.1f}" if worst_unit is not None else f"above {last:.1f}"
            print(f"  {unit:<18} {counts[unit]:>9}   {slack_text}")
        print(f"  {'top level':<18} {rest:>9}")

    if check:
        misses = []
        if float(slack.group(1)) < 0:
            misses.append(f"timing report {float(slack.group(1)):.1f} ps")
        if estimate_slack < 0:
            misses.append(f"estimate of the layout {estimate_slack} ps")
        if misses:
            sys.exit("synthesis timing: negative slack in the " + " and the ".join(misses))
        print("synthesis timing: met")


if __name__ == "__main__":
    main()
