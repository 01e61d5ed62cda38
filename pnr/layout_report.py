#!/usr/bin/env python3
# =============================================================================
# layout_report.py: figures of the routed units from the flow's reports
# =============================================================================
"""Print, for every unit laid out by the stock flow, the size, the setup and
hold slack of each corner and of the port paths, the router's DRC count, the
unrouted nets, and the run time and peak memory of the flow, then the clock
tree of each unit against the insertion-delay target.

Arguments are UNIT=FLOW_FOLDER, one for each unit. Exits with 1 when a
report, a log or a section is missing, when a line cannot be read, or when a
unit is not clean: a net unrouted, a DRC violation, or negative setup or
hold slack at a corner.
"""

import os
import re
import sys

CORNERS = ("WC", "BC")

# Stage logs of the flow, each ending with its run time and peak memory
STAGES = ("2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
          "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop",
          "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts",
          "5_1_grt", "5_2_route", "5_3_fillcell", "6_1_fill", "6_report")

NUMBER = r"(-?\d+(?:\.\d+)?(?:e[-+]?\d+)?)"


class Missing(Exception):
    """A report, section or line that the unit's figures cannot do without."""


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def sections(text, path):
    """Split a report of '== name' sections, which must end with '== end'."""
    found = {}
    name = None
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("== "):
            name = line[3:].strip()
            if name in found:
                raise Missing(f"{path}:{number}: section {name} twice")
            found[name] = []
        elif name is None:
            raise Missing(f"{path}:{number}: line outside a section: {line}")
        else:
            found[name].append((number, line))
    if "end" not in found:
        raise Missing(f"{path}: no end section, the run did not finish its report")
    for number, line in found["end"]:
        raise Missing(f"{path}:{number}: line after the end: {line}")
    return found


def section(found, name, path):
    if name not in found:
        raise Missing(f"{path}: no section {name}")
    return found[name]


def parse_corners(path):
    found = sections(read(path), path)
    figures = {}

    for number, line in section(found, "size", path):
        match = re.fullmatch(r"(cells|area) " + NUMBER, line)
        if not match:
            raise Missing(f"{path}:{number}: cannot read: {line}")
        figures[match.group(1)] = float(match.group(2))

    for corner in CORNERS:
        for number, line in section(found, f"timing {corner}", path):
            match = re.fullmatch(r"(setup|hold) wns " + NUMBER + " tns " + NUMBER
                                 + " worst " + NUMBER, line)
            if not match:
                raise Missing(f"{path}:{number}: cannot read: {line}")
            kind = match.group(1)
            if (corner, kind) in figures:
                raise Missing(f"{path}:{number}: {kind} of {corner} twice")
            figures[(corner, kind)] = tuple(float(value) for value in match.group(2, 3, 4))

    for number, line in section(found, "ports", path):
        match = re.fullmatch(r"ports routed (\w+) (inputs|outputs) setup " + NUMBER
                             + " hold " + NUMBER, line)
        if not match or match.group(1) not in CORNERS:
            raise Missing(f"{path}:{number}: cannot read: {line}")
        key = ("ports", match.group(1), match.group(2))
        if key in figures:
            raise Missing(f"{path}:{number}: {match.group(2)} of {match.group(1)} twice")
        figures[key] = (float(match.group(3)), float(match.group(4)))

    for number, line in section(found, "wiring", path):
        match = re.fullmatch(r"unrouted (\d+)", line)
        if not match:
            raise Missing(f"{path}:{number}: cannot read: {line}")
        figures["unrouted"] = int(match.group(1))

    needed = ["cells", "area", "unrouted"]
    needed += [(corner, kind) for corner in CORNERS for kind in ("setup", "hold")]
    needed += [("ports", corner, side) for corner in CORNERS for side in ("inputs", "outputs")]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        raise Missing(f"{path}: no figure for " + ", ".join(missing))
    return figures


def count_drc(path):
    """Count the violations of the router's DRC report, reading every line."""
    violations = 0
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip():
            continue
        if re.match(r"violation type: ", line):
            violations += 1
        elif re.match(r"\s+(srcs|bbox|comment|type|cell|net|layer):?", line):
            continue
        else:
            raise Missing(f"{path}:{number}: cannot read: {line}")
    return violations


def last_drc_count(path):
    """The violation count of the router's last iteration, from its log."""
    counts = re.findall(r"Number of violations = (\d+)\.", read(path))
    if not counts:
        raise Missing(f"{path}: no violation count of the router")
    return int(counts[-1])


def run_cost(logs):
    """Run time in seconds over the stages, and the peak memory in kB of any."""
    seconds = 0.0
    peak = 0
    for stage in STAGES:
        path = os.path.join(logs, stage + ".log")
        lines = re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$",
                           read(path), re.MULTILINE)
        if len(lines) != 1:
            raise Missing(f"{path}: {len(lines)} lines of run time, one expected")
        elapsed, memory = lines[0]
        parts = [float(part) for part in elapsed.split(":")]
        value = 0.0
        for part in parts:
            value = value * 60 + part
        seconds += value
        peak = max(peak, int(memory))
    return seconds, peak


def clock_tree(path):
    """The padding of the clock tree and its reference register, from the
    lines that tree_latency.tcl writes into the log of the clock tree step."""
    text = read(path)
    built = re.findall(r"^clock tree: built " + NUMBER + r" ps, (\d+) buffers of \S+ added, mean "
                       + NUMBER + r" ps, target " + NUMBER + r" ps$", text, re.MULTILINE)
    spread = re.findall(r"^clock tree: late arrival " + NUMBER + " to " + NUMBER
                        + r" ps over (\d+) registers$", text, re.MULTILINE)
    reference = re.findall(r"^clock reference: \S+, late " + NUMBER + " ps, early " + NUMBER
                           + " ps$", text, re.MULTILINE)
    if len(built) != 1 or len(spread) != 1 or len(reference) != 1:
        raise Missing(f"{path}: no single set of clock tree lines")
    return {"built": float(built[0][0]), "buffers": int(built[0][1]),
            "mean": float(built[0][2]), "target": float(built[0][3]),
            "earliest": float(spread[0][0]), "latest": float(spread[0][1]),
            "late": float(reference[0][0]), "early": float(reference[0][1])}


def unit_figures(unit, flow):
    reports = os.path.join(flow, "reports", "asap7", unit, "base")
    logs = os.path.join(flow, "logs", "asap7", unit, "base")
    figures = parse_corners(os.path.join(reports, "6_corners.rpt"))
    drc = count_drc(os.path.join(reports, "5_route_drc.rpt"))
    logged = last_drc_count(os.path.join(logs, "5_2_route.log"))
    if logged != drc:
        raise Missing(f"{unit}: the router's log ends with {logged} violations "
                      f"and its report lists {drc}")
    figures["drc"] = drc
    figures["seconds"], figures["peak"] = run_cost(logs)
    figures["tree"] = clock_tree(os.path.join(logs, "4_1_cts.log"))
    return figures


def main():
    units = []
    for argument in sys.argv[1:]:
        unit, _, flow = argument.partition("=")
        if not unit or not flow:
            sys.exit(f"layout report: not UNIT=FLOW_FOLDER: {argument}")
        units.append((unit, os.path.abspath(flow)))
    if not units:
        sys.exit("usage: layout_report.py UNIT=FLOW_FOLDER...")

    header = (f"{'unit':<16} {'cells':>8} {'area um2':>9} {'WC setup':>9} {'WC hold':>8} "
              f"{'BC setup':>9} {'BC hold':>8} {'port min':>9} {'DRC':>5} {'unrouted':>8} "
              f"{'minutes':>8} {'peak GB':>8}")
    print(header)
    failures = []
    trees = []
    for unit, flow in units:
        try:
            figures = unit_figures(unit, flow)
        except Missing as problem:
            print(f"{unit:<16} not read: {problem}")
            failures.append(f"{unit}: not read")
            continue
        ports = min(min(figures[("ports", corner, side)])
                    for corner in CORNERS for side in ("inputs", "outputs"))
        worst = {key: figures[key][2] for key in figures if isinstance(key, tuple)
                 and key[0] in CORNERS}
        print(f"{unit:<16} {figures['cells']:>8,.0f} {figures['area']:>9,.1f} "
              f"{worst[('WC', 'setup')]:>9.1f} {worst[('WC', 'hold')]:>8.1f} "
              f"{worst[('BC', 'setup')]:>9.1f} {worst[('BC', 'hold')]:>8.1f} "
              f"{ports:>9.1f} {figures['drc']:>5} {figures['unrouted']:>8} "
              f"{figures['seconds'] / 60:>8.1f} {figures['peak'] / 2**20:>8.2f}")
        if figures["drc"] or figures["unrouted"] or min(worst.values()) < 0:
            failures.append(f"{unit}: not clean")
        trees.append((unit, figures["tree"]))

    if trees:
        print()
        print(f"{'unit':<16} {'built ps':>9} {'buffers':>8} {'mean ps':>8} {'target':>7} "
              f"{'WC from':>8} {'WC to':>7} {'ref WC':>7} {'ref BC':>7}")
    for unit, tree in trees:
        print(f"{unit:<16} {tree['built']:>9.1f} {tree['buffers']:>8} {tree['mean']:>8.1f} "
              f"{tree['target']:>7.1f} {tree['earliest']:>8.1f} {tree['latest']:>7.1f} "
              f"{tree['late']:>7.1f} {tree['early']:>7.1f}")

    if failures:
        sys.exit("layout report: " + "; ".join(failures))


if __name__ == "__main__":
    main()
