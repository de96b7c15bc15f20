import re
import sys
from collections import defaultdict

# usage: unit_table.py NETLIST LIBERTY..
#
# Registers and macros keep the instance path of their source, so they belong to the
# unit named by its first part. Logic cells mostly carry made-up names and are given to
# the unit whose registers, macros or output ports they feed. A logic cell that feeds
# several units is counted as shared.

CELL_HEAD = re.compile(r'^\s*cell\s*\(\s*"?([\w$]+)"?\s*\)')
PIN_HEAD = re.compile(r'^\s*(?:pin|bus)\s*\(\s*"?([\w$]+)')
DIRECTION = re.compile(r'^\s*direction\s*:\s*"?(\w+)')
AREA = re.compile(r'^\s*area\s*:\s*([\d.eE+-]+)')
SEQUENTIAL = re.compile(r'^\s*(ff|ff_bank|latch|latch_bank)\s*\(')
MEMORY = re.compile(r'^\s*memory\s*\(')
INSTANCE = re.compile(r'^  ([\w$]+) +(\\\S+|[\w$]+) +\($')
CONNECTION = re.compile(r'^\s+\.([\w$]+)\((.*)\),?$')
OUTPUT_PORT = re.compile(r'^  output (?:\[[^\]]+\] )?([\w$]+);$')
NET = re.compile(r'\\\S+ |[\w$.]+(?:\[\d+\])?')

TOP = "(top)"
SHARED = "(shared)"


class Cell:
    def __init__(self):
        self.area = None
        self.kind = "logic"
        self.outputs = set()


class Instance:
    def __init__(self, name, cell, unit):
        self.name = name
        self.cell = cell
        self.unit = unit
        self.inputs = []


def read_liberty(paths):
    cells = {}
    for path in paths:
        cell = None
        pin = None
        with open(path, errors="replace") as text:
            for line in text:
                head = CELL_HEAD.match(line)
                if head:
                    cell = cells.setdefault(head.group(1), Cell())
                    pin = None
                    continue
                if cell is None:
                    continue
                area = AREA.match(line)
                direction = DIRECTION.match(line)
                pin_head = PIN_HEAD.match(line)
                if area and cell.area is None:
                    cell.area = float(area.group(1))
                elif SEQUENTIAL.match(line):
                    cell.kind = "register"
                elif MEMORY.match(line):
                    cell.kind = "macro"
                elif pin_head:
                    pin = pin_head.group(1)
                elif pin and direction and direction.group(1) == "output":
                    cell.outputs.add(pin)
    return cells


def unit_of(name, cell):
    base = name.split("[")[0]
    if "." in base:
        return base.split(".")[0]
    return None if cell.kind == "logic" else TOP


def read_netlist(path, cells):
    instances = []
    driver = {}
    outputs = []
    unknown = set()
    current = None
    with open(path, errors="replace") as text:
        for line in text:
            if current is None:
                port = OUTPUT_PORT.match(line)
                head = INSTANCE.match(line)
                if port:
                    outputs.append(port.group(1))
                elif head and head.group(1) not in cells:
                    unknown.add(head.group(1))
                elif head:
                    name = head.group(2).lstrip("\\").rstrip()
                    cell = cells[head.group(1)]
                    current = Instance(name, cell, unit_of(name, cell))
                    instances.append(current)
                continue
            if line.strip() == ");":
                current = None
                continue
            pin = CONNECTION.match(line)
            if not pin:
                continue
            nets = [net.strip().lstrip("\\") for net in NET.findall(pin.group(2))]
            if pin.group(1) in current.cell.outputs:
                for net in nets:
                    driver[net] = current
            else:
                current.inputs += nets
    return instances, driver, outputs, unknown


def attribute(instances, driver, outputs):
    # Walk back from every register, macro and output port through the logic that feeds it
    claims = defaultdict(set)
    stack = []

    def claim(net, unit):
        source = driver.get(net)
        if source is not None and source.unit is None and unit not in claims[source]:
            claims[source].add(unit)
            stack.append((source, unit))

    for instance in instances:
        if instance.unit is not None:
            for net in instance.inputs:
                claim(net, instance.unit)
    for net in outputs:
        claim(net, TOP)
    while stack:
        instance, unit = stack.pop()
        for net in instance.inputs:
            claim(net, unit)

    for instance in instances:
        if instance.unit is None:
            units = claims.get(instance, set())
            instance.unit = next(iter(units)) if len(units) == 1 else (SHARED if units else TOP)


def main():
    if len(sys.argv) < 3:
        print("usage: unit_table.py NETLIST LIBERTY..")
        return 2
    cells = read_liberty(sys.argv[2:])
    instances, driver, outputs, unknown = read_netlist(sys.argv[1], cells)
    attribute(instances, driver, outputs)

    totals = defaultdict(lambda: {"cells": 0, "registers": 0, "macros": 0, "area": 0.0})
    for instance in instances:
        row = totals[instance.unit]
        row["cells"] += 1
        row["area"] += instance.cell.area or 0.0
        if instance.cell.kind == "register":
            row["registers"] += 1
        elif instance.cell.kind == "macro":
            row["macros"] += 1
    totals["total"] = {key: sum(row[key] for row in list(totals.values()))
                       for key in ("cells", "registers", "macros", "area")}

    units = sorted((unit for unit in totals if unit != "total"), key=lambda unit: -totals[unit]["area"])
    whole = totals["total"]["area"]
    print(f"{'unit':<18} {'cells':>9} {'registers':>9} {'macros':>6} {'area um2':>12} {'share':>6}")
    for unit in units + ["total"]:
        row = totals[unit]
        share = 100.0 * row["area"] / whole if whole else 0.0
        print(f"{unit:<18} {row['cells']:>9} {row['registers']:>9} {row['macros']:>6} "
              f"{row['area']:>12.0f} {share:>5.1f}%")

    missing = [instance.cell for instance in instances if instance.cell.area is None]
    if unknown:
        print(f"cells missing from the libraries: {' '.join(sorted(unknown))}")
    if not instances or missing or unknown:
        print("the table is incomplete")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
