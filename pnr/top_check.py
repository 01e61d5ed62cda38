#!/usr/bin/env python3
# =============================================================================
# top_check.py: slice netlist around the units is wiring only
# =============================================================================
"""Check that the top module of a synthesized netlist holds nothing but
instances of the units and wiring, so that laying out the units covers
every cell.

Arguments: netlist, top module, then the unit modules. A unit may appear
under a name that synthesis gave it for its parameters, starting with the
unit's name. Wiring is an assignment, a net declaration with a value or a
port connection of a unit whose sides are plain names, bit or part selects
at constant indexes, constants and concatenations of those. Exits with 1
when the top module is missing, when a unit is missing or appears twice,
when the top holds any other cell, or when any such side is an expression.
"""

import re
import sys

DECLARATIONS = {"input", "output", "inout", "wire", "supply0", "supply1"}

# Wiring operands
NAME = r"(?:[A-Za-z_][A-Za-z0-9_$]*|\\\S+\s)"
SELECT = r"\[\s*\d+\s*(?:(?::|\+:|-:)\s*\d+\s*)?\]"
CONSTANT = r"(?:\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+|\d+)"
OPERAND = re.compile(r"\s*(?:(" + NAME + r")\s*(?:" + SELECT + r"\s*)*|" + CONSTANT + r")\s*")


def top_body(text, top):
    match = re.search(r"^\s*module\s+" + re.escape(top) + r"\b(.*?)^\s*endmodule",
                      text, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit(f"top check: no module {top}")
    return match.group(1)


def split_top_level(text, separator):
    """Split at separators outside braces, brackets and parentheses."""
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "{[(":
            depth += 1
        elif char in "}])":
            depth -= 1
            if depth < 0:
                return None
        elif char == separator and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    if depth:
        return None
    parts.append(text[start:])
    return parts


def is_wiring(text):
    """A plain name, a select at constant indexes, a constant, or a
    concatenation of these."""
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        parts = split_top_level(text[1:-1], ",")
        return bool(parts) and all(part.strip() and is_wiring(part) for part in parts)
    # An escaped name ends at white space, which the statement may have lost
    return OPERAND.fullmatch(text + " ") is not None


def check_assignments(text):
    """Sides of "left = right, ..." that are not wiring."""
    parts = split_top_level(text, ",")
    if parts is None:
        return [text]
    bad = []
    for part in parts:
        left, sep, right = part.partition("=")
        if not sep or right.startswith("=") or not is_wiring(left) or not is_wiring(right):
            bad.append(part.strip())
    return bad


def check_declaration(statement):
    """Net declarations with a value, such as wire [3:0] a = b."""
    if "=" not in statement:
        return []
    rest = re.sub(r"^\w+\s*(?:signed\s*)?(?:\[\s*\d+\s*:\s*\d+\s*\]\s*)?", "", statement)
    return check_assignments(rest)


def group_end(text, start):
    """Index just past the parenthesized group that opens at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return None


def check_instance(statement):
    """Port connections of a unit instance that are not wiring."""
    rest = re.sub(r"^(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*", "", statement)

    # Parameters, then the instance name
    if rest.startswith("#"):
        rest = rest[1:].lstrip()
        end = group_end(rest, 0) if rest.startswith("(") else None
        if end is None:
            return [statement]
        rest = rest[end:].lstrip()
    rest = re.sub(r"^" + NAME + r"?\s*", "", rest)
    end = group_end(rest, 0) if rest.startswith("(") else None
    if end is None or rest[end:].strip():
        return [statement]

    connections = split_top_level(rest[1:end - 1], ",")
    if connections is None:
        return [statement]
    bad = []
    for connection in connections:
        connection = connection.strip()
        named = re.fullmatch(r"\.\s*" + NAME + r"?\s*\((.*)\)", connection, re.DOTALL)
        value = named.group(1) if named else connection
        if value.strip() and not is_wiring(value):
            bad.append(connection)
    return bad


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
    logic = []
    assigns = 0
    for statement in statements:
        if not statement:
            continue
        word = statement.split()[0]
        if word == "assign":
            assigns += 1
            logic += check_assignments(statement[len(word):])
            continue
        if word in DECLARATIONS:
            logic += check_declaration(statement)
            continue
        owner = [unit for unit in units if word == unit or word.startswith(unit + "_")
                 or word.startswith(unit + "#") or word.startswith("\\" + unit)]
        if len(owner) == 1:
            found[owner[0]] += 1
            logic += check_instance(statement)
        else:
            others[word] = others.get(word, 0) + 1

    print(f"top {top}: {sum(found.values())} unit instances, {assigns} assignments, "
          f"{sum(others.values())} other cells, {len(logic)} connections with logic")
    for text in logic[:20]:
        print(f"  logic: {' '.join(text.split())[:160]}")
    problems = [f"{unit} appears {count} times" for unit, count in found.items() if count != 1]
    problems += [f"{count} cells {cell}" for cell, count in sorted(others.items())]
    if logic:
        problems.append(f"{len(logic)} connections with logic")
    if problems:
        sys.exit("top check: " + ", ".join(problems))


if __name__ == "__main__":
    main()
