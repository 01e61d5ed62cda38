#!/usr/bin/env python3
# =============================================================================
# top_check.py: slice netlist around the units is wiring only
# =============================================================================
"""Check that the top module of a synthesized netlist holds nothing but
instances of the units, so that laying out the units covers every cell.

Arguments: netlist, top module, then the unit modules. A unit may appear
under a name that synthesis gave it for its parameters, starting with the
unit's name. Exits with 1 when the top module is missing, when a unit is
missing or appears twice, or when the top holds any other cell.
"""

import re
import sys

KEYWORDS = {"input", "output", "inout", "wire", "assign", "supply0", "supply1"}


def top_body(text, top):
    match = re.search(r"^\s*module\s+" + re.escape(top) + r"\b(.*?)^\s*endmodule",
                      text, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit(f"top check: no module {top}")
    return match.group(1)


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: top_check.py NETLIST TOP UNIT...")
    path, top, units = sys.argv[1], sys.argv[2], sys.argv[3:]
    with open(path, encoding="utf-8", errors="replace") as handle:
        body = top_body(handle.read(), top)

    # Statements after the port list, without comments
    body = re.sub(r"//[^\n]*|/\*.*?\*/", "", body, flags=re.DOTALL)
    statements = [statement.strip() for statement in body.split(";")][1:]

    found = {unit: 0 for unit in units}
    others = {}
    assigns = 0
    for statement in statements:
        if not statement:
            continue
        word = statement.split()[0]
        if word in KEYWORDS:
            assigns += word == "assign"
            continue
        owner = [unit for unit in units if word == unit or word.startswith(unit + "_")
                 or word.startswith(unit + "#") or word.startswith("\\" + unit)]
        if len(owner) == 1:
            found[owner[0]] += 1
        else:
            others[word] = others.get(word, 0) + 1

    print(f"top {top}: {sum(found.values())} unit instances, {assigns} assignments, "
          f"{sum(others.values())} other cells")
    problems = [f"{unit} appears {count} times" for unit, count in found.items() if count != 1]
    problems += [f"{count} cells {cell}" for cell, count in sorted(others.items())]
    if problems:
        sys.exit("top check: " + ", ".join(problems))


if __name__ == "__main__":
    main()
