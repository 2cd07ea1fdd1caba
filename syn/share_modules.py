#!/usr/bin/env python3
"""Merge identical modules of an RTLIL file into one module per parameter set.

usage: share_modules.py IN.il OUT.il
"""
import hashlib
import re
import sys

GENERATED = re.compile(r"\$[^\s]*\d[^\s]*")


def split_modules(lines):
    head, modules, pending, current = [], {}, [], None
    order = []
    for line in lines:
        if current is None:
            if line.startswith("module "):
                name = line.split()[1]
                current = {"attrs": pending, "body": [], "name": name}
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            else:
                head.append(line)
        else:
            if line == "end":
                modules[current["name"]] = current
                order.append(current["name"])
                current = None
            else:
                current["body"].append(line)
    return head, modules, order


def child_types(body):
    types = []
    for line in body:
        parts = line.split()
        if len(parts) >= 3 and parts[0] == "cell" and parts[1].startswith("\\"):
            types.append(parts[1])
    return types


def signature(module, canonical):
    numbers = {}

    def number(match):
        token = match.group(0)
        if token not in numbers:
            numbers[token] = "$%d" % len(numbers)
        return numbers[token]

    text = []
    for line in module["body"]:
        stripped = line.strip()
        if stripped.startswith("attribute \\src"):
            continue
        if stripped.startswith("cell "):
            indent = line[: len(line) - len(line.lstrip())]
            _, kind, name = stripped.split(" ", 2)
            kind = canonical.get(kind, kind)
            text.append("%scell %s %s" % (indent, kind, GENERATED.sub(number, name)))
        else:
            text.append(GENERATED.sub(number, line))
    return hashlib.sha1("\n".join(text).encode()).hexdigest()


def base_name(name):
    return name.split("$", 1)[0]


def main():
    with open(sys.argv[1]) as handle:
        lines = handle.read().split("\n")
    head, modules, order = split_modules(lines)
    library = ("attribute \\blackbox", "attribute \\whitebox", "attribute \\liberty_cell")
    design = {name for name, module in modules.items()
              if not any(a.startswith(library) for a in module["attrs"])}

    # read_slang --keep-hierarchy writes one module per instance. Two modules
    # merge when their text matches without source attributes, with generated
    # names numbered in order and children merged, so leaves go first.
    canonical, by_signature, variants = {}, {}, {}
    remaining = [name for name in order if name in design]
    while remaining:
        waiting = []
        for name in remaining:
            children = [t for t in child_types(modules[name]["body"]) if t in design]
            if any(t not in canonical for t in children):
                waiting.append(name)
                continue
            key = (base_name(name), signature(modules[name], canonical))
            if key not in by_signature:
                count = variants.get(key[0], 0) + 1
                variants[key[0]] = count
                by_signature[key] = (name, count)
            canonical[name] = by_signature[key][0]
        if len(waiting) == len(remaining):
            sys.exit("share_modules: hierarchy loop among %s" % waiting[:3])
        remaining = waiting

    # One name per variant: the module name, with a number from the second on
    final = {}
    for (base, _), (name, count) in by_signature.items():
        final[name] = base if count == 1 else "%s_p%d" % (base, count)

    out = [line for line in head if line.strip()]
    for name in order:
        module = modules[name]
        if name in design and canonical[name] != name:
            continue
        out.extend(module["attrs"])
        out.append("module %s" % final.get(name, name))
        for line in module["body"]:
            stripped = line.strip()
            if stripped.startswith("cell "):
                _, kind, rest = stripped.split(" ", 2)
                if kind in canonical:
                    indent = line[: len(line) - len(line.lstrip())]
                    line = "%scell %s %s" % (indent, final[canonical[kind]], rest)
            out.append(line)
        out.append("end")
    with open(sys.argv[2], "w") as handle:
        handle.write("\n".join(out) + "\n")

    kept = len(by_signature)
    print("share_modules: %d modules, %d after merging" % (len(design), kept))
    for base in sorted(variants):
        if variants[base] > 1:
            print("  %s: %d parameter sets" % (base.lstrip("\\"), variants[base]))


if __name__ == "__main__":
    main()
