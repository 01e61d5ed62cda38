#!/usr/bin/env python3
# =============================================================================
# module_variants.py: each variant of a kept module as a netlist alone
# =============================================================================
"""Write every variant of a kept module of a hierarchical netlist (m, m$1,
...) as a netlist of its own, in which that variant is named m and is the
top, with the modules that it instantiates, so that eqcheck can prove it
against the RTL of m. The files are FOLDER/m.v, FOLDER/m$1.v and so on.

Arguments: input netlist, output folder, module. Prints the variants, one a
line. Exits with 1 when the module has no definition or no instance in the
netlist.
"""

import os
import re
import sys

from box_modules import MODULE, base_name

WORD = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*")


def definitions(text):
    """Name and text of every module of the netlist, in order."""
    modules = {}
    position = 0
    for match in MODULE.finditer(text):
        if match.start() < position:
            continue
        end = text.find("endmodule", match.end())
        if end < 0:
            sys.exit(f"module variants: module {match.group(1)} has no end")
        end += len("endmodule")
        modules[match.group(1)] = text[match.start():end]
        position = end
    return modules


def instantiated(body, modules, name):
    """Modules of the netlist that a module body instantiates."""
    inner = body[body.find(";") + 1:]
    return {word for word in WORD.findall(inner) if word in modules and word != name}


def closure(name, modules):
    """A module and every module below it, the module first."""
    order, pending = [], [name]
    while pending:
        current = pending.pop()
        if current in order:
            continue
        order.append(current)
        pending.extend(sorted(instantiated(modules[current], modules, current)))
    return order


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: module_variants.py NETLIST FOLDER MODULE")
    source, folder, module = sys.argv[1:]
    with open(source, encoding="utf-8") as handle:
        text = handle.read()
    modules = definitions(text)

    # The comments that head the netlist, such as the line of its writer
    first = MODULE.search(text)
    header = text[:first.start()] if first else ""
    if re.sub(r"/\*.*?\*/|//[^\n]*|\s", "", header, flags=re.DOTALL):
        header = ""

    variants = [name for name in modules if base_name(name, [module]) == module]
    if not variants:
        sys.exit(f"module variants: no definition of {module}")

    # Every instance of the module must use a variant written here
    used = set()
    for name, body in modules.items():
        if base_name(name, [module]) != module:
            used |= {word for word in instantiated(body, modules, name)
                     if base_name(word, [module]) == module}
    if not used:
        sys.exit(f"module variants: no instance of {module}")

    os.makedirs(folder, exist_ok=True)
    for variant in variants:
        names = closure(variant, modules)
        if any(base_name(name, [module]) == module for name in names[1:]):
            sys.exit(f"module variants: {variant} holds another variant of {module}")
        bare = variant[1:] if variant.startswith("\\") else variant
        top = re.sub(r"^(\s*module\s+)" + re.escape(variant), r"\g<1>" + module,
                     modules[variant], count=1)
        with open(os.path.join(folder, bare + ".v"), "w", encoding="utf-8") as handle:
            handle.write(header + top + "\n")
            for name in names[1:]:
                handle.write("\n" + modules[name] + "\n")
        print(bare)


if __name__ == "__main__":
    main()
