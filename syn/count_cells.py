#!/usr/bin/env python3
"""Cell count of a hierarchical netlist, every copy of a module counted.

usage: count_cells.py NETLIST.v TOP
"""
import collections
import re
import sys

HEADER = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^\s+(\S+)\s+(\S+)\s*\($")


def main():
    path, top = sys.argv[1], sys.argv[2]
    children = collections.defaultdict(collections.Counter)
    cells = collections.Counter()
    flops = collections.Counter()
    module = None
    with open(path) as handle:
        for line in handle:
            if module is None:
                match = HEADER.match(line)
                if match:
                    module = match.group(1)
                    children[module]
                continue
            if line.startswith("endmodule"):
                module = None
                continue
            match = INSTANCE.match(line)
            if match:
                children[module][match.group(1)] += 1

    defined = set(children)
    for name, used in children.items():
        for kind, count in list(used.items()):
            if kind not in defined:
                cells[name] += count
                if kind.startswith(("DFF", "SDF", "DHL", "DLL")):
                    flops[name] += count
                del used[kind]

    total, total_flops, memo = {}, {}, {}

    def tally(name):
        if name in memo:
            return memo[name]
        count, flop = cells[name], flops[name]
        for child, copies in children[name].items():
            child_count, child_flops = tally(child)
            count += copies * child_count
            flop += copies * child_flops
        memo[name] = (count, flop)
        return memo[name]

    order = [top]
    seen = {top}
    index = 0
    while index < len(order):
        name = order[index]
        index += 1
        for child in children[name]:
            if child not in seen:
                seen.add(child)
                order.append(child)
    # Copies in dependency order: a module's count is final once every parent is done
    remaining = {name: sum(1 for parent in order if name in children[parent]) for name in order}
    ready = [top]
    copies = collections.Counter({top: 1})
    while ready:
        name = ready.pop()
        for child, count in children[name].items():
            copies[child] += copies[name] * count
            remaining[child] -= 1
            if remaining[child] == 0:
                ready.append(child)

    for name in order:
        total[name], total_flops[name] = tally(name)

    # Own cells are the standard cells and macros placed directly in a module
    print("%-40s %10s %9s %12s %7s %14s" % ("module", "own cells", "own flops", "with below", "copies", "chip share"))
    for name in sorted(order):
        print("%-40s %10d %9d %12d %7d %14d" % (name, cells[name], flops[name], total[name],
                                             copies[name], copies[name] * cells[name]))
    print("TOTAL %s cells %d flops %d" % (top, total[top], total_flops[top]))


if __name__ == "__main__":
    main()
