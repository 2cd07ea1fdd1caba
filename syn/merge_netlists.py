#!/usr/bin/env python3
"""Join the netlists of the full-size synthesis parts into one file.

usage: merge_netlists.py OUT.v PART.v...
"""
import re
import sys

HEADER = re.compile(r"^module\s+(\S+?)\s*\(", re.M)


def modules(text):
    blocks = []
    pending = []
    current = None
    for line in text.split("\n"):
        if current is None:
            match = HEADER.match(line)
            if match:
                current = {"name": match.group(1), "lines": pending + [line]}
                pending = []
            elif line.startswith("(*"):
                pending.append(line)
            else:
                pending = []
        else:
            current["lines"].append(line)
            if line.startswith("endmodule"):
                blocks.append(current)
                current = None
    return blocks


def drop_parameters(text):
    """Drop the parameter list of a black-box instance.

    A part that holds another part as a black box instantiates it with the
    parameters that slang saw, while the synthesized module has none left.
    """
    return re.sub(r"^(\s+\S+) #\(\n(?:\s+\..*\n)*?\s+\) (\S+\s*\()$", r"\1 \2", text, flags=re.M)


def body(block):
    return "\n".join(line for line in block["lines"] if not line.startswith("(*"))


def main():
    output, parts = sys.argv[1], sys.argv[2:]
    kept = {}
    order = []
    renamed = []

    # A small module used in two parts (brm_counter in the CSR block and in the
    # instance registers) comes out of both. We drop an identical copy and
    # rename one that differs within its own part.
    for index, path in enumerate(parts):
        with open(path) as handle:
            blocks = modules(drop_parameters(handle.read()))
        rename = {}
        for block in blocks:
            name = block["name"]
            if name in kept and body(kept[name]) != body(block):
                rename[name] = "%s_n%d" % (name, index)
        for block in blocks:
            lines = block["lines"]
            for old, new in rename.items():
                pattern = re.compile(r"^(\s*)%s(\s)" % re.escape(old))
                lines = [pattern.sub(lambda m: m.group(1) + new + m.group(2), line)
                         if not line.startswith("module") else line for line in lines]
            name = rename.get(block["name"], block["name"])
            if block["name"] in rename:
                lines = [re.sub(r"^module\s+%s\b" % re.escape(block["name"]), "module " + name, line)
                         for line in lines]
                renamed.append("%s -> %s" % (block["name"], name))
            block = {"name": name, "lines": lines}
            if name in kept:
                continue
            kept[name] = block
            order.append(name)
    with open(output, "w") as handle:
        for name in order:
            handle.write("\n".join(kept[name]["lines"]) + "\n\n")
    print("merge_netlists: %d modules from %d parts" % (len(order), len(parts)))
    for line in renamed:
        print("  renamed %s" % line)


if __name__ == "__main__":
    main()
