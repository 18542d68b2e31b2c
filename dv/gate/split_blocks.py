#!/usr/bin/env python3
"""Split a gate netlist into hierarchy blocks for Verilator"""

import argparse
import hashlib
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)(\s+\S+\s*\(\s*)$")
CELL = re.compile(r"^\s+([A-Za-z0-9_]+_ASAP7_75t_[RLS]|fake[a-z0-9_]+)\s")
PREFIX = "gate_"


def plain_name(name, taken):
    base = PREFIX + re.sub(r"[^A-Za-z0-9]+", "_", name.lstrip("\\")).strip("_")
    name = base
    serial = 1
    while name in taken:
        serial += 1
        name = f"{base}_{serial}"
    taken.add(name)
    return name


def read_netlist(path):
    """Return the modules in file order, the modules each one instantiates and its own cells"""
    order = []
    instances = {}
    cells = {}
    current = None
    with open(path, encoding="utf-8") as source:
        for line in source:
            match = MODULE.match(line)
            if match:
                current = match.group(1)
                order.append(current)
                instances[current] = []
                cells[current] = 0
            elif line.startswith("endmodule"):
                current = None
            elif current is not None:
                if CELL.match(line):
                    cells[current] += 1
                else:
                    match = INSTANCE.match(line)
                    if match:
                        instances[current].append(match.group(2))
    return order, instances, cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="netlist as synthesis wrote it, for the cell counts")
    parser.add_argument("gates", help="the same netlist with every cell written as logic")
    parser.add_argument("top", help="name under which the top module is written")
    parser.add_argument("out_dir")
    parser.add_argument("--module", help="netlist module to take as the top, if not the top")
    parser.add_argument("--max-cells", type=int, required=True)
    parser.add_argument("--min-cells", type=int, required=True)
    args = parser.parse_args()

    # Read the hierarchy and count the cells under each module
    print(f"split_blocks: reading {args.netlist}", flush=True)
    order, instances, own = read_netlist(args.netlist)
    root = args.module or args.top
    root = root if root in instances else "\\" + root
    if root not in instances:
        sys.exit(f"split_blocks: no module {args.module or args.top} in {args.netlist}")
    children = {name: [child for child in found if child in instances]
                for name, found in instances.items()}
    total = {}

    def count(name):
        if name not in total:
            total[name] = own[name] + sum(count(child) for child in children[name])
        return total[name]

    count(root)
    order = [name for name in order if name in total]

    # Take the modules below the top as blocks, and split a block that is too large into the
    # modules below it, unless most of its cells are its own. The cells of a split module and
    # every small module stay in the testbench build.
    blocks = []
    pending = list(children[root])
    while pending:
        name = pending.pop(0)
        if total[name] > args.max_cells and 2 * own[name] < total[name]:
            pending.extend(children[name])
        elif total[name] >= args.min_cells and name not in blocks:
            blocks.append(name)
    blocks.sort(key=lambda name: total[name], reverse=True)

    # Give each module below the top a plain name of its own, so that none clashes with the RTL
    taken = {args.top}
    names = {root: args.top}
    for name in order:
        if name != root:
            names[name] = plain_name(name, taken)

    # Write each module to a file of its own name, so that Verilator reads only those it needs
    print(f"split_blocks: writing {args.out_dir}", flush=True)
    handle = None
    digests = {}
    with open(args.gates, encoding="utf-8") as source:
        for line in source:
            match = MODULE.match(line)
            if match:
                if match.group(1) not in names:
                    continue
                module = match.group(1)
                handle = open(f"{args.out_dir}/{names[module]}.v", "w", encoding="utf-8")
                digests[module] = hashlib.sha1()
                line = MODULE.sub(f"module {names[module]}(", line, count=1)
            elif handle is None:
                continue
            else:
                match = INSTANCE.match(line)
                if match and match.group(2) in names:
                    line = match.group(1) + names[match.group(2)] + match.group(3)
            handle.write(line)
            digests[module].update(line.encode())
            if line.startswith("endmodule"):
                handle.close()
                handle = None

    # Sign each block with the text of its modules, so that an unchanged block can be reused
    def sign(name, digest):
        digest.update(digests[name].digest())
        for child in children[name]:
            sign(child, digest)
        return digest

    # Mark the blocks for Verilator, largest first
    with open(f"{args.out_dir}.vlt", "w", encoding="utf-8") as vlt, \
            open(f"{args.out_dir}.list", "w", encoding="utf-8") as listing:
        vlt.write("`verilator_config\n")
        for block in blocks:
            vlt.write(f'hier_block -module "{names[block]}"\n')
            listing.write(f"{names[block]} {sign(block, hashlib.sha1()).hexdigest()}\n")

    kept = total[root] - sum(total[block] for block in blocks)
    print(f"split_blocks: {len(order)} modules, {total[root]} cells, {len(blocks)} blocks, "
          f"{kept} cells left in the testbench build")
    for block in blocks:
        print(f"split_blocks: block {names[block]}, {total[block]} cells")


if __name__ == "__main__":
    main()
