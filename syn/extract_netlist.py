#!/usr/bin/env python3
"""Cut one module and every module below it out of a hierarchical netlist.

usage: extract_netlist.py NETLIST.v TOP OUT.v
"""
import re
import sys

from merge_netlists import modules

INSTANCE = re.compile(r"^\s+([A-Za-z_][A-Za-z0-9_$]*)\s+\S+\s*\($")


def main():
    netlist, top, output = sys.argv[1:4]
    with open(netlist) as handle:
        blocks = {block["name"]: block for block in modules(handle.read())}
    if top not in blocks:
        sys.exit("extract_netlist: no module %s in %s" % (top, netlist))

    # Walk down from the top, keeping the order of the source file
    wanted = set()
    pending = [top]
    while pending:
        name = pending.pop()
        if name in wanted:
            continue
        wanted.add(name)
        for line in blocks[name]["lines"]:
            match = INSTANCE.match(line)
            if match and match.group(1) in blocks:
                pending.append(match.group(1))

    with open(output, "w") as handle:
        for name, block in blocks.items():
            if name in wanted:
                handle.write("\n".join(block["lines"]) + "\n\n")

    # Cells of the elaborated tree, a module counted once per copy
    totals = {}

    def cells(name):
        if name not in totals:
            count = 0
            for line in blocks[name]["lines"]:
                match = INSTANCE.match(line)
                if match:
                    count += cells(match.group(1)) if match.group(1) in blocks else 1
            totals[name] = count
        return totals[name]

    print("extract_netlist: %s, %d modules, %d cells" % (top, len(wanted), cells(top)))


if __name__ == "__main__":
    main()
