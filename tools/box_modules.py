#!/usr/bin/env python3
# =============================================================================
# box_modules.py: kept modules of a netlist turned into black boxes
# =============================================================================
"""Copy a hierarchical netlist with the named modules left out, so that
eqcheck takes them as the black boxes of its reference. Synthesis writes a
kept module that it built in several ways as variants (m, m$1, ...), all
with the ports of the text, and layout may add more; every variant is left
out and its instances are renamed to the module itself.

Arguments: input netlist, output netlist, then the modules. Exits with 1
when a module has no definition in the netlist, or when nothing names one.
"""

import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*[(;#]", re.MULTILINE)


def base_name(name, boxes):
    """The boxed module that a module name is a variant of, or None."""
    bare = name[1:] if name.startswith("\\") else name
    for box in boxes:
        if bare == box or re.fullmatch(re.escape(box) + r"\$\w+", bare):
            return box
    return None


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: box_modules.py NETLIST OUTPUT MODULE...")
    source, target, boxes = sys.argv[1], sys.argv[2], sys.argv[3:]
    with open(source, encoding="utf-8") as handle:
        text = handle.read()

    # Definitions of the boxed modules and their variants
    kept, removed = [], {}
    position = 0
    for match in MODULE.finditer(text):
        if match.start() < position:
            continue
        end = text.find("endmodule", match.end())
        if end < 0:
            sys.exit(f"box modules: module {match.group(1)} has no end")
        end += len("endmodule")
        box = base_name(match.group(1), boxes)
        if box:
            kept.append(text[position:match.start()])
            removed.setdefault(box, []).append(match.group(1))
            position = end
    kept.append(text[position:])
    text = "".join(kept)
    missing = [box for box in boxes if box not in removed]
    if missing:
        sys.exit("box modules: no definition of " + ", ".join(missing))

    # Instances of the variants
    renamed = 0
    for box, names in removed.items():
        for name in names:
            if name == box:
                continue
            pattern = re.escape(name) + (r"(?=\s)" if name.startswith("\\") else r"\b")
            text, count = re.subn(r"(^|\n)(\s*)" + pattern, r"\1\2" + box, text)
            renamed += count

    with open(target, "w", encoding="utf-8") as handle:
        handle.write(text)
    print("box modules: " + ", ".join(f"{box} ({len(names)} definitions)"
                                       for box, names in sorted(removed.items()))
          + f", {renamed} instances renamed")


if __name__ == "__main__":
    main()
