#!/usr/bin/env python3
# =============================================================================
# output_check.py: every unit output driven straight by a register
# =============================================================================
"""Check, on the synthesized netlist of each unit, that every bit of every
output port is driven by the output of a flip-flop, directly or through a
chain of single-input buffers and inverters. ASAP7 flip-flops have only an
inverted output (QN), so the true value passes one inverter, and synthesis
puts a buffer between ports that share a net. A constant output (a tie
cell) has no path and is listed apart. A unit that keeps modules apart is
followed through their ports.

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

def bare(name):
    """A module or net name without the escape and its closing space."""
    name = name.strip()
    return name[1:].rstrip() if name.startswith("\\") else re.sub(r"\s+", "", name)


def split_top(text):
    """Split at commas outside braces, brackets and parentheses."""
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "{[(":
            depth += 1
        elif char in "}])":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return parts


class Module:
    """Ports, bus widths, drivers and instances of one module."""

    def __init__(self, name, body, path):
        self.name = name
        self.path = path
        self.ports = {}
        self.buses = {}
        self.statements = [statement.strip() for statement in body.split(";")][1:]

    def declare(self, statement):
        match = re.fullmatch(r"(input|output|inout|wire)\s*(?:signed\s*)?"
                             r"(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.+)", statement, re.DOTALL)
        if not match:
            raise Unreadable(f"{self.path}: cannot read declaration: {statement[:120]}")
        kind, high, low, names = match.groups()
        if kind == "inout":
            raise Unreadable(f"{self.path}: inout port in {self.name}")
        for name in split_top(names):
            if "=" in name:
                raise Unreadable(f"{self.path}: cannot read: {statement[:120]}")
            name = bare(name)
            if high is None:
                bits = [name]
            else:
                step = -1 if int(high) >= int(low) else 1
                bits = [f"{name}[{index}]" for index in range(int(high), int(low) + step, step)]
                self.buses[name] = bits
            if kind != "wire":
                self.ports[name] = (kind, bits)

    def bits(self, text):
        """Bits of an expression, the most significant first."""
        text = text.strip()
        if not text:
            return []
        repeat = re.fullmatch(r"\{\s*(\d+)\s*\{(.*)\}\s*\}", text, re.DOTALL)
        if repeat:
            return int(repeat.group(1)) * self.bits(repeat.group(2))
        if text.startswith("{") and text.endswith("}"):
            return [bit for part in split_top(text[1:-1]) for bit in self.bits(part)]
        constant = re.fullmatch(r"(\d+)\s*'\s*[sS]?([bBhHdD])\s*([0-9a-fA-F_]+)", text)
        if constant:
            width, base, digits = constant.groups()
            value = int(digits.replace("_", ""), {"b": 2, "h": 16, "d": 10}[base.lower()])
            return [f"1'b{(value >> index) & 1}" for index in reversed(range(int(width)))]
        if text.startswith("\\"):
            return [bare(text)]
        select = re.fullmatch(r"([A-Za-z_][A-Za-z0-9_$]*)\s*\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\]",
                              text)
        if select:
            name, high, low = select.groups()
            if low is None:
                return [f"{name}[{high}]"]
            step = -1 if int(high) >= int(low) else 1
            return [f"{name}[{index}]" for index in range(int(high), int(low) + step, step)]
        if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", text):
            return list(self.buses.get(text, [text]))
        raise Unreadable(f"{self.path}: cannot read expression {text[:80]} in {self.name}")


def read_modules(path):
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", read_text(path), flags=re.DOTALL)
    modules = {}
    for match in re.finditer(r"^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)(.*?)^\s*endmodule",
                             text, re.MULTILINE | re.DOTALL):
        name = bare(match.group(1))
        modules[name] = Module(name, match.group(2), path)
    for module in modules.values():
        for statement in module.statements:
            if statement.split()[:1] and statement.split()[0] in ("input", "output", "inout", "wire"):
                module.declare(statement)
    return modules


def link(modules, cells):
    """Driver of every bit of every module: a library cell, a sub-module's
    output, an alias or a constant; and for each sub-module instance, the
    parent bit on each of its input bits."""
    for module in modules.values():
        module.drivers = {}

        def drive(bit, driver, module=module):
            if bit in module.drivers:
                raise Unreadable(f"{module.path}: {bit} driven twice in {module.name}")
            module.drivers[bit] = driver

        for statement in module.statements:
            if not statement or statement.split()[0] in ("input", "output", "inout", "wire"):
                continue
            if statement.startswith("assign"):
                left, sep, right = statement[len("assign"):].partition("=")
                left_bits, right_bits = module.bits(left), module.bits(right)
                if not sep or len(left_bits) != len(right_bits):
                    raise Unreadable(f"{module.path}: cannot read: {statement[:120]}")
                for target, source in zip(left_bits, right_bits):
                    drive(target, ("alias", source))
                continue
            instance = re.fullmatch(r"(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
                                    r"\s*\((.*)\)", statement, re.DOTALL)
            if not instance:
                raise Unreadable(f"{module.path}: cannot read: {statement[:120]}")
            cell, name = bare(instance.group(1)), bare(instance.group(2))
            pins = {}
            for connection in split_top(instance.group(3)):
                pin = re.fullmatch(r"\s*\.\s*(\\\S+|\w+)\s*\((.*)\)\s*", connection, re.DOTALL)
                if not pin:
                    raise Unreadable(f"{module.path}: cannot read connection {connection[:80]}")
                pins[bare(pin.group(1))] = module.bits(pin.group(2))
            if cell in modules:
                child = modules[cell]
                inputs = {}
                for port, bits in pins.items():
                    if port not in child.ports:
                        raise Unreadable(f"{module.path}: {cell} has no port {port}")
                    direction, port_bits = child.ports[port]
                    if bits and len(bits) != len(port_bits):
                        raise Unreadable(f"{module.path}: {name}.{port} connects {len(bits)} bits "
                                         f"to {len(port_bits)}")
                    for parent_bit, child_bit in zip(bits, port_bits):
                        if direction == "output":
                            drive(parent_bit, ("module", child, name, child_bit))
                        else:
                            inputs[child_bit] = parent_bit
                module.instances = getattr(module, "instances", {})
                module.instances[name] = inputs
                continue
            if cell not in cells:
                raise Unreadable(f"{module.path}: cell {cell} of {name} is in no library")
            kind, cell_inputs, cell_outputs = cells[cell]
            for pin in cell_outputs:
                if pins.get(pin):
                    if len(pins[pin]) != 1:
                        raise Unreadable(f"{module.path}: pin {pin} of {name} takes one bit")
                    source = None
                    if kind in ("buffer", "inverter") and pins.get(cell_inputs[0]):
                        source = pins[cell_inputs[0]][0]
                    drive(pins[pin][0], ("cell", kind, cell, name, source))


def trace(module, bit):
    """What drives a bit, past buffers, inverters, aliases and module
    borders: register, constant, logic, input, undriven or chain."""
    stack = []
    chain = 0
    cell = "-"
    for _ in range(4 * CHAIN_LIMIT):
        if re.fullmatch(r"1'b[01]", bit):
            return "constant", "assign", chain
        driver = module.drivers.get(bit)
        if driver is None:
            port = module.ports.get(re.sub(r"\[\d+\]$", "", bit))
            if port and port[0] == "input" and bit in port[1]:
                if not stack:
                    return "input", "port", chain
                module, inputs = stack.pop()
                if bit not in inputs:
                    return "undriven", "-", chain
                bit = inputs[bit]
                continue
            return "undriven", cell, chain
        if driver[0] == "alias":
            bit = driver[1]
        elif driver[0] == "module":
            _, child, name, child_bit = driver
            stack.append((module, module.instances[name]))
            module, bit = child, child_bit
        else:
            _, kind, cell, name, source = driver
            if kind in ("register", "constant", "logic"):
                return kind, cell, chain
            chain += 1
            if chain > CHAIN_LIMIT:
                return "chain", cell, chain
            if source is None:
                return "undriven", cell, chain
            bit = source
    return "chain", cell, chain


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
    modules = read_modules(path)
    if unit not in modules:
        raise Unreadable(f"{path}: no module {unit}")
    link(modules, cells)
    top = modules[unit]
    outputs = [bit for direction, bits in top.ports.values() if direction == "output"
               for bit in bits]
    if not outputs:
        raise Unreadable(f"{path}: module {unit} has no output")
    counts = {"register": 0, "constant": 0}
    chained = 0
    offending = {}
    for bit in outputs:
        kind, cell, steps = trace(top, bit)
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
