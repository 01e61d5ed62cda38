#!/usr/bin/env python3
# =============================================================================
# layout_report.py: figures of a routed layout from the flow's reports
# =============================================================================
"""Print the size, the setup and hold slack of each corner, the router's
DRC count and the unrouted nets of a layout run of the stock flow.

Exits with 1 when a report or a section is missing, when a line cannot be
read, or when the layout is not clean: a net unrouted, a DRC violation,
or negative setup or hold slack at a corner.
"""

import os
import re
import sys

CORNERS = ("WC", "BC")

NUMBER = r"(-?\d+(?:\.\d+)?(?:e[-+]?\d+)?)"


def fail(message):
    sys.exit(f"layout report: {message}")


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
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
                fail(f"{path}:{number}: section {name} twice")
            found[name] = []
        elif name is None:
            fail(f"{path}:{number}: line outside a section: {line}")
        else:
            found[name].append((number, line))
    if "end" not in found:
        fail(f"{path}: no end section, the run did not finish its report")
    return found


def section(found, name, path):
    if name not in found:
        fail(f"{path}: no section {name}")
    return found[name]


def parse_corners(path):
    found = sections(read(path), path)
    figures = {}

    for number, line in section(found, "size", path):
        match = re.fullmatch(r"(cells|area) " + NUMBER, line)
        if not match:
            fail(f"{path}:{number}: cannot read: {line}")
        figures[match.group(1)] = float(match.group(2))

    for corner in CORNERS:
        for number, line in section(found, f"timing {corner}", path):
            match = re.fullmatch(r"(setup|hold) wns " + NUMBER + " tns " + NUMBER
                                 + " worst " + NUMBER, line)
            if not match:
                fail(f"{path}:{number}: cannot read: {line}")
            kind = match.group(1)
            if (corner, kind) in figures:
                fail(f"{path}:{number}: {kind} of {corner} twice")
            figures[(corner, kind)] = tuple(float(value) for value in match.group(2, 3, 4))

    for number, line in section(found, "wiring", path):
        match = re.fullmatch(r"unrouted (\d+)", line)
        if not match:
            fail(f"{path}:{number}: cannot read: {line}")
        figures["unrouted"] = int(match.group(1))

    needed = ["cells", "area", "unrouted"] + [(corner, kind) for corner in CORNERS
                                               for kind in ("setup", "hold")]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        fail(f"{path}: no figure for " + ", ".join(missing))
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
            fail(f"{path}:{number}: cannot read: {line}")
    return violations


def last_drc_count(path):
    """The violation count of the router's last iteration, from its log."""
    counts = re.findall(r"Number of violations = (\d+)\.", read(path))
    if not counts:
        fail(f"{path}: no violation count of the router")
    return int(counts[-1])


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: layout_report.py REPORTS_DIR")
    reports = os.path.abspath(sys.argv[1])
    figures = parse_corners(os.path.join(reports, "6_corners.rpt"))
    drc = count_drc(os.path.join(reports, "5_route_drc.rpt"))
    logs = reports.replace(os.sep + "reports" + os.sep, os.sep + "logs" + os.sep)
    logged = last_drc_count(os.path.join(logs, "5_2_route.log"))
    if logged != drc:
        fail(f"the router's log ends with {logged} violations and its report lists {drc}")

    print(f"cells          {figures['cells']:,.0f}")
    print(f"area           {figures['area']:,.1f} um2")
    print(f"{'corner':<8} {'check':<6} {'WNS ps':>10} {'TNS ps':>14} {'worst ps':>10}")
    clean = True
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            wns, tns, worst = figures[(corner, kind)]
            print(f"{corner:<8} {kind:<6} {wns:>10.1f} {tns:>14.1f} {worst:>10.1f}")
            clean = clean and worst >= 0
    print(f"DRC violations {drc}")
    print(f"unrouted nets  {figures['unrouted']}")

    if drc or figures["unrouted"] or not clean:
        fail("the layout is not clean")


if __name__ == "__main__":
    main()
