#!/usr/bin/env python3
"""Copy a regionizer netlist with one fault at the muon store input.

usage: plant_store_fault.py NETLIST OUT_DIR pt_swap|valid_tie
"""
import re
import sys
from pathlib import Path

MUON_DATA_W = 2 * 58
MODULE = re.compile(r"^module\s+([A-Za-z_][A-Za-z0-9_$]*)")
INSTANCE = re.compile(r"^(\s+)([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
STORE_DATA = re.compile(r"^\s*input\s+\[%d:0\]\s+s_data\s*;" % (MUON_DATA_W - 1))

# pt_swap swaps bits 1:0 of the first object, which are the two lowest pT
# bits of the first muon. valid_tie drives the second valid bit from the first.
FAULTS = {
    "pt_swap": ("s_data", MUON_DATA_W,
                "{{{0}[{1}:2], {0}[0], {0}[1]}}".format("planted_s_data", MUON_DATA_W - 1)),
    "valid_tie": ("s_valid", 2, "{planted_s_valid[0], planted_s_valid[0]}"),
}


def modules(lines):
    found, name, start = [], None, 0
    for number, line in enumerate(lines):
        match = MODULE.match(line)
        if match:
            name, start = match.group(1), number
        elif line.startswith("endmodule") and name is not None:
            found.append((name, start, number))
            name = None
    return found


def connection_end(text, start):
    """Index just past the parenthesis that closes the one at text[start]."""
    depth, index = 0, start
    while index < len(text):
        char = text[index]
        if char == "\\":
            while index < len(text) and not text[index].isspace():
                index += 1
            continue
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0:
                return index + 1
        index += 1
    sys.exit("plant_store_fault: unbalanced connection")


def main():
    if len(sys.argv) != 4 or sys.argv[3] not in FAULTS:
        sys.exit(__doc__)
    netlist, out_dir, fault = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3]
    port, width, replacement = FAULTS[fault]
    lines = netlist.read_text().split("\n")
    blocks = modules(lines)

    # The muon store is the only store variant with two inputs a cycle
    stores = [name for name, start, end in blocks
              if re.match(r"(gate_)?brm_trunc_store", name)
              and any(STORE_DATA.match(line) for line in lines[start:end])]
    if len(stores) != 1:
        sys.exit("plant_store_fault: %d muon store modules, expected one" % len(stores))

    # Its one instance, in the muon region output
    sites = []
    for name, start, end in blocks:
        for number in range(start, end):
            match = INSTANCE.match(lines[number])
            if match and match.group(2) == stores[0]:
                sites.append((number, end))
    if len(sites) != 1:
        sys.exit("plant_store_fault: %s is placed %d times, expected once" % (stores[0], len(sites)))
    first, end = sites[0]
    place = first + 1

    # The connection goes through a new wire, and the port takes the faulty copy
    text = "\n".join(lines[first:end])
    match = re.search(r"\.%s\s*\(" % port, text)
    if not match:
        sys.exit("plant_store_fault: no .%s connection" % port)
    close = connection_end(text, match.end() - 1)
    source = text[match.end():close - 1].strip()
    text = text[:match.end()] + replacement + text[close - 1:]
    indent = INSTANCE.match(lines[first]).group(1)
    wire = ["%swire [%d:0] planted_%s;" % (indent, width - 1, port),
            "%sassign planted_%s = %s;" % (indent, port, source)]
    lines[first:end] = text.split("\n")
    while first > 0 and lines[first - 1].strip().startswith("(*"):
        first -= 1
    lines[first:first] = wire

    out_dir.mkdir(parents=True, exist_ok=True)
    out = out_dir / netlist.name
    if out.resolve() == netlist.resolve():
        sys.exit("plant_store_fault: the copy would replace its netlist")
    out.write_text("\n".join(lines))
    print("%s: %s of %s, placed at line %d, written to %s" % (fault, port, stores[0], place, out))


if __name__ == "__main__":
    main()
