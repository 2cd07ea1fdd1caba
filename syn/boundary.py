#!/usr/bin/env python3
"""Ports of one unit that have logic on both sides of the unit boundary.

usage: boundary.py NETLIST.v TOP INSTANCE LIBERTY... [--skip PORT]...
"""
import argparse
import collections

from fanout import fail, link, read_liberty, read_netlist


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("instance")
    parser.add_argument("liberty", nargs="+")
    parser.add_argument("--skip", action="append", default=[])
    args = parser.parse_args()

    directions, flops, buffers = read_liberty(args.liberty)
    modules = read_netlist(args.netlist, directions, flops, buffers)
    link(modules, args.top)
    top = modules[args.top]
    numbers = [number for number, (_, name, _) in enumerate(top.instances) if name == args.instance]
    if len(numbers) != 1:
        fail("%s has no instance %s" % (args.top, args.instance))
    number = numbers[0]
    unit = modules[top.instances[number][0]]

    # Flop and logic pins on a net, below a module
    flop_pins = {}
    for module in modules.values():
        if hasattr(module, "leaf_pins"):
            flop_pins[module.name] = collections.Counter(module.root(bit) for bit in module.flop_inputs)
    memo = {}

    def sinks(module, root):
        key = ("in", module.name, root)
        if key not in memo:
            flop = flop_pins[module.name].get(root, 0)
            kinds = set()
            if flop:
                kinds.add("flop")
            if module.leaf_pins.get(root, 0) > flop:
                kinds.add("logic")
            for _, child, inner in module.children.get(root, ()):
                kinds |= sinks(modules[child], inner)
            memo[key] = kinds
        return memo[key]

    # Flop and logic drivers of a net, below a module
    drivers_of = {}
    for module in modules.values():
        if hasattr(module, "leaf_pins"):
            found = collections.defaultdict(set)
            for bit, kind in module.outputs:
                if kind in flops:
                    found[module.root(bit)].add("flop")
                elif any(direction == "input" for direction in directions[kind].values()):
                    found[module.root(bit)].add("logic")
            drivers_of[module.name] = found

    def drivers(module, root):
        key = ("out", module.name, root)
        if key not in memo:
            kinds = set(drivers_of[module.name].get(root, ()))
            for _, child, inner in module.children.get(root, ()):
                kinds |= drivers(modules[child], inner)
            memo[key] = kinds
        return memo[key]

    # Each port bit against every unit on the other side
    ports = collections.defaultdict(lambda: collections.defaultdict(collections.Counter))
    both = []
    for (port, index), outer in sorted(top.links[number].items(), key=lambda item: (item[0][0], item[0][1] or 0)):
        if port in args.skip:
            continue
        output = unit.ports[port] == "output"
        inner = unit.root(unit.bit(port, index))
        side = drivers(unit, inner) if output else sinks(unit, inner)
        if not side:
            continue
        registered = side == {"flop"}
        others = []
        if outer in top.port_roots:
            others.append((args.top + " port", set()))
        if output:
            flop = flop_pins[top.name].get(outer, 0)
            here = ({"flop"} if flop else set()) | ({"logic"} if top.leaf_pins.get(outer, 0) > flop else set())
        else:
            here = set(drivers_of[top.name].get(outer, ()))
        if here:
            others.append((args.top, here))
        for other, child, other_inner in top.children.get(outer, ()):
            if other == number:
                continue
            kinds = sinks(modules[child], other_inner) if output else drivers(modules[child], other_inner)
            if kinds:
                others.append((top.instances[other][1], kinds))
        for name, kinds in others:
            outside = "flop" if kinds == {"flop"} else "port" if not kinds else "logic"
            ports[port][name][("flop" if registered else "logic", outside)] += 1
            if not registered and outside == "logic":
                both.append((port, index, name))

    print("BOUNDARY %s/%s: port, direction, unit on the other side, bits by (inside, outside)" % (args.top, args.instance))
    for port in sorted(ports):
        for name in sorted(ports[port]):
            counts = ", ".join("%s/%s %d" % (inside, outside, count)
                               for (inside, outside), count in sorted(ports[port][name].items()))
            print("PORT %s %s %s: %s" % (port, unit.ports[port], name, counts))
    grouped = collections.defaultdict(list)
    for port, index, name in both:
        grouped[(port, name)].append(index)
    for (port, name), indices in sorted(grouped.items()):
        bits = ",".join("" if index is None else str(index) for index in sorted(indices, key=lambda index: index or 0))
        print("BOTH %s %s: %d bits with logic on both sides (%s)" % (port, name, len(indices), bits))
    print("RESULT %d port bits with logic on both sides" % len(both))


if __name__ == "__main__":
    main()
