#!/usr/bin/env python3
"""Cut a hierarchical netlist into library blocks: split_netlist.py <netlist> <top> <dir>"""
import re
import sys
from pathlib import Path

MIN_LINES = 20000

module_start = re.compile(r"^module\s+([A-Za-z_][A-Za-z0-9_$]*)")
instance_line = re.compile(r"^\s+([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")


def read_modules(path):
    modules = {}
    pending = []
    name = None
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = module_start.match(line)
                if match:
                    name = match.group(1)
                    body = pending + [line]
                    pending = []
                elif line.strip():
                    pending.append(line)
                continue
            body.append(line)
            if line.startswith("endmodule"):
                modules[name] = body
                name = None
    if name is not None:
        sys.exit(f"split_netlist: module {name} has no endmodule")
    return modules


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    netlist, top, out_dir = sys.argv[1], sys.argv[2], Path(sys.argv[3])
    modules = read_modules(netlist)
    if top not in modules:
        sys.exit(f"split_netlist: no module {top} in {netlist}")

    # Children and flattened size of every module
    children = {}
    for name, body in modules.items():
        children[name] = []
        for line in body:
            match = instance_line.match(line)
            if match and match.group(1) in modules:
                children[name].append(match.group(1))
    flat_lines = {}

    def flatten(name):
        if name not in flat_lines:
            flat_lines[name] = len(modules[name]) + sum(flatten(child) for child in children[name])
        return flat_lines[name]

    def subtree(name, found):
        if name not in found:
            found.append(name)
            for child in children[name]:
                subtree(child, found)
        return found

    # The first modules below the top that are big enough become blocks, and
    # everything else stays with the top. A module used on both sides goes
    # into both files.
    blocks = []
    kept = []

    def walk(name):
        if name in kept or name in blocks:
            return
        if name != top and flatten(name) > MIN_LINES:
            blocks.append(name)
            return
        kept.append(name)
        for child in children[name]:
            walk(child)

    walk(top)
    in_blocks = set().union(*[subtree(block, []) for block in blocks])
    kept += [name for name in modules if name not in in_blocks and name not in kept]

    # One file per block and one for the top, modules in netlist order
    out_dir.mkdir(parents=True, exist_ok=True)
    order = list(modules)
    for block in blocks:
        members = set(subtree(block, []))
        with open(out_dir / f"{block}.v", "w") as out:
            for name in order:
                if name in members:
                    out.writelines(modules[name])
    with open(out_dir / f"{top}.v", "w") as out:
        for name in order:
            if name in kept:
                out.writelines(modules[name])
    with open(out_dir / "blocks.txt", "w") as out:
        for block in blocks:
            out.write(f"{block}\n")
    for block in blocks:
        print(f"{block}: {flatten(block)} lines")
    print(f"{top}: {sum(len(modules[name]) for name in kept)} lines without its {len(blocks)} blocks")


if __name__ == "__main__":
    main()
