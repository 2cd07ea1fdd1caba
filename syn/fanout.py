#!/usr/bin/env python3
"""Largest fanouts of flop-driven nets in a hierarchical netlist.

usage: fanout.py NETLIST.v TOP COUNT LIBERTY... [--port NAME]...
"""
import argparse
import collections
import gzip
import re
import sys

SELECT = r"(?:\s*\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\])?"
ITEM = re.compile(r"\s*(?:(\\\S+)" + SELECT + r"|([A-Za-z_][\w$]*)" + SELECT
                  + r"|(\d+)'[sS]?[bhdoBHDO][0-9a-fA-FxXzZ_?]+|([{},]))")
DECLARE = re.compile(r"^(input|output|inout|wire)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[\w$]+)\s*;$")
ASSIGN = re.compile(r"^assign\s+(.*?)\s*=\s*(.*);$")
CELL = re.compile(r"^(\\\S+|[\w$]+)\s+(\\\S+|[\w$]+)\s*\($")
PIN = re.compile(r"^\.(\w+)\((.*)\),?$")


def fail(message):
    sys.exit("fanout: " + message)


def read_liberty(paths):
    """Pin directions of every cell, the cells that hold a flop, and buffers."""
    directions, flops, buffers = {}, set(), {}
    cell = pin = None
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            for line in handle:
                match = re.match(r"\s*(cell|pin|bus|ff)\s*\(\s*\"?([^\s\")]*)", line)
                if match:
                    kind, name = match.groups()
                    if kind == "cell":
                        cell = name
                        directions.setdefault(cell, {})
                    elif kind == "ff":
                        flops.add(cell)
                    else:
                        pin = name
                    continue
                match = re.match(r"\s*(direction|function)\s*:\s*\"?\s*(\w+)\s*\"?\s*;", line)
                if match and cell and pin:
                    if match.group(1) == "direction":
                        directions[cell].setdefault(pin, match.group(2))
                    else:
                        buffers.setdefault(cell, []).append((match.group(2), pin))
    if not directions:
        fail("no cells in the liberty files")
    # A buffer has one output whose function is its one input
    buffers = {cell: found[0] for cell, found in buffers.items()
               if len(found) == 1 and len(directions[cell]) == 2 and found[0][0] in directions[cell]}
    return directions, flops, buffers


class Module:
    def __init__(self, name):
        self.name = name
        self.bits = {}
        self.names = []
        self.widths = {}
        self.ports = {}
        self.parent = []
        self.leaf = []
        self.flops = []
        self.outputs = []
        self.flop_inputs = []
        self.instances = []
        self.assigns = []

    def bit(self, name, index):
        key = (name, index)
        if key not in self.bits:
            self.bits[key] = len(self.names)
            self.names.append(name.lstrip("\\") + ("" if index is None else "[%d]" % index))
            self.parent.append(len(self.parent))
        return self.bits[key]

    def expression(self, text):
        """Bits of a connection, most significant first, None for a constant."""
        bits, position = [], 0
        while position < len(text.rstrip()):
            match = ITEM.match(text, position)
            if not match:
                fail("%s: cannot read '%s'" % (self.name, text))
            position = match.end()
            escaped, e_high, e_low, plain, p_high, p_low, width, _ = match.groups()
            name = escaped or plain
            high, low = (e_high, e_low) if escaped else (p_high, p_low)
            if width:
                bits += [None] * int(width)
            elif name:
                if name not in self.widths:
                    fail("%s: undeclared net %s" % (self.name, name))
                declared = self.widths[name]
                if high is None:
                    indices = declared
                elif low is None:
                    indices = [int(high)]
                else:
                    step = 1 if int(low) >= int(high) else -1
                    indices = list(range(int(high), int(low) + step, step))
                bits += [self.bit(name, index) for index in indices]
        return bits

    def root(self, bit):
        while self.parent[bit] != bit:
            self.parent[bit] = self.parent[self.parent[bit]]
            bit = self.parent[bit]
        return bit


def read_netlist(path, directions, flops, buffers):
    modules = {}
    module = cell = None
    header = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = re.sub(r"\(\*.*?\*\)", "", line).strip()
            if not line:
                continue
            if module is None:
                match = re.match(r"^module\s+(\S+?)\s*\(", line)
                if match:
                    module = modules[match.group(1)] = Module(match.group(1))
                    header = not line.endswith(");")
                continue
            if header:
                header = not line.endswith(");")
                continue
            if cell is not None:
                if line == ");":
                    module_cell, cell = cell, None
                    kind, name, pins = module_cell
                    if kind in buffers:
                        connected = dict(pins)
                        source, target = buffers[kind]
                        if source not in connected or target not in connected:
                            fail("line %d: buffer %s is not connected" % (number, name))
                        module.assigns.append((connected[target], connected[source]))
                    elif kind in directions:
                        for pin, bits in pins:
                            direction = directions[kind].get(pin)
                            if direction is None:
                                fail("line %d: cell %s has no pin %s" % (number, kind, pin))
                            if direction == "input":
                                module.leaf += [bit for bit in bits if bit is not None]
                                if kind in flops:
                                    module.flop_inputs += [bit for bit in bits if bit is not None]
                            else:
                                module.outputs += [(bit, kind) for bit in bits if bit is not None]
                                if kind in flops:
                                    module.flops += [(name, bit) for bit in bits if bit is not None]
                    else:
                        module.instances.append(module_cell)
                    continue
                match = PIN.match(line)
                if not match:
                    fail("line %d: cannot read '%s'" % (number, line))
                cell[2].append((match.group(1), module.expression(match.group(2))))
                continue
            if line.startswith("endmodule"):
                module = None
                continue
            match = DECLARE.match(line)
            if match:
                kind, high, low, name = match.groups()
                if high is None:
                    module.widths[name] = [None]
                else:
                    step = 1 if int(low) >= int(high) else -1
                    module.widths[name] = list(range(int(high), int(low) + step, step))
                if kind != "wire":
                    module.ports[name] = kind
                continue
            match = ASSIGN.match(line)
            if match:
                module.assigns.append((module.expression(match.group(1)), module.expression(match.group(2))))
                continue
            match = CELL.match(line)
            if match:
                cell = (match.group(1), match.group(2).lstrip("\\"), [])
                continue
            fail("line %d: cannot read '%s'" % (number, line))
    if module is not None or cell is not None:
        fail("netlist ends inside module %s" % module.name)
    return modules


def link(modules, top):
    """Join each module's nets through buffers, assigns and child feedthroughs."""
    if top not in modules:
        fail("no module %s" % top)

    # Children before parents
    order, state = [], {}

    def visit(module):
        state[module.name] = "open"
        for kind, name, _ in module.instances:
            if kind not in modules:
                fail("%s: %s is neither a module nor a liberty cell" % (module.name, kind))
            if state.get(kind) == "open":
                fail("%s instantiates itself" % kind)
            if kind not in state:
                visit(modules[kind])
        state[module.name] = "done"
        order.append(module)

    sys.setrecursionlimit(10000)
    visit(modules[top])

    for module in order:
        # Nets joined by assigns, buffers and the feedthroughs of children
        joined = list(module.assigns)
        for kind, name, pins in module.instances:
            child = modules[kind]
            by_root = collections.defaultdict(list)
            for port, bits in pins:
                if port not in child.ports:
                    fail("%s/%s: %s has no port %s" % (module.name, name, kind, port))
                indices = child.widths[port]
                if len(bits) != len(indices):
                    fail("%s/%s: port %s takes %d bits, gets %d" % (module.name, name, port, len(indices), len(bits)))
                for index, bit in zip(indices, bits):
                    if bit is not None:
                        by_root[child.root(child.bit(port, index))].append(bit)
            joined += [(bits[:1] * (len(bits) - 1), bits[1:]) for bits in by_root.values()]
        for left, right in joined:
            if len(left) != len(right):
                fail("%s: assign of %d bits from %d" % (module.name, len(left), len(right)))
            for a, b in zip(left, right):
                if a is not None and b is not None:
                    module.parent[module.root(a)] = module.root(b)

        # Leaf pins, port bits and child connections by root
        module.leaf_pins = collections.Counter(module.root(bit) for bit in module.leaf)
        module.port_roots = collections.defaultdict(list)
        for name in module.ports:
            for index in module.widths[name]:
                module.port_roots[module.root(module.bit(name, index))].append((name, index))
        module.children = collections.defaultdict(set)
        module.links = []
        for number, (kind, name, pins) in enumerate(module.instances):
            child = modules[kind]
            outer = {}
            for port, bits in pins:
                for index, bit in zip(child.widths[port], bits):
                    if bit is not None:
                        module.children[module.root(bit)].add((number, child.name, child.root(child.bit(port, index))))
                        outer[(port, index)] = module.root(bit)
            module.links.append(outer)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("count", type=int)
    parser.add_argument("liberty", nargs="+")
    parser.add_argument("--port", action="append", default=[])
    args = parser.parse_args()

    directions, flops, buffers = read_liberty(args.liberty)
    modules = read_netlist(args.netlist, directions, flops, buffers)
    link(modules, args.top)

    # Pins reached from a net, downwards only
    below = {}

    def down(module, root):
        key = (module.name, root)
        if key not in below:
            below[key] = module.leaf_pins.get(root, 0) + sum(
                down(modules[child], inner) for _, child, inner in module.children.get(root, ()))
        return below[key]

    # Every copy of every module, as (parent copy, instance number, module)
    copies = collections.defaultdict(list)
    pending = [(None, None, modules[args.top])]
    while pending:
        node = pending.pop()
        copies[node[2].name].append(node)
        for number, (kind, _, _) in enumerate(node[2].instances):
            pending.append((node, number, modules[kind]))

    def path(node):
        names = []
        while node[0] is not None:
            names.append(node[0][2].instances[node[1]][1])
            node = node[0]
        return "/".join(reversed(names))

    # Pins reached above a copy, leaving it through its ports
    above = {}

    def up(node, root):
        key = (id(node), root)
        if key in above:
            return above[key]
        total = 0
        parent, number, module = node
        if parent is not None:
            outer = {parent[2].links[number][port] for port in module.port_roots.get(root, ())
                     if port in parent[2].links[number]}
            for net in outer:
                host = parent[2]
                total += host.leaf_pins.get(net, 0)
                total += sum(down(modules[child], inner) for other, child, inner in host.children.get(net, ())
                             if (other, inner) != (number, root))
                if net in host.port_roots:
                    total += up(parent, net)
        above[key] = total
        return total

    # A flop whose net leaves its module also counts the pins of its parents
    # and their other children. Copies with the same fanout share one row.
    found = collections.Counter()
    first = {}
    for module in modules.values():
        if not copies[module.name]:
            continue
        for flop, bit in module.flops:
            root = module.root(bit)
            local = down(module, root)
            nodes = copies[module.name] if root in module.port_roots else [copies[module.name][0]]
            for node in nodes:
                pins = local + up(node, root)
                key = (pins, module.name, flop, bit)
                found[key] += 1 if len(nodes) > 1 else len(copies[module.name])
                first.setdefault(key, path(node))

    print("FANOUT %s: %d largest flop-driven nets" % (args.top, args.count))
    print("%7s %7s  %-60s %s" % ("pins", "copies", "driving flop", "net"))
    for key in sorted(found, key=lambda key: (-key[0], key[1:]))[:args.count]:
        pins, name, flop, bit = key
        module = modules[name]
        where = first[key] + "/" if first[key] else ""

        # Name the net by a wire of the design where synthesis left one
        root = module.root(bit)
        aliases = [net for net, other in zip(module.names, range(len(module.names))) if module.root(other) == root]
        net = min(aliases, key=lambda net: (net.startswith("_"), net))
        print("%7d %7d  %-60s %s" % (pins, found[key], where + flop, where + net))
    top = modules[args.top]
    for port in args.port:
        if port not in top.ports:
            fail("%s has no port %s" % (args.top, port))
        pins = sum(down(top, top.root(top.bit(port, index))) for index in top.widths[port])
        print("PORT %s %s: %d pins" % (args.top, port, pins))


if __name__ == "__main__":
    main()
