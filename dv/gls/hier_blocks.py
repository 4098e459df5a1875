#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)(\s*\()")
INSTANCE_LINE = re.compile(r"^(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s+(?:\\\S+|[A-Za-z_][\w$]*)\s*\($)")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    modules = {}
    texts = {}
    current = None
    with open(path, errors="replace") as netlist:
        for line in netlist:
            match = MODULE_LINE.match(line)
            if match:
                current = plain(match.group(1))
                modules[current] = []
                texts[current] = [line]
                continue
            if current is None:
                continue
            texts[current].append(line)
            if line.startswith("endmodule"):
                current = None
                continue
            match = INSTANCE_LINE.match(line)
            if match:
                modules[current].append(plain(match.group(2)))
    return modules, texts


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


def simple_names(modules):
    names = {}
    taken = set()
    for name in modules:
        simple = re.sub(r"\W", "_", name)
        while simple in taken:
            simple += "_"
        taken.add(simple)
        names[name] = simple
    return names


def write_split(directory, modules, texts, names):
    # One file per module, named after it, so that Verilator reads only the modules a run needs
    directory.mkdir(parents=True, exist_ok=True)
    for name, lines in texts.items():
        with open(directory / f"{names[name]}.v", "w") as out:
            for line in lines:
                match = MODULE_LINE.match(line)
                if match:
                    line = f"module {names[name]}{match.group(2)}{line[match.end():]}"
                else:
                    match = INSTANCE_LINE.match(line)
                    if match and plain(match.group(2)) in names:
                        line = f"{match.group(1)}{names[plain(match.group(2))]}{match.group(3)}{line[match.end():]}"
                out.write(line)


def main():
    parser = argparse.ArgumentParser(
        description="Write a Verilator control file that verilates the larger modules of a netlist "
        "as hierarchical blocks.")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", default="erd_gate")
    parser.add_argument("--min-cells", type=int, default=10000,
                        help="cells a module holds, with its smaller children, to become a block")
    parser.add_argument("--split", type=Path,
                        help="write each module to its own file in this folder, under a plain name")
    args = parser.parse_args()

    modules, texts = read_modules(args.netlist)
    if args.top not in modules:
        print(f"error: {args.netlist} holds no module {args.top}", file=sys.stderr)
        return 1
    blocks, rest = choose_blocks(modules, args.top, args.min_cells)
    names = simple_names(modules) if args.split else {name: name for name in modules}
    if args.split:
        write_split(args.split, modules, texts, names)

    print("`verilator_config")
    for name, cells in blocks.items():
        print(f'hier_block -module "{names[name]}"')
        print(f"block {name}: {cells} cells", file=sys.stderr)
    print(f"{args.top} outside the blocks: {rest} cells", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
