#!/usr/bin/env python3
"""Replace standard-cell instances by their logic"""

import re
import sys

TOKEN = re.compile(r"(\d+'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_]+)|([A-Za-z_][A-Za-z0-9_$]*)")
INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\S+)\s*\($")
CONNECTION = re.compile(r"^\s*\.([A-Za-z_][A-Za-z0-9_]*)\((.*)\),?\s*$")


def substitute(text, names):
    def replace(match):
        if match.group(1):
            return match.group(1)
        return names.get(match.group(2), match.group(2))
    return TOKEN.sub(replace, text)


class Cell:
    def __init__(self, name, body):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.registered = set()
        self.internal = []
        statements = []
        for line in body.splitlines():
            words = line.strip().rstrip(";").split()
            if not words:
                continue
            if words[0] in ("input", "output") and len(words) == 2:
                (self.inputs if words[0] == "input" else self.outputs).append(words[1])
            elif words[0] in ("wire", "reg") and len(words) == 2:
                if words[1] in self.outputs and words[0] == "reg":
                    self.registered.add(words[1])
                elif words[1] not in self.inputs + self.outputs:
                    self.internal.append((words[0], words[1]))
            else:
                statements.append(line)
        self.body = "\n".join(statements)
        self.sequential = "always" in self.body

        # Fold the internal wires of a logic cell into one expression per output
        self.expressions = {}
        if not self.sequential:
            assigns = dict(re.findall(r"assign\s+(\w+)\s*=\s*(.*?);", self.body))
            for output in self.outputs:
                self.expressions[output] = self.fold(assigns[output], assigns, 0)

    def fold(self, text, assigns, depth):
        if depth > 20:
            sys.exit(f"inline_cells: {self.name} does not fold")
        used = {match.group(2) for match in TOKEN.finditer(text) if match.group(2)}
        internal = {name: f"({self.fold(assigns[name], assigns, depth + 1)})"
                    for _, name in self.internal if name in used and name in assigns}
        return substitute(text, internal)

    def write(self, pins, serial):
        lines = []
        reads = {pin: f"({net} )" for pin, net in pins.items()}
        if not self.sequential:
            for output in self.outputs:
                if pins.get(output):
                    lines.append(f"  assign {pins[output]} = {substitute(self.expressions[output], reads)};")
            return lines

        # Give each internal net of a flip-flop or latch a name of its own
        names = dict(reads)
        for kind, name in self.internal:
            names[name] = f"gate_cell_{serial}_{name.strip('_')}"
            lines.append(f"  {kind} {names[name]};")
        for output in self.outputs:
            names[output] = f"gate_cell_{serial}_{output}"
            lines.append(f"  {'reg' if output in self.registered else 'wire'} {names[output]};")
            if pins.get(output):
                lines.append(f"  assign {pins[output]} = {names[output]};")
        lines.extend(substitute(self.body, names).splitlines())
        return lines


def read_cells(path):
    text = open(path, encoding="utf-8").read()
    return {name: Cell(name, body) for name, body in
            re.findall(r"^module (\w+)\(.*?\);\n(.*?)^endmodule", text, re.M | re.S)}


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: inline_cells.py CELLS NETLIST OUTPUT")
    cells = read_cells(sys.argv[1])
    counts = {}
    serial = 0
    with open(sys.argv[2], encoding="utf-8") as source, \
            open(sys.argv[3], "w", encoding="utf-8") as output:
        lines = iter(source)
        for line in lines:
            if line.lstrip().startswith("(*"):
                continue
            match = INSTANCE.match(line)
            if not match or match.group(1) not in cells:
                if match and match.group(1).endswith(("_ASAP7_75t_R", "_ASAP7_75t_L")):
                    sys.exit(f"inline_cells: no model of {match.group(1)}")
                output.write(line)
                continue

            # Read the pins of one cell, one connection a line
            cell = cells[match.group(1)]
            pins = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                pin = CONNECTION.match(pin_line)
                if not pin:
                    sys.exit(f"inline_cells: cannot read {pin_line.strip()!r} of {match.group(2)}")
                pins[pin.group(1)] = pin.group(2).strip()
            for name in cell.inputs:
                if not pins.get(name):
                    sys.exit(f"inline_cells: {match.group(2)} leaves input {name} open")
            serial += 1
            counts[cell.name] = counts.get(cell.name, 0) + 1
            output.write("\n".join(cell.write(pins, serial)) + "\n")

    sequential = sum(count for name, count in counts.items() if cells[name].sequential)
    print(f"inline_cells: {serial} cells of {len(counts)} types, {sequential} flip-flops or latches")


if __name__ == "__main__":
    main()
