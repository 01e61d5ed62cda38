#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py: draws one-line RTL faults into the mutant table
# =============================================================================
"""Draw mutant lines for units and append them to the mutant table.

Lines are drawn with shuf from a random source made of a named seed, half
from control logic and half from the data path. Each drawn line takes the
first operator of a fixed list that applies to it. Rows are only ever
appended, and lines already in the table are never drawn again.
"""

import argparse
import os
import re
import subprocess
import sys
import tempfile

TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list: pattern, replacement, name
OPERATORS = [
    (r"==", "!=", "equal-to-unequal"),
    (r"!=", "==", "unequal-to-equal"),
    (r"&&", "||", "and-to-or"),
    (r"\|\|", "&&", "or-to-and"),
    (r"(?<![<>=!])>=(?!=)", ">", "ge-to-gt"),
    (r"(?<![<=>-])<(?![<=])", "<=", "lt-to-le"),
    (r"(?<![<>=-])>(?![>=])", ">=", "gt-to-ge"),
    (r"(?<=\s)\+(?=\s)", "-", "plus-to-minus"),
    (r"(?<=\s)-(?=\s)", "+", "minus-to-plus"),
    (r"1'b1", "1'b0", "one-to-zero"),
    (r"1'b0", "1'b1", "zero-to-one"),
    (r"!(?=[a-z(])", "", "drop-not"),
    (r"~(?=[a-z(])", "", "drop-invert"),
    (r"(?<=\s)&(?=\s)", "|", "bitand-to-bitor"),
    (r"(?<=\s)\|(?=\s)", "&", "bitor-to-bitand"),
]

CONTROL_WORDS = re.compile(
    r"valid|state|pend|epoch|count|commit|los|fast|flag|ack|cancel|req|slot|"
    r"load|clear|window|idle|run|good|deb|frame|position|boundary|event|mask|"
    r"sel|enable|_en\b|busy|freeze|adapt|quad|prev")

SKIP = re.compile(
    r"^\s*(//|`|assert|assume|cover|localparam|parameter|typedef|import|"
    r"input|output|logic|module|endmodule|function|endfunction|end|begin|"
    r"else\s*$|case|endcase|default|generate|endgenerate|genvar|\$)")


CHECK_LOOP = re.compile(r"begin\s*:\s*\w*(check|assert)\w*")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def candidates(files, kind):
    found = []
    for path in files:
        with open(path, encoding="utf-8") as handle:
            lines = handle.readlines()
        in_check = False
        macro_depth = 0
        for number, text in enumerate(lines, start=1):
            body = text.split("//")[0]
            if "ifndef SYNTHESIS" in text:
                in_check = True
            if in_check and "`endif" in text:
                in_check = False
                continue
            # Assertion macros and the loops that only hold checks
            if macro_depth or body.lstrip().startswith("`"):
                macro_depth += body.count("(") - body.count(")")
                macro_depth = max(macro_depth, 0)
                continue
            if CHECK_LOOP.search(body):
                continue
            if in_check or SKIP.match(body) or not body.strip():
                continue
            if not any(re.search(pattern, body) for pattern, _, _ in OPERATORS):
                continue
            is_control = bool(CONTROL_WORDS.search(body))
            if (kind == "control") == is_control:
                found.append(f"{path}:{number}")
    return found


def shuffled(items, seed_name):
    with tempfile.NamedTemporaryFile() as source:
        source.write((seed_name + "\n").encode() * 65536)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", text=True,
                                capture_output=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    body, sep, comment = text.partition("//")
    for pattern, replacement, _ in OPERATORS:
        match = re.search(pattern, body)
        if match:
            new_body = body[:match.start()] + replacement + body[match.end():]
            return new_body + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed-name", required=True)
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    added = []

    for kind, count in (("control", args.control), ("data", args.data)):
        pool = shuffled(candidates(args.files, kind), f"{args.seed_name}-{kind}")
        for entry in pool:
            if count == 0:
                break
            path, number = entry.rsplit(":", 1)
            if (path, number) in taken:
                continue
            with open(path, encoding="utf-8") as handle:
                old = handle.readlines()[int(number) - 1].rstrip("\n")
            new = mutate(old)
            if new is None or new == old:
                continue
            added.append([str(next_id), args.unit, kind, path, number,
                          old, new, args.test])
            taken.add((path, number))
            next_id += 1
            count -= 1
        if count:
            sys.exit(f"only found too few {kind} lines for {args.unit}")

    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a", encoding="utf-8") as handle:
        if new_file:
            handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL.\n")
            handle.write("# " + "\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"added {len(added)} rows for {args.unit}")


if __name__ == "__main__":
    main()
