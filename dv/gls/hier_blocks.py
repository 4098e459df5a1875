#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE_LINE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    modules = {}
    current = None
    with open(path, errors="replace") as netlist:
        for line in netlist:
            match = MODULE_LINE.match(line)
            if match:
                current = modules.setdefault(plain(match.group(1)), [])
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is not None:
                match = INSTANCE_LINE.match(line)
                if match:
                    current.append(plain(match.group(1)))
    return modules


def choose_blocks(modules, top, min_cells):
    # Cells of a module with every child that is not a block of its own inlined into it
    blocks = {}
    inlined = {}

    def size(name):
        if name not in inlined:
            total = sum(size(child) if child in modules else 1 for child in modules[name])
            if name != top and total >= min_cells:
                blocks[name] = total
                total = 0
            inlined[name] = total
        return inlined[name]

    size(top)
    return blocks, inlined[top]


def main():
    parser = argparse.ArgumentParser(
        description="Write a Verilator control file that verilates the larger modules of a netlist "
        "as hierarchical blocks.")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", default="erd_gate")
    parser.add_argument("--min-cells", type=int, default=10000,
                        help="cells a module holds, with its smaller children, to become a block")
    args = parser.parse_args()

    modules = read_modules(args.netlist)
    if args.top not in modules:
        print(f"error: {args.netlist} holds no module {args.top}", file=sys.stderr)
        return 1
    blocks, rest = choose_blocks(modules, args.top, args.min_cells)

    print("`verilator_config")
    for name, cells in blocks.items():
        print(f'hier_block -module "{name}"')
        print(f"block {name}: {cells} cells", file=sys.stderr)
    print(f"{args.top} outside the blocks: {rest} cells", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
