#!/usr/bin/env python3
# =============================================================================
# output_check.py: every unit output driven straight by a register
# =============================================================================
"""Check, on the synthesized netlist of each unit, that every bit of every
output port is driven by the output of a flip-flop, directly or through a
chain of single-input buffers and inverters. ASAP7 flip-flops have only an
inverted output (QN), so the true value passes one inverter, and synthesis
puts a buffer between ports that share a net. A constant output (a tie
cell) has no path and is listed apart.

Arguments: --liberty FILE for each library, then UNIT=NETLIST for each
unit. Exits with 1 when a netlist or library is missing, when a statement
of the netlist cannot be read, when a cell is not in the libraries, or
when any output bit is driven by logic, by an input port or by nothing.
Each offending port is named with its bits and the cell that drives them.
"""

import argparse
import gzip
import os
import re
import sys

NAME = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
BIT = NAME + r"(?:\s*\[\s*\d+\s*\])?"
CHAIN_LIMIT = 16


class Unreadable(Exception):
    """A file or statement that the check cannot do without."""


# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

def read_text(path):
    if not os.path.isfile(path):
        raise Unreadable(f"missing file {path}")
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt", encoding="utf-8", errors="replace") as handle:
        return handle.read()


def read_cells(paths):
    """Kind, inputs and outputs of every cell: register, buffer, inverter,
    constant or logic."""
    cells = {}
    for path in paths:
        text = read_text(path)
        parts = re.split(r"\n\s*cell\s*\(\s*\"?([^\s\")]+)\"?\s*\)\s*\{", text)
        if len(parts) < 3:
            raise Unreadable(f"{path}: no cell")
        for name, body in zip(parts[1::2], parts[2::2]):
            inputs, outputs = [], {}
            pins = re.split(r"\n\s*pin\s*\(\s*\"?([^\s\")]+)\"?\s*\)\s*\{", body)
            for pin, pin_body in zip(pins[1::2], pins[2::2]):
                direction = re.search(r"direction\s*:\s*(\w+)\s*;", pin_body)
                if not direction:
                    raise Unreadable(f"{path}: cell {name} pin {pin} has no direction")
                if direction.group(1) == "input":
                    inputs.append(pin)
                elif direction.group(1) == "output":
                    function = re.search(r"function\s*:\s*\"([^\"]*)\"", pin_body)
                    outputs[pin] = function.group(1).replace(" ", "") if function else None
            register = re.search(r"\n\s*ff\s*\(", body) is not None
            kind = "logic"
            if register:
                kind = "register"
            elif not inputs and all(value in ("0", "1") for value in outputs.values()):
                kind = "constant"
            elif len(inputs) == 1 and len(outputs) == 1:
                function = next(iter(outputs.values()))
                if function in (inputs[0], f"({inputs[0]})"):
                    kind = "buffer"
                elif function in (f"!{inputs[0]}", f"(!{inputs[0]})", f"!({inputs[0]})"):
                    kind = "inverter"
            cells[name] = (kind, inputs, list(outputs))
    return cells


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

def net_name(text):
    text = text.strip()
    if text.startswith("\\"):
        return text.split()[0]
    return re.sub(r"\s+", "", text)


def port_bits(declaration):
    match = re.fullmatch(r"(input|output|inout)\s*(?:wire\s*)?(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.+)",
                         declaration, re.DOTALL)
    if not match:
        raise Unreadable(f"cannot read declaration: {declaration[:120]}")
    direction, high, low, names = match.groups()
    bits = []
    for name in names.split(","):
        name = name.strip()
        if not re.fullmatch(NAME, name):
            raise Unreadable(f"cannot read port name: {name}")
        if high is None:
            bits.append(name)
        else:
            step = 1 if int(high) >= int(low) else -1
            bits += [f"{name}[{index}]" for index in range(int(low), int(high) + step, step)]
    return direction, bits


def read_unit(path, unit, cells):
    """Drivers of every net of the unit's module, and its port bits."""
    text = read_text(path)
    match = re.search(r"^\s*module\s+" + re.escape(unit) + r"\b(.*?)^\s*endmodule",
                      text, re.MULTILINE | re.DOTALL)
    if not match:
        raise Unreadable(f"{path}: no module {unit}")
    body = re.sub(r"//[^\n]*|/\*.*?\*/", "", match.group(1), flags=re.DOTALL)
    statements = [statement.strip() for statement in body.split(";")][1:]

    inputs, outputs = set(), []
    drivers = {}
    aliases = {}

    def drive(net, driver):
        if net in drivers:
            raise Unreadable(f"{path}: net {net} driven twice")
        drivers[net] = driver

    for statement in statements:
        if not statement:
            continue
        word = statement.split()[0]
        if word in ("input", "output", "inout"):
            direction, bits = port_bits(statement)
            if direction == "input":
                inputs.update(bits)
            elif direction == "output":
                outputs += bits
            else:
                raise Unreadable(f"{path}: inout port in {statement[:80]}")
            continue
        if word == "wire":
            if "=" in statement:
                raise Unreadable(f"{path}: cannot read: {statement[:120]}")
            continue
        if word == "assign":
            assignment = re.fullmatch(r"assign\s+(" + BIT + r")\s*=\s*(" + BIT
                                      + r"|1'b[01])\s*", statement + " ")
            if not assignment:
                raise Unreadable(f"{path}: cannot read: {statement[:120]}")
            aliases[net_name(assignment.group(1))] = net_name(assignment.group(2))
            continue
        instance = re.fullmatch(r"(" + NAME + r")\s+(" + NAME + r")\s*\((.*)\)", statement,
                                re.DOTALL)
        if not instance:
            raise Unreadable(f"{path}: cannot read: {statement[:120]}")
        cell, name, connections = instance.groups()
        if cell not in cells:
            raise Unreadable(f"{path}: cell {cell} of {name.strip()} is in no library")
        kind, cell_inputs, cell_outputs = cells[cell]
        pins = {}
        for connection in re.findall(r"\.\s*(\w+)\s*\(([^()]*)\)", connections):
            pins[connection[0]] = net_name(connection[1]) if connection[1].strip() else None
        for pin in cell_outputs:
            if pins.get(pin):
                drive(pins[pin], (kind, cell, name.strip(), pins.get(cell_inputs[0])
                                  if kind in ("buffer", "inverter") else None))

    for net, source in aliases.items():
        if re.fullmatch(r"1'b[01]", source):
            drive(net, ("constant", source, "assign", None))
        else:
            drive(net, ("alias", "assign", net, source))
    return inputs, outputs, drivers


def trace(bit, inputs, drivers):
    """What drives an output bit, past buffers, inverters and aliases."""
    net = bit
    steps = []
    for _ in range(CHAIN_LIMIT):
        if net in drivers:
            kind, cell, name, source = drivers[net]
            if kind in ("register", "constant", "logic"):
                return kind, cell, name, steps
            steps.append(cell)
            if source is None:
                return "undriven", cell, name, steps
            net = source
        elif net in inputs:
            return "input", "port", net, steps
        else:
            return "undriven", "-", net, steps
    return "chain", "-", net, steps


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def bus(bit):
    match = re.fullmatch(r"(.*)\[(\d+)\]", bit)
    return (match.group(1), int(match.group(2))) if match else (bit, None)


def bit_ranges(indexes):
    """Bits of a bus as [high:low,...], runs of consecutive bits joined."""
    if indexes == [None]:
        return ""
    runs = []
    for index in sorted(indexes):
        if runs and index == runs[-1][1] + 1:
            runs[-1][1] = index
        else:
            runs.append([index, index])
    text = [f"{high}:{low}" if high != low else f"{low}" for low, high in reversed(runs)]
    return "[" + ",".join(text) + "]"


def check_unit(unit, path, cells):
    inputs, outputs, drivers = read_unit(path, unit, cells)
    if not outputs:
        raise Unreadable(f"{path}: module {unit} has no output")
    counts = {"register": 0, "constant": 0}
    chained = 0
    offending = {}
    for bit in outputs:
        kind, cell, name, steps = trace(bit, inputs, drivers)
        if kind in counts:
            counts[kind] += 1
            chained += bool(steps)
            continue
        port, index = bus(bit)
        key = (port, kind, cell)
        offending.setdefault(key, []).append(index)
    bad = sum(len(indexes) for indexes in offending.values())
    print(f"{unit:<16} {len(outputs):>6} output bits: {counts['register']} from a register "
          f"({chained} through buffers or inverters), {counts['constant']} constant, "
          f"{bad} not from a register")
    for (port, kind, cell), indexes in sorted(offending.items()):
        what = {"logic": f"logic cell {cell}", "input": "an input port",
                "undriven": "no driver", "chain": "a chain of over 16 cells"}[kind]
        bits = "bit" if len(indexes) == 1 else "bits"
        print(f"  {unit} {path} {port}{bit_ranges(indexes)}: {len(indexes)} {bits} "
              f"driven by {what}")
    return bad


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("units", nargs="+", metavar="UNIT=NETLIST")
    arguments = parser.parse_args()

    try:
        cells = read_cells(arguments.liberty)
    except Unreadable as problem:
        sys.exit(f"output check: {problem}")

    failures = []
    for argument in arguments.units:
        unit, _, path = argument.partition("=")
        if not unit or not path:
            sys.exit(f"output check: not UNIT=NETLIST: {argument}")
        try:
            if check_unit(unit, path, cells):
                failures.append(unit)
        except Unreadable as problem:
            print(f"{unit:<16} not read: {problem}")
            failures.append(unit)
    if failures:
        sys.exit("output check: outputs not from a register or not read in " + ", ".join(failures))


if __name__ == "__main__":
    main()
