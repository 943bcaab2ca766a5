#!/usr/bin/env python3
"""SRAM macro and standard-cell area of a synthesized netlist, in total and per unit.

Flops and macros belong to the unit of their instance path below the core, split as the flop
count splits them. The synthesized netlist is flat and names its other cells _N_, so we give
each such cell to the unit that most of its loads belong to, working back from the registers
and macros. A cell whose loads are all output ports takes the unit that most of its drivers
belong to, and any cell still left over goes to the core itself.
"""

import argparse
import gzip
import re
import sys
from collections import Counter, defaultdict, deque
from pathlib import Path


class AreaError(Exception):
    pass


# Liberty

def open_text(path):
    if not path.is_file():
        raise AreaError(f"missing file {path}")
    if path.suffix == ".gz":
        return gzip.open(path, "rt", errors="replace")
    return open(path, errors="replace")


PIECE = re.compile(r"([^{};]*)([{};])")
GROUP = re.compile(r"^(\w+)\s*\((.*)\)$")
ATTRIBUTE = re.compile(r"^(\w+)\s*:\s*\"?([^\"]*?)\"?$")
COMMENT = re.compile(r"/\*.*?\*/", re.DOTALL)
PIN_GROUPS = ("pin", "bus", "bundle")
STATE_GROUPS = ("ff", "latch", "ff_bank", "latch_bank", "statetable")


def read_liberty(path, cells):
    """Adds area, input and output pins and sequential kind of every cell of one Liberty file."""
    found = 0
    with open_text(path) as handle:
        text = COMMENT.sub("", handle.read())
    stack = []
    cell = None
    pin = None

    def attribute(line):
        match = ATTRIBUTE.match(line)
        if not match or cell is None:
            return
        key, value = match.group(1), match.group(2).strip()
        if key == "area" and len(stack) == 2:
            cell["area"] = float(value)
        elif key == "direction" and len(stack) == 3 and pin is not None:
            cell["inputs" if value == "input" else "outputs"].add(pin)

    # Some libraries leave the semicolon off a line, so each line of a piece is read alone
    for body, mark in PIECE.findall(text):
        lines = [line.strip() for line in body.splitlines() if line.strip()]
        head = lines.pop() if lines else ""
        for line in lines:
            attribute(line)
        if mark == "{":
            group = GROUP.match(head)
            kind = group.group(1) if group else ""
            name = group.group(2).strip().strip('"') if group else ""
            if kind == "cell" and len(stack) == 1:
                cell = {"area": None, "outputs": set(), "inputs": set(), "sequential": False}
                cells[name] = cell
                found += 1
            elif kind in PIN_GROUPS and len(stack) == 2 and cell is not None:
                pin = name
            elif kind in STATE_GROUPS and len(stack) == 2 and cell is not None:
                cell["sequential"] = True
            stack.append(kind)
        else:
            attribute(head)
            if mark == "}":
                if not stack:
                    raise AreaError(f"unbalanced braces in {path}")
                kind = stack.pop()
                if kind == "cell" and len(stack) == 1:
                    cell = None
                elif kind in PIN_GROUPS and len(stack) == 2:
                    pin = None
    if found == 0:
        raise AreaError(f"no cell in the Liberty file {path}")


# Netlist

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|\S")
LINE_COMMENT = re.compile(r"//[^\n]*")


def plain(name):
    return name[1:] if name.startswith("\\") else name


class Netlist:
    def __init__(self):
        self.widths = {}
        self.instances = []
        self.aliases = []


class Parser:
    def __init__(self, text):
        text = COMMENT.sub(" ", text)
        text = LINE_COMMENT.sub(" ", text)
        self.tokens = TOKEN.findall(text)
        self.index = 0

    def peek(self):
        return self.tokens[self.index] if self.index < len(self.tokens) else None

    def take(self, expected=None):
        token = self.peek()
        if token is None:
            raise AreaError("netlist ends early")
        if expected is not None and token != expected:
            raise AreaError(f"netlist: expected '{expected}', found '{token}'")
        self.index += 1
        return token

    def range_(self):
        if self.peek() != "[":
            return None
        self.take("[")
        high = int(self.take())
        self.take(":")
        low = int(self.take())
        self.take("]")
        return high, low

    def declaration(self, netlist):
        if self.peek() in ("wire", "reg", "logic", "signed"):
            self.take()
        bits = self.range_()
        while True:
            name = plain(self.take())
            netlist.widths[name] = bits
            if self.take() == ";":
                return

    def expression(self, netlist):
        """Bits of an expression, most significant first, None for a constant bit."""
        token = self.take()
        if token == "{":
            if self.tokens[self.index].isdigit() and self.tokens[self.index + 1] == "{":
                count = int(self.take())
                self.take("{")
                inner = self.expression(netlist)
                self.take("}")
                self.take("}")
                return inner * count
            bits = []
            while True:
                bits += self.expression(netlist)
                separator = self.take()
                if separator == "}":
                    return bits
                if separator != ",":
                    raise AreaError(f"netlist: unexpected '{separator}' in a concatenation")
        if "'" in token or token.isdigit():
            size = token.split("'")[0]
            return [None] * (int(size) if size else 32)
        name = plain(token)
        if self.peek() == "[":
            self.take("[")
            high = int(self.take())
            if self.peek() == ":":
                self.take(":")
                low = int(self.take())
                self.take("]")
                step = -1 if high >= low else 1
                return [f"{name}[{i}]" for i in range(high, low + step, step)]
            self.take("]")
            return [f"{name}[{high}]"]
        bits = netlist.widths.get(name)
        if bits is None:
            return [name]
        high, low = bits
        step = -1 if high >= low else 1
        return [f"{name}[{i}]" for i in range(high, low + step, step)]

    def instance(self, netlist, cell):
        if self.peek() == "#":
            raise AreaError(f"netlist: parameters on an instance of {cell}")
        name = plain(self.take())
        self.take("(")
        pins = {}
        while self.peek() != ")":
            if self.take() != ".":
                raise AreaError(f"netlist: instance {name} is connected by position")
            pin = plain(self.take())
            self.take("(")
            bits = [] if self.peek() == ")" else self.expression(netlist)
            self.take(")")
            pins[pin] = [bit for bit in bits if bit is not None]
            if self.peek() == ",":
                self.take(",")
        self.take(")")
        self.take(";")
        netlist.instances.append((cell, name, pins))

    def parse(self):
        netlist = Netlist()
        while self.peek() is not None and self.peek() != "module":
            self.take()
        self.take("module")
        while self.take() != ";":
            pass
        while True:
            token = self.take()
            if token == "endmodule":
                break
            if token in ("input", "output", "inout", "wire", "supply0", "supply1", "tri"):
                self.declaration(netlist)
            elif token == "assign":
                left = self.expression(netlist)
                self.take("=")
                right = self.expression(netlist)
                self.take(";")
                netlist.aliases.extend(zip(reversed(left), reversed(right)))
            else:
                self.instance(netlist, token)
        if "module" in self.tokens[self.index:]:
            raise AreaError("the netlist holds more than one module; a flat netlist is needed")
        return netlist


def count_statements(text):
    """Instances by a plain count of the text, to check the parser against."""
    body = COMMENT.sub(" ", text)
    return len(re.findall(r"^\s*(?!module\b)[A-Za-z_][\w$]*\s+(?:\\\S+|[A-Za-z_][\w$]*)\s*\(", body,
                          re.MULTILINE))


# Units

def unit_of(path, core):
    parts = path.split(".")
    if parts[0] != core or len(parts) < 2:
        return None
    unit = parts[1]
    if len(parts) == 2 or not unit.startswith("u_"):
        return core
    if len(parts) > 3 and parts[2].startswith("u_"):
        return f"{unit}.{parts[2]}"
    return unit


def vote(counter):
    if not counter:
        return None
    best = max(counter.values())
    return min(unit for unit, count in counter.items() if count == best)


def assign_units(netlist, cells, core):
    """Unit of every instance, and how many were placed by name, loads, drivers or not at all."""
    alias = {}

    def root(net):
        while alias.get(net, net) != net:
            net = alias[net]
        return net

    for left, right in netlist.aliases:
        if left is not None and right is not None:
            alias[root(left)] = root(right)

    drivers = defaultdict(list)
    loads = defaultdict(list)
    for index, (cell, name, pins) in enumerate(netlist.instances):
        library = cells[cell]
        for pin, bits in pins.items():
            if pin in library["outputs"]:
                for bit in bits:
                    drivers[root(bit)].append(index)
            elif pin in library["inputs"]:
                for bit in bits:
                    loads[root(bit)].append(index)
            else:
                raise AreaError(f"pin {pin} of cell {cell} (instance {name}) is not in its library")

    units = [unit_of(name, core) for _, name, _ in netlist.instances]
    how = Counter()
    how["name"] = sum(unit is not None for unit in units)

    # Output nets of each unnamed cell, and the unnamed cells that read them
    outputs = defaultdict(list)
    readers_left = [0] * len(units)
    readers = defaultdict(list)
    for net, driving in drivers.items():
        for driver in driving:
            if units[driver] is None:
                outputs[driver].append(net)
                for load in loads.get(net, ()):
                    if units[load] is None:
                        readers_left[driver] += 1
                        readers[load].append(driver)

    # Back from the registers and macros: each cell takes the unit of most of its loads
    ready = deque(i for i, unit in enumerate(units) if unit is None and readers_left[i] == 0)
    undecided = set()
    while ready:
        index = ready.popleft()
        counter = Counter()
        for net in outputs[index]:
            for load in loads.get(net, ()):
                if units[load]:
                    counter[units[load]] += 1
        units[index] = vote(counter)
        if units[index] is None:
            undecided.add(index)
            units[index] = ""
        else:
            how["loads"] += 1
        for driver in readers[index]:
            readers_left[driver] -= 1
            if readers_left[driver] == 0:
                ready.append(driver)
    looped = [i for i, unit in enumerate(units) if unit is None]
    for index in looped:
        undecided.add(index)
        units[index] = ""

    # Forward from the drivers for cells whose loads gave no unit
    changed = True
    while changed and undecided:
        changed = False
        for index in sorted(undecided):
            counter = Counter()
            for pin, bits in netlist.instances[index][2].items():
                if pin not in cells[netlist.instances[index][0]]["inputs"]:
                    continue
                for bit in bits:
                    for driver in drivers.get(root(bit), ()):
                        if units[driver]:
                            counter[units[driver]] += 1
            unit = vote(counter)
            if unit:
                units[index] = unit
                undecided.discard(index)
                how["drivers"] += 1
                changed = True
    for index in undecided:
        units[index] = core
    how["core"] = len(undecided)
    how["loops"] = len(looped)
    return units, how


# Report

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--build", required=True)
    parser.add_argument("--cell-lib", nargs="+", required=True, type=Path)
    parser.add_argument("--macro-lib", nargs="*", type=Path, default=[])
    parser.add_argument("--core", default="u_ifu", help="instance name of the core below the top")
    parser.add_argument("--source", default="make synth", help="the command named on each line")
    parser.add_argument("--expect-total", type=float,
                        help="area of cells and macros that synthesis gave, to 0.1 um^2")
    args = parser.parse_args()
    build = args.build

    try:
        cells = {}
        for path in args.cell_lib:
            read_liberty(path, cells)
        macros = {}
        for path in args.macro_lib:
            read_liberty(path, macros)
        overlap = sorted(set(cells) & set(macros))
        if overlap:
            raise AreaError(f"cells in both the cell and the macro libraries: {overlap[:5]}")
        library = {**cells, **macros}

        if not args.netlist.is_file() or args.netlist.stat().st_size == 0:
            raise AreaError(f"missing netlist {args.netlist}")
        text = args.netlist.read_text(errors="replace")
        netlist = Parser(text).parse()
        expected = count_statements(text)
        if len(netlist.instances) != expected:
            raise AreaError(f"{len(netlist.instances)} instances read, {expected} in the text")
        if not netlist.instances:
            raise AreaError("no instance in the netlist")
        for cell, name, _ in netlist.instances:
            if cell not in library or library[cell]["area"] is None:
                raise AreaError(f"no area for cell {cell} (instance {name})")

        units, how = assign_units(netlist, library, args.core)
    except (AreaError, OSError, ValueError) as error:
        print(f"area_report: build {build}: {error}", file=sys.stderr)
        return 1

    # Totals by cell type
    macro_count = Counter()
    cell_count = Counter()
    for cell, _, _ in netlist.instances:
        (macro_count if cell in macros else cell_count)[cell] += 1
    macro_area = sum(macros[cell]["area"] * count for cell, count in macro_count.items())
    cell_area = sum(cells[cell]["area"] * count for cell, count in cell_count.items())

    # Standard cells and flops per unit
    unit_area = defaultdict(float)
    unit_flops = Counter()
    unit_cells = Counter()
    for (cell, _, _), unit in zip(netlist.instances, units):
        if cell in macros:
            continue
        unit_area[unit] += cells[cell]["area"]
        unit_cells[unit] += 1
        if cells[cell]["sequential"]:
            unit_flops[unit] += 1

    source = args.source
    print(f"build {build}: {sum(macro_count.values())} SRAM macros, {macro_area:.1f} um^2 ({source})")
    for cell in sorted(macro_count):
        count = macro_count[cell]
        print(f"build {build}: {count:5d} x {cell}, {macros[cell]['area'] * count:.1f} um^2 "
              f"({macros[cell]['area']:.3f} each)")
    print(f"build {build}: standard-cell area {cell_area:.1f} um^2, "
          f"{sum(cell_count.values())} cells ({source})")
    for unit in sorted(unit_area):
        print(f"build {build}: standard cells in {unit}: {unit_area[unit]:.1f} um^2, "
              f"{unit_flops[unit]} flops, {unit_cells[unit]} cells")
    print(f"build {build}: cells placed by instance path {how['name']}, by their loads "
          f"{how['loads']}, by their drivers {how['drivers']}, at the core {how['core']}"
          + (f", {how['loops']} of them in combinational loops" if how["loops"] else ""))

    if args.expect_total is not None and abs(cell_area + macro_area - args.expect_total) > 0.1:
        print(f"area_report: build {build}: cells and macros hold {cell_area + macro_area:.1f} um^2 "
              f"by the libraries, synthesis gave {args.expect_total:.1f} um^2", file=sys.stderr)
        return 1

    total = sum(unit_area.values())
    if abs(total - cell_area) > 1e-6 * max(cell_area, 1.0) \
            or sum(unit_cells.values()) != sum(cell_count.values()) or "" in unit_area:
        print(f"area_report: build {build}: the units add up to {total:.1f} um^2, "
              f"the netlist holds {cell_area:.1f} um^2", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
