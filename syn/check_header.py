#!/usr/bin/env python3
"""Check the software register header against the interface document and the RTL.

usage: check_header.py HEADER BUILD_DIR
"""
import ast
import itertools
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
DOC = ROOT / "doc/interface.rst"
GUARD = "BRM_REGS_H"
FIXED_LINES = {f"#ifndef {GUARD}", f"#define {GUARD}", "#include <stdint.h>", f"#endif /* {GUARD} */"}

# Every macro the header may define. Each is checked below, and one that is
# never compared fails as well.
OBJECT_MACROS = """
    BRM_ID BRM_COMMIT BRM_SOFT_RESET BRM_CNT_CLEAR BRM_IRQ_STATUS BRM_IRQ_MASK BRM_TM_ERRORS
    BRM_SUBSTITUTED BRM_ORDER_ERRORS BRM_DISCARDED BRM_ID_VALUE BRM_COMMIT_GO BRM_CNT_CLEAR_CHIP
    BRM_IRQ_TM_ERROR BRM_IRQ_ORDER_ERROR BRM_IRQ_SUBST BRM_IRQ_COMMIT_DONE BRM_IRQ_ALL
    BRM_LINK_CONE BRM_MUON_CONE BRM_EP_WINDOW BRM_N_RES_THR BRM_CONE_MASK BRM_EP_MIN_SHIFT
    BRM_EP_MIN_MASK BRM_EP_MAX_SHIFT BRM_EP_MAX_MASK BRM_RES_THR_MASK BRM_LINK_CONE_DEFAULT
    BRM_MUON_CONE_DEFAULT BRM_EP_WINDOW_DEFAULT BRM_N_DZ_CUT BRM_PU_R0 BRM_PU_RMIN BRM_N_BANDS
    BRM_N_PU_WEIGHT BRM_DZ_CUT_MASK BRM_PU_DIST_MASK BRM_PU_ALPHA0_MASK BRM_PU_WEIGHT_MASK
    BRM_PU_WEIGHT_ONE BRM_PU_R0_DEFAULT BRM_PU_RMIN_DEFAULT BRM_PU_ALPHA0_DEFAULT BRM_N_INST
    BRM_STATUS_EPOCH BRM_STATUS_PENDING BRM_LINK_ERR_CRC BRM_LINK_ERR_FRAMING BRM_LINK_ERR_ID
    BRM_TYPE_TRACK BRM_TYPE_CLUSTER BRM_TYPE_MUON BRM_SPY_CAPTURE BRM_SPY_CLEAR BRM_SPY_STOP
    BRM_SPY_STATE_MASK BRM_SPY_STATE_IDLE BRM_SPY_STATE_CAP_ARMED BRM_SPY_STATE_CAPTURING
    BRM_SPY_STATE_CAP_FILL BRM_SPY_STATE_PLAY_PREP BRM_SPY_STATE_PLAY_ARMED BRM_SPY_STATE_PLAYING
    BRM_SPY_STATE_CLEARING BRM_SPY_DONE BRM_SPY_ROWS BRM_SPY_WINDOW_ROWS BRM_SPY_ROW_WORDS
    BRM_SPY_WORD_TVALID BRM_SPY_WORD_TLAST BRM_JET_SEED BRM_JET_CONE BRM_JET_SEED_MASK
    BRM_JET_CONE_MASK BRM_JET_SEED_DEFAULT BRM_JET_CONE_DEFAULT BRM_TAU_SEED BRM_TAU_CONE
    BRM_TAU_STRIP BRM_TAU_ISO_REL BRM_TAU_SEED_MASK BRM_TAU_SIGNAL_SHIFT BRM_TAU_SIGNAL_MASK
    BRM_TAU_ISO_SHIFT BRM_TAU_ISO_MASK BRM_TAU_STRIP_ETA_SHIFT BRM_TAU_STRIP_ETA_MASK
    BRM_TAU_STRIP_PHI_SHIFT BRM_TAU_STRIP_PHI_MASK BRM_TAU_ISO_REL_MASK BRM_TAU_ISO_REL_ONE
    BRM_TAU_SEED_DEFAULT BRM_TAU_CONE_DEFAULT BRM_TAU_STRIP_DEFAULT BRM_TAU_ISO_REL_DEFAULT
""".split()

INSTANCE_REGISTERS = ["EVENTS", "FLAGGED", "OVERRUNS", "STATUS", "SPY_CTRL", "SPY_STATUS",
                      "SPY_RECORDED_ID", "SPY_PLAY_LEFT", "SPY_DISCARDED", "SPY_ADDR", "SPY_DATA"]
CHIP_REGISTERS = ["ID", "COMMIT", "SOFT_RESET", "CNT_CLEAR", "IRQ_STATUS", "IRQ_MASK", "TM_ERRORS",
                  "SUBSTITUTED", "ORDER_ERRORS", "DISCARDED"]
LANE_REGISTERS = ["JET_OVERFLOW", "TAU_OVERFLOW"]
CONFIG_REGISTERS = ["LINK_CONE", "MUON_CONE", "EP_WINDOW", "DZ_CUT", "PU_R0", "PU_RMIN",
                    "PU_ALPHA0", "RES_THR", "PU_WEIGHT", "JET_SEED", "JET_CONE", "TAU_SEED",
                    "TAU_CONE", "TAU_STRIP", "TAU_ISO_REL"]

# Header names of the bits that the document describes in words
IRQ_BITS = {"BRM_IRQ_TM_ERROR": "time-multiplex error", "BRM_IRQ_ORDER_ERROR": "order error",
            "BRM_IRQ_SUBST": "substituted event", "BRM_IRQ_COMMIT_DONE": "commit done"}
STATUS_BITS = {"BRM_STATUS_EPOCH": "active configuration epoch parity",
               "BRM_STATUS_PENDING": "commit pending"}
LINK_ERRORS = {"BRM_LINK_ERR_CRC": "CRC", "BRM_LINK_ERR_FRAMING": "framing", "BRM_LINK_ERR_ID": "id"}
TYPES = {"BRM_TYPE_TRACK": "track", "BRM_TYPE_CLUSTER": "cluster", "BRM_TYPE_MUON": "muon"}
SPY_STATES = {"IDLE": "idle", "CAP_ARMED": "capture armed", "CAPTURING": "capturing",
              "CAP_FILL": "capture finishing", "PLAY_PREP": "playback being armed",
              "PLAY_ARMED": "playback armed", "PLAYING": "playing", "CLEARING": "clearing"}
SPY_COMMANDS = {"BRM_SPY_CAPTURE": "CAPTURE", "BRM_SPY_CLEAR": "CLEAR", "BRM_SPY_STOP": "STOP"}

# Config registers and the header masks and defaults that go with them
CONFIG_MASKS = {"LINK_CONE": "BRM_CONE_MASK", "MUON_CONE": "BRM_CONE_MASK",
                "DZ_CUT": "BRM_DZ_CUT_MASK", "PU_R0": "BRM_PU_DIST_MASK",
                "PU_RMIN": "BRM_PU_DIST_MASK", "PU_ALPHA0": "BRM_PU_ALPHA0_MASK",
                "RES_THR": "BRM_RES_THR_MASK", "PU_WEIGHT": "BRM_PU_WEIGHT_MASK",
                "JET_SEED": "BRM_JET_SEED_MASK", "JET_CONE": "BRM_JET_CONE_MASK",
                "TAU_SEED": "BRM_TAU_SEED_MASK", "TAU_ISO_REL": "BRM_TAU_ISO_REL_MASK"}
CONFIG_DEFAULTS = {"LINK_CONE": "BRM_LINK_CONE_DEFAULT", "MUON_CONE": "BRM_MUON_CONE_DEFAULT",
                   "EP_WINDOW": "BRM_EP_WINDOW_DEFAULT", "DZ_CUT": "BRM_DZ_CUT_DEFAULT",
                   "PU_R0": "BRM_PU_R0_DEFAULT", "PU_RMIN": "BRM_PU_RMIN_DEFAULT",
                   "PU_ALPHA0": "BRM_PU_ALPHA0_DEFAULT", "RES_THR": "BRM_RES_THR_DEFAULT",
                   "JET_SEED": "BRM_JET_SEED_DEFAULT", "JET_CONE": "BRM_JET_CONE_DEFAULT",
                   "TAU_SEED": "BRM_TAU_SEED_DEFAULT", "TAU_CONE": "BRM_TAU_CONE_DEFAULT",
                   "TAU_STRIP": "BRM_TAU_STRIP_DEFAULT", "TAU_ISO_REL": "BRM_TAU_ISO_REL_DEFAULT"}

# Registers of two named fields, each field with its header shift and mask and
# its default in the RTL defines
SPLIT_FIELDS = {"TAU_CONE": {"TAU_SIGNAL": "BRM_TAU_SIGNAL_DEFAULT", "TAU_ISO": "BRM_TAU_ISO_DEFAULT"},
                "TAU_STRIP": {"TAU_STRIP_ETA": "BRM_TAU_STRIP_ETA_DEFAULT",
                              "TAU_STRIP_PHI": "BRM_TAU_STRIP_PHI_DEFAULT"}}

# Beat that the bench drives on every link, see dv/header/tb_header.sv
def beat_low(link):
    return 0x5000_0000 + link


def beat_high(link):
    return 0xA000_0000 + link


class Check:
    def __init__(self):
        self.failures = []
        self.checked = set()

    def fail(self, message):
        self.failures.append(message)

    def expect(self, label, ours, theirs, source):
        """Compare a header value with the document's or the RTL's."""
        self.checked.update(re.findall(r"BRM_\w+", label))
        if ours != theirs:
            self.fail(f"{label}: header {show(ours)}, {source} {show(theirs)}")

    def agree(self, label, rtl, document):
        """Compare the RTL with the document where the header has no part."""
        if rtl != document:
            self.fail(f"{label}: RTL {show(rtl)}, document {show(document)}")


def show(value):
    return f"0x{value:X}" if isinstance(value, int) else repr(value)


def mask_of(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def evaluate(expression, variables):
    """Integer value of a document expression such as 0x0110 + 4 x n."""
    text = expression.replace("``", "").replace(" x ", " * ")
    tree = ast.parse(text, mode="eval")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in variables:
            return variables[node.id]
        if isinstance(node, ast.BinOp) and isinstance(node.op, (ast.Add, ast.Mult)):
            left, right = walk(node.left), walk(node.right)
            return left + right if isinstance(node.op, ast.Add) else left * right
        raise ValueError(f"expression not understood: {expression}")

    return walk(tree)


# RTL constants
def rtl_defines():
    defines = {}
    for path in (ROOT / "rtl/brm_defs.vh", ROOT / "rtl/brm_pu_tables.vh"):
        for line in path.read_text().splitlines():
            match = re.match(r"`define\s+(\w+)\s+(\S+)", line)
            if match:
                defines[match.group(1)] = match.group(2)
    return defines


def verilog_int(text):
    match = re.fullmatch(r"(?:\d+)?'([dhb])([0-9a-fA-F_]+)|(\d+)", text)
    if not match:
        raise ValueError(f"not a Verilog number: {text}")
    if match.group(3):
        return int(match.group(3))
    return int(match.group(2).replace("_", ""), {"d": 10, "h": 16, "b": 2}[match.group(1)])


def regionizer_types():
    """Drop-report layout of the regionizer, index 3 x region + type."""
    text = (ROOT / "rtl/brm_regionizer.v").read_text()
    types = {}
    for name, key in (("TRK", "BRM_TYPE_TRACK"), ("CLU", "BRM_TYPE_CLUSTER"), ("MU", "BRM_TYPE_MUON")):
        match = re.search(rf"localparam integer TYPE_{name} = (\d+);", text)
        if not match:
            raise ValueError(f"TYPE_{name} not found in rtl/brm_regionizer.v")
        types[key] = int(match.group(1))
    if "rpt_drops[(3*r+TYPE_TRK)*DROP_W" not in text:
        raise ValueError("drop-report layout of rtl/brm_regionizer.v not recognized")
    return types


# Header
def read_header(path, check):
    """Macros of the header as name -> (parameters or None, line number)."""
    macros = {}
    lines = path.read_text().split("\n")
    number = 0
    while number < len(lines):
        start = number + 1
        text = lines[number]
        while text.endswith("\\"):
            number += 1
            text = text[:-1] + " " + lines[number]
        number += 1
        text = " ".join(text.split())
        if not text or text in FIXED_LINES:
            continue
        if text.startswith("/*") and text.endswith("*/") and text.count("*/") == 1:
            continue
        match = re.fullmatch(r"#define (BRM_\w+)(?:\(([a-z, ]+)\))? (.+)", text)
        if not match:
            check.fail(f"header line {start} not understood: {text}")
            continue
        name, parameters = match.group(1), match.group(2)
        if name in macros:
            check.fail(f"header line {start}: {name} defined twice")
        macros[name] = (parameters.replace(" ", "").split(",") if parameters else None, start)
    return macros


def macro_ranges(defines):
    inst = (0, verilog_int(defines["BRM_N_INST"]))
    bands = (0, verilog_int(defines["BRM_N_BANDS"]))
    weights = (0, verilog_int(defines["BRM_PU_WT_N"]))
    links = (0, verilog_int(defines["BRM_N_LINKS"]))
    regions = (0, verilog_int(defines["BRM_N_REGIONS"]))
    thresholds = (0, verilog_int(defines["BRM_N_RES"]))
    cuts = (0, verilog_int(defines["BRM_N_DZ"]))
    kinds = (0, 3)
    field = (0, 64)
    ranges = {name: [] for name in OBJECT_MACROS}
    ranges.update({
        "BRM_INST_BIT": [inst], "BRM_IRQ_INST_FLAGGED": [inst], "BRM_INST_BASE": [inst],
        "BRM_JET_OVERFLOW": [inst], "BRM_TAU_OVERFLOW": [inst],
        "BRM_RES_THR": [thresholds], "BRM_RES_THR_DEFAULT": [thresholds],
        "BRM_DZ_CUT": [cuts], "BRM_DZ_CUT_DEFAULT": [cuts],
        "BRM_PU_ALPHA0": [bands], "BRM_PU_WEIGHT": [bands, weights],
        "BRM_INST_LINK_ERR": [inst, links, kinds], "BRM_INST_TRUNC": [inst, regions, kinds],
        "BRM_SPY_PLAY": [(0, 256)], "BRM_SPY_ADDR": [field, field],
        "BRM_SPY_WORD_DATA_LO": [links], "BRM_SPY_WORD_DATA_HI": [links],
    })
    for register in INSTANCE_REGISTERS:
        ranges[f"BRM_INST_{register}"] = [inst]
    return ranges


def header_values(header, macros, ranges, work):
    """Every macro at every index, from the C compiler."""
    source = ["#include <stdio.h>", f'#include "{header.name}"', "int main(void) {"]
    for name, (parameters, _) in macros.items():
        count = len(parameters or [])
        if len(ranges[name]) != count or (parameters is None) != (ranges[name] == []):
            continue
        indices = [f"a{n}" for n in range(count)]
        loops = "".join(f"for (unsigned long long a{n} = {low}; a{n} < {high}; a{n}++) "
                        for n, (low, high) in enumerate(ranges[name]))
        call = f"{name}({', '.join(indices)})" if parameters is not None else name
        formats = " ".join(["%llu"] * (count + 1))
        arguments = ", ".join(indices + [f"(unsigned long long)({call})"])
        source.append(f'  {loops}printf("{name} {formats}\\n", {arguments});')
    source += ["  return 0;", "}", ""]
    work.mkdir(parents=True, exist_ok=True)
    (work / "values.c").write_text("\n".join(source))
    compiler = os.environ.get("CC", "cc")
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
                    f"-I{header.parent}", "-o", str(work / "values"), str(work / "values.c")],
                   check=True)
    output = subprocess.run([str(work / "values")], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, *numbers = line.split()
        numbers = [int(number) for number in numbers]
        if macros[name][0] is None:
            values[name] = numbers[0]
        else:
            values.setdefault(name, {})[tuple(numbers[:-1])] = numbers[-1]
    return values


# Document
def list_tables(text):
    """Every list-table as (title, rows of cells), the header row first."""
    tables = []
    lines = text.split("\n")
    index = 0
    while index < len(lines):
        match = re.match(r"\.\. list-table::\s*(.*)", lines[index])
        index += 1
        if not match:
            continue
        rows = []
        while index < len(lines) and (lines[index].startswith("   ") or not lines[index].strip()):
            cell = lines[index].strip().replace("``", "")
            index += 1
            if not cell or cell.startswith(":"):
                continue
            if cell.startswith("* - "):
                rows.append([cell[4:]])
            elif cell.startswith("- "):
                rows[-1].append(cell[2:])
            else:
                rows[-1][-1] += " " + cell
        tables.append((match.group(1).strip(), rows))
    return tables


def find_table(tables, header=None, title=None):
    found = [rows for name, rows in tables
             if (header is None or rows[0] == header) and (title is None or name == title)]
    if len(found) != 1:
        raise ValueError(f"interface document: {len(found)} tables with {header or title}")
    return found[0][1:]


def bits_in(text):
    """Bit descriptions of a fields cell: {"8": "time-multiplex error", ...}."""
    return {bit: words.strip() for bit, words in re.findall(r"Bit (\w+): ([^.]*)(?:\.|$)", text)}


def field_range(text):
    match = re.match(r"(?:\w+, )?bits? (\d+)(?::(\d+))?", text) or re.match(r"(\d+):(\d+)", text)
    if not match:
        raise ValueError(f"interface document: no bit range in '{text}'")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) is not None else high
    return high, low


def register_name(cell):
    """DZ_CUT n (n = 0 to 3) -> ("DZ_CUT", ["n"], {"n": (0, 4)})."""
    match = re.match(r"([A-Z0-9_]+)((?: \w+,?)*)", cell)
    variables = [word.strip(",") for word in match.group(2).split()]
    ranges = {name: (int(low), int(high) + 1)
              for name, low, high in re.findall(r"(\w+) = (\d+) to (\d+)", cell)}
    return match.group(1), variables, ranges


def combinations(variables, ranges):
    for values in itertools.product(*(range(*ranges[name]) for name in variables)):
        yield dict(zip(variables, values))


# Bench commands with the result each one must give
class Plan:
    def __init__(self):
        self.steps = []

    def do(self, command, *arguments):
        self.steps.append((" ".join([command] + [f"{value:x}" for value in arguments]), None))

    def read(self, address, what, data=None, mask=0xFFFF_FFFF, error=False):
        self.steps.append((f"read {address:x}", (what, data, mask, error)))

    def write(self, address, value, what, error=False):
        self.steps.append((f"write {address:x} {value:x}", (what, None, 0, error)))


def run_bench(plan, build, check):
    work = build / "header"
    binary = work / "obj/Vtb_header"
    # The bench runs 20,000 transfers, which take 14 s at -O0 and under a
    # second at -O1. Its build is one job, the slot that make gave this check.
    flags = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
    environment = {key: text for key, text in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(work / "build.log", "w") as log:
        built = subprocess.run(
            ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "-Wno-TIMESCALEMOD", "--x-assign", "unique", "--x-initial", "unique",
             "-f", "dv/header/files.f", "--top-module", "tb_header", "--Mdir", str(work / "obj"),
             "-j", "1", "-MAKEFLAGS", " ".join(flags)],
            cwd=ROOT, env=environment, stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0 or not binary.exists():
        check.fail(f"bench build failed, see {work / 'build.log'}")
        return
    (work / "commands.txt").write_text("".join(command + "\n" for command, _ in plan.steps))
    ran = subprocess.run([str(binary), f"+commands={work / 'commands.txt'}"], capture_output=True,
                         text=True, timeout=600)
    (work / "run.log").write_text(ran.stdout + ran.stderr)
    results = [line for line in ran.stdout.splitlines() if line and not line.startswith("- ")]
    if ran.returncode != 0 or not results or results[-1] != f"DONE {len(plan.steps)} commands":
        check.fail(f"bench did not finish, see {work / 'run.log'}")
        return
    for (command, expected), result in zip(plan.steps, results):
        words = result.split()
        if words[0] != command.split()[0]:
            check.fail(f"bench answered '{result}' to '{command}'")
            return
        if expected is None:
            continue
        what, data, mask, error = expected
        got_error = words[-1] == "1"
        check.checked.update(re.findall(r"BRM_\w+", what))
        if got_error != error:
            state = "PSLVERR" if got_error else "no PSLVERR"
            check.fail(f"{what}: {command} gives {state} in the RTL")
        elif data is not None and words[0] == "read":
            value = int(words[2], 16)
            if data == "nonzero":
                if value == 0:
                    check.fail(f"{what}: RTL reads 0, expected a count")
            elif value & mask != data:
                address = int(command.split()[1], 16)
                check.fail(f"{what}: expected 0x{data:X}, RTL reads 0x{value & mask:X} at 0x{address:04X}")


def main():
    header = pathlib.Path(sys.argv[1]).resolve()
    build = pathlib.Path(sys.argv[2]).resolve()
    check = Check()
    defines = rtl_defines()
    n_inst = verilog_int(defines["BRM_N_INST"])
    n_links = verilog_int(defines["BRM_N_LINKS"])
    n_regions = verilog_int(defines["BRM_N_REGIONS"])

    # Header lines, then its values from the C compiler
    macros = read_header(header, check)
    ranges = macro_ranges(defines)
    for name, (parameters, line) in macros.items():
        if name not in ranges:
            check.fail(f"header line {line}: {name} is not a known register, field or value")
        elif len(ranges[name]) != len(parameters or []) or (parameters is None) != (ranges[name] == []):
            check.fail(f"header line {line}: {name} does not take the expected parameters")
    for name in ranges:
        if name not in macros:
            check.fail(f"{name} is missing from the header")
    if check.failures:
        return finish(check, macros)
    value = header_values(header, macros, ranges, build / "header")

    def at(name, *index):
        return value[name][index] if index else value[name]

    # Chip registers in the document
    tables = list_tables(DOC.read_text())
    chip = {register_name(row[1])[0]: row for row in find_table(tables, ["Address", "Name", "Access", "Fields"])}
    config_rows = find_table(tables, ["Address", "Name", "Fields", "Default"])
    instance = {row[1]: row for row in find_table(tables, ["Offset", "Name", "Fields"])}
    documented = list(chip) + [register_name(row[1])[0] for row in config_rows] + list(instance)
    for name in documented:
        if name not in CHIP_REGISTERS + LANE_REGISTERS + CONFIG_REGISTERS + INSTANCE_REGISTERS + ["LINK_ERR", "TRUNC"]:
            check.fail(f"interface document: register {name} is not known to the header check")
    for name in CHIP_REGISTERS:
        check.expect(f"BRM_{name}", at(f"BRM_{name}"), int(chip[name][0], 16), "document")
    for name in LANE_REGISTERS:
        _, variables, limits = register_name(chip[name][1])
        check.agree(f"{name} lane count (BRM_N_INST)", n_inst, limits[variables[0]][1])
        for point in combinations(variables, limits):
            lane = point[variables[0]]
            check.expect(f"BRM_{name}({lane})", at(f"BRM_{name}", lane), evaluate(chip[name][0], point),
                         "document")
    check.expect("BRM_ID_VALUE", at("BRM_ID_VALUE"), int(chip["ID"][3], 16), "document")
    commit_bits = bits_in(chip["COMMIT"][3])
    check.expect("BRM_COMMIT_GO", at("BRM_COMMIT_GO"),
                 1 << int(next(b for b, words in commit_bits.items() if "commit" in words)), "document")
    for register in ("SOFT_RESET", "CNT_CLEAR"):
        if "i" not in bits_in(chip[register][3]):
            check.fail(f"interface document: {register} has no instance bit i")
    for i in range(n_inst):
        check.expect(f"BRM_INST_BIT({i})", at("BRM_INST_BIT", i), 1 << i, "document (bit i)")
    clear_bits = bits_in(chip["CNT_CLEAR"][3])
    check.expect("BRM_CNT_CLEAR_CHIP", at("BRM_CNT_CLEAR_CHIP"),
                 1 << int(next(b for b, words in clear_bits.items()
                               if words.startswith("clear chip counters"))),
                 "document")
    irq_bits = bits_in(chip["IRQ_STATUS"][3])
    all_irq = 0
    for bit, words in irq_bits.items():
        all_irq |= sum(1 << i for i in range(n_inst)) if bit == "i" else 1 << int(bit)
    if "flagged" not in irq_bits.get("i", ""):
        check.fail("interface document: IRQ_STATUS has no flagged bit i")
    for i in range(n_inst):
        check.expect(f"BRM_IRQ_INST_FLAGGED({i})", at("BRM_IRQ_INST_FLAGGED", i), 1 << i, "document (bit i)")
    for name, words in IRQ_BITS.items():
        bits = [int(bit) for bit, text in irq_bits.items() if text.startswith(words)]
        check.expect(name, at(name), 1 << bits[0] if len(bits) == 1 else None, "document")
    check.expect("BRM_IRQ_ALL", at("BRM_IRQ_ALL"), all_irq, "document")

    # Configuration registers in the document
    config = {}
    known = {}
    for row in config_rows:
        name, variables, limits = register_name(row[1])
        known.update(limits)
        config[name] = (row[0], variables, limits, row[2], row[3])
    sizes = {"DZ_CUT": ["BRM_N_DZ_CUT"], "RES_THR": ["BRM_N_RES_THR"],
             "PU_ALPHA0": ["BRM_N_BANDS"], "PU_WEIGHT": ["BRM_N_BANDS", "BRM_N_PU_WEIGHT"]}
    for name in CONFIG_REGISTERS:
        expression, variables, limits, fields, default = config[name]
        limits = {variable: limits.get(variable, known.get(variable)) for variable in variables}
        for variable, size in zip(variables, sizes.get(name, [])):
            check.expect(size, at(size), limits[variable][1], f"document ({variable} range)")
            rtl_range = ranges[f"BRM_{name}"][variables.index(variable)]
            check.agree(f"{name} {variable} range", rtl_range[1], limits[variable][1])
        for point in combinations(variables, limits):
            index = tuple(point[variable] for variable in variables)
            label = f"BRM_{name}({', '.join(map(str, index))})" if index else f"BRM_{name}"
            if not index or index in value[f"BRM_{name}"]:
                check.expect(label, at(f"BRM_{name}", *index), evaluate(expression, point), "document")
            else:
                check.fail(f"{label}: in the document but outside the range of the RTL")
        # Field masks
        if name in CONFIG_MASKS:
            high, low = field_range(fields)
            check.expect(CONFIG_MASKS[name], at(CONFIG_MASKS[name]), mask_of(high, low),
                         f"document ({name} field)")
        # Defaults
        if name not in CONFIG_DEFAULTS or name in SPLIT_FIELDS:
            continue
        key = CONFIG_DEFAULTS[name]
        if default == "from the weight function":
            continue
        default = re.sub(r" \([^)]*\)$", "", default)
        for point in combinations(variables, limits):
            index = tuple(point[variable] for variable in variables)
            if re.fullmatch(r"\d+(, \d+)+", default):
                expected = int(default.split(", ")[index[0]])
            else:
                expected = evaluate(default, point)
            if isinstance(value[key], dict):
                check.expect(f"{key}({', '.join(map(str, index))})", at(key, *index), expected, "document")
            else:
                check.expect(key, at(key), expected, "document")
    window = {words: (int(high), int(low)) for high, low, words in
              re.findall(r"(\d+):(\d+) (minimum|maximum)", config["EP_WINDOW"][3])}
    for limit, words in (("MIN", "minimum"), ("MAX", "maximum")):
        high, low = window[words]
        check.expect(f"BRM_EP_{limit}_SHIFT", at(f"BRM_EP_{limit}_SHIFT"), low, "document")
        check.expect(f"BRM_EP_{limit}_MASK", at(f"BRM_EP_{limit}_MASK"), mask_of(high, low), "document")
    one = re.search(r"(\d+) is 1\.0", config["PU_WEIGHT"][3])
    check.expect("BRM_PU_WEIGHT_ONE", at("BRM_PU_WEIGHT_ONE"), int(one.group(1)), "document")
    one = re.search(r"(\d+) is 1\.0", config["TAU_ISO_REL"][3])
    check.expect("BRM_TAU_ISO_REL_ONE", at("BRM_TAU_ISO_REL_ONE"), int(one.group(1)), "document")
    for name, parts in SPLIT_FIELDS.items():
        fields = {words: (int(high), int(low)) for high, low, words in
                  re.findall(r"(\d+):(\d+) (TAU_\w+)", config[name][3])}
        defaults = re.sub(r"\s*\([^)]*\)", "", config[name][4]).split(" and ")
        if list(fields) != list(parts) or len(defaults) != len(parts):
            check.fail(f"interface document: fields or defaults of {name} not understood")
            continue
        expected = 0
        rtl_default = 0
        for (field, (high, low)), default in zip(fields.items(), defaults):
            check.expect(f"BRM_{field}_SHIFT", at(f"BRM_{field}_SHIFT"), low, "document")
            check.expect(f"BRM_{field}_MASK", at(f"BRM_{field}_MASK"), mask_of(high, low), "document")
            expected |= (int(default) << low) & mask_of(high, low)
            rtl_default |= verilog_int(defines[parts[field]]) << low
        check.expect(f"BRM_{name}_DEFAULT", at(f"BRM_{name}_DEFAULT"), expected, "document")
        check.expect(f"BRM_{name}_DEFAULT", at(f"BRM_{name}_DEFAULT"), rtl_default,
                     f"{' and '.join(parts.values())} of rtl/brm_defs.vh")

    # Configuration constants the RTL takes from its defines
    check.expect("BRM_PU_WEIGHT_ONE", at("BRM_PU_WEIGHT_ONE"), verilog_int(defines["BRM_PU_WT_ONE"]),
                 "rtl/brm_defs.vh")
    check.expect("BRM_N_INST", at("BRM_N_INST"), n_inst, "rtl/brm_defs.vh")
    ep_high, ep_low = map(int, defines["BRM_CFG_EP_MIN"].split(":"))
    ep_window = (verilog_int(defines["BRM_DEF_EP_MAX"]) << at("BRM_EP_MAX_SHIFT")) | \
        (verilog_int(defines["BRM_DEF_EP_MIN"]) << at("BRM_EP_MIN_SHIFT"))
    check.expect("BRM_EP_WINDOW_DEFAULT", at("BRM_EP_WINDOW_DEFAULT"), ep_window,
                 "BRM_DEF_EP_MAX and BRM_DEF_EP_MIN of rtl/brm_defs.vh")
    check.expect("BRM_EP_MIN_MASK", at("BRM_EP_MIN_MASK") >> at("BRM_EP_MIN_SHIFT"),
                 mask_of(ep_high - ep_low, 0), "BRM_CFG_EP_MIN width")

    # Instance registers in the document
    base = re.search(r"Instance ``i`` registers at ``(.+?)`` plus", DOC.read_text())
    if not base:
        raise ValueError("interface document: no instance base address")
    for i in range(n_inst):
        check.expect(f"BRM_INST_BASE({i})", at("BRM_INST_BASE", i), evaluate(base.group(1), {"i": i}),
                     "document")
    for name in INSTANCE_REGISTERS:
        for i in range(n_inst):
            check.expect(f"BRM_INST_{name}({i})", at(f"BRM_INST_{name}", i) - at("BRM_INST_BASE", i),
                         int(instance[name][0], 16), "document (offset)")
    status_bits = bits_in(instance["STATUS"][2])
    for name, words in STATUS_BITS.items():
        bits = [int(bit) for bit, text in status_bits.items() if text == words]
        check.expect(name, at(name), 1 << bits[0] if len(bits) == 1 else None, "document")
    link_row, trunc_row = instance["LINK_ERR"], instance["TRUNC"]
    kinds = {words: int(number) for number, words in re.findall(r"(\d) (CRC|framing|id)\b", link_row[2])}
    types = {words: int(number) for number, words in re.findall(r"(\d) (track|cluster|muon)\b", trunc_row[2])}
    for name, words in LINK_ERRORS.items():
        check.expect(name, at(name), kinds.get(words), "document")
    for name, words in TYPES.items():
        check.expect(name, at(name), types.get(words), "document")
    link_limit = re.search(r"link k \((\d+) to (\d+)\)", link_row[2], re.IGNORECASE)
    check.agree("LINK_ERR link count (BRM_N_LINKS)", n_links, int(link_limit.group(2)) + 1)
    for i, link, kind in itertools.product(range(n_inst), range(n_links), range(3)):
        check.expect(f"BRM_INST_LINK_ERR({i}, {link}, {kind})",
                     at("BRM_INST_LINK_ERR", i, link, kind) - at("BRM_INST_BASE", i),
                     evaluate(link_row[0], {"k": link, "e": kind}), "document (offset)")
    for i, region, kind in itertools.product(range(n_inst), range(n_regions), range(3)):
        check.expect(f"BRM_INST_TRUNC({i}, {region}, {kind})",
                     at("BRM_INST_TRUNC", i, region, kind) - at("BRM_INST_BASE", i),
                     evaluate(trunc_row[0], {"r": region, "t": kind}), "document (offset)")
    state_high, state_low = field_range(re.search(r"bits \d+:\d+ state", instance["SPY_STATUS"][2]).group(0))
    check.expect("BRM_SPY_STATE_MASK", at("BRM_SPY_STATE_MASK"), mask_of(state_high, state_low), "document")
    done_bit = re.search(r"bit (\d+) done", instance["SPY_STATUS"][2])
    check.expect("BRM_SPY_DONE", at("BRM_SPY_DONE"), 1 << int(done_bit.group(1)), "document")
    address_fields = dict((words, (int(high), int(low))) for high, low, words in
                          re.findall(r"bits (\d+):(\d+) (word|row)", instance["SPY_ADDR"][2]))
    for row_index, word in itertools.product(range(64), range(64)):
        expected = 0
        for words, number in (("row", row_index), ("word", word)):
            high, low = address_fields[words]
            expected |= (number << low) & mask_of(high, low)
        if value["BRM_SPY_ADDR"][(row_index, word)] != expected:
            check.expect(f"BRM_SPY_ADDR({row_index}, {word})", value["BRM_SPY_ADDR"][(row_index, word)],
                         expected, "document")
            break
    check.checked.add("BRM_SPY_ADDR")

    # Spy memory in the document
    text = " ".join(DOC.read_text().split())
    rows = re.search(r"memory of (\d+) rows", text)
    window_rows = re.search(r"Only rows 0 to (\d+) take part", text)
    row_words = re.search(r"A row is (\d+) words of 32 bits", text)
    check.expect("BRM_SPY_ROWS", at("BRM_SPY_ROWS"), int(rows.group(1)), "document")
    check.expect("BRM_SPY_WINDOW_ROWS", at("BRM_SPY_WINDOW_ROWS"), int(window_rows.group(1)) + 1, "document")
    check.expect("BRM_SPY_ROW_WORDS", at("BRM_SPY_ROW_WORDS"), int(row_words.group(1)), "document")
    layout = {contents: word for word, contents in find_table(tables, ["Word", "Contents"])}
    for contents, macro in (("TDATA bits 31:0 of link k", "BRM_SPY_WORD_DATA_LO"),
                            ("TDATA bits 63:32 of link k", "BRM_SPY_WORD_DATA_HI")):
        word = next(w for c, w in layout.items() if c.startswith(contents))
        for link in range(n_links):
            check.expect(f"{macro}({link})", at(macro, link), evaluate(word, {"k": link}), "document")
    for contents, macro in (("Bit k: TVALID", "BRM_SPY_WORD_TVALID"), ("Bit k: TLAST", "BRM_SPY_WORD_TLAST")):
        word = next(w for c, w in layout.items() if c.startswith(contents))
        check.expect(macro, at(macro), int(word), "document")
    commands = {row[1]: row for row in find_table(tables, ["Bits", "Command", "Effect"])}
    for name, command in SPY_COMMANDS.items():
        check.expect(name, at(name), 1 << int(commands[command][0]), "document")
    count = re.search(r"count in bits (\d+):(\d+) \((\d+) to (\d+)\)", commands["PLAY"][2])
    for n in range(int(count.group(3)), int(count.group(4)) + 1):
        expected = (1 << int(commands["PLAY"][0])) | (n << int(count.group(2)))
        if at("BRM_SPY_PLAY", n) != expected:
            check.expect(f"BRM_SPY_PLAY({n})", at("BRM_SPY_PLAY", n), expected, "document")
            break
    check.checked.add("BRM_SPY_PLAY")
    status_row = find_table(tables, title="SPY_STATUS")
    states_text = re.sub(r"\s*\([^)]*\)", "", status_row[0][1]).removeprefix("State: ")
    states = {words: int(number) for number, words in
              (item.split(" ", 1) for item in states_text.split(", "))}
    for suffix, words in SPY_STATES.items():
        check.expect(f"BRM_SPY_STATE_{suffix}", at(f"BRM_SPY_STATE_{suffix}"), states.get(words), "document")

    # RTL: decode and reset value of every word address
    plan = Plan()
    names = {}
    registers = [f"BRM_{name}" for name in CHIP_REGISTERS + LANE_REGISTERS + CONFIG_REGISTERS] + \
        [f"BRM_INST_{name}" for name in INSTANCE_REGISTERS + ["LINK_ERR", "TRUNC"]]
    for name in registers:
        if macros[name][0] is None:
            names.setdefault(value[name], []).append(name)
        else:
            for index, address in value[name].items():
                names.setdefault(address, []).append(f"{name}({', '.join(map(str, index))})")
    for address, labels in names.items():
        if len(labels) > 1:
            check.fail(f"{' and '.join(labels)} share the address 0x{address:04X}")
    resets = {at("BRM_ID"): (at("BRM_ID_VALUE"), "BRM_ID_VALUE")}
    for name, key in CONFIG_DEFAULTS.items():
        if isinstance(value[f"BRM_{name}"], dict):
            for index, address in value[f"BRM_{name}"].items():
                default = at(key) if isinstance(value[key], int) else at(key, *index)
                resets[address] = (default, key)
        else:
            resets[at(f"BRM_{name}")] = (at(key), key)
    plan.do("reset")
    for address in range(0, 1 << 16, 4):
        label = names.get(address, [f"address 0x{address:04X}"])[0]
        default, key = resets.get(address, (None, ""))
        if key:
            label += f" reset value {key}"
        plan.read(address, label, default, error=address not in names)

    # RTL: writable bits
    plan.do("reset")
    writable = []
    for name, mask in CONFIG_MASKS.items():
        addresses = value[f"BRM_{name}"]
        for address in addresses.values() if isinstance(addresses, dict) else [addresses]:
            writable.append((address, at(mask), f"{mask} at {names[address][0]}"))
    writable.append((at("BRM_EP_WINDOW"), at("BRM_EP_MIN_MASK") | at("BRM_EP_MAX_MASK"),
                     "BRM_EP_MIN_MASK and BRM_EP_MAX_MASK"))
    writable.append((at("BRM_TAU_CONE"), at("BRM_TAU_SIGNAL_MASK") | at("BRM_TAU_ISO_MASK"),
                     "BRM_TAU_SIGNAL_MASK and BRM_TAU_ISO_MASK"))
    writable.append((at("BRM_TAU_STRIP"), at("BRM_TAU_STRIP_ETA_MASK") | at("BRM_TAU_STRIP_PHI_MASK"),
                     "BRM_TAU_STRIP_ETA_MASK and BRM_TAU_STRIP_PHI_MASK"))
    writable.append((at("BRM_IRQ_MASK"), at("BRM_IRQ_ALL"), "BRM_IRQ_ALL in BRM_IRQ_MASK"))
    instance_bits = sum(at("BRM_INST_BIT", i) for i in range(n_inst))
    writable.append((at("BRM_SOFT_RESET"), instance_bits, "BRM_INST_BIT in BRM_SOFT_RESET"))
    for i in range(n_inst):
        writable.append((at("BRM_INST_SPY_ADDR", i), at("BRM_SPY_ADDR", 63, 63),
                         f"BRM_SPY_ADDR in BRM_INST_SPY_ADDR({i})"))
    for address, mask, label in writable:
        plan.write(address, 0xFFFF_FFFF, label)
        plan.read(address, label, mask)
        plan.write(address, 0, label)
        plan.read(address, label, 0)

    # RTL: every counter and interrupt bit from its own strobe. The counters
    # are not cleared in between, so two swapped addresses read 0 at the first.
    plan.do("reset")
    irq_status = at("BRM_IRQ_STATUS")
    strobes = [("tm_error", (), "BRM_TM_ERRORS", "BRM_IRQ_TM_ERROR"),
               ("order_error", (), "BRM_ORDER_ERRORS", "BRM_IRQ_ORDER_ERROR"),
               ("subst", (), "BRM_SUBSTITUTED", "BRM_IRQ_SUBST"),
               ("discard", (), "BRM_DISCARDED", None)]
    for i in range(n_inst):
        strobes += [("flagged", (i,), f"BRM_INST_FLAGGED({i})", f"BRM_IRQ_INST_FLAGGED({i})"),
                    ("event", (i,), f"BRM_INST_EVENTS({i})", None),
                    ("overrun", (i,), f"BRM_INST_OVERRUNS({i})", None)]
        for link in range(n_links):
            for command, kind in (("link_crc", "BRM_LINK_ERR_CRC"), ("link_framing", "BRM_LINK_ERR_FRAMING"),
                                  ("link_id", "BRM_LINK_ERR_ID")):
                strobes.append((command, (i, link), f"BRM_INST_LINK_ERR({i}, {link}, {kind})", None))
    layout = regionizer_types()
    for i, region in itertools.product(range(n_inst), range(n_regions)):
        for kind in TYPES:
            strobes.append(("drop", (i, 3 * region + layout[kind]),
                            f"BRM_INST_TRUNC({i}, {region}, {kind})", None))
    strobes += [("jet_overflow", (s,), f"BRM_JET_OVERFLOW({s})", None) for s in range(n_inst)]
    strobes += [("tau_overflow", (s,), f"BRM_TAU_OVERFLOW({s})", None) for s in range(n_inst)]
    for command, arguments, counter, irq in strobes:
        address = counter_address(counter, value)
        plan.do(command, *arguments)
        plan.do("wait", 4)
        plan.read(address, counter, 1)
        if irq:
            bit = counter_address(irq, value)
            plan.read(irq_status, irq, bit)
            plan.write(irq_status, bit, irq)
            plan.read(irq_status, irq, 0)
    plan.read(irq_status, "BRM_JET_OVERFLOW and BRM_TAU_OVERFLOW set no IRQ_STATUS bit", 0)

    # RTL: commit and the instance status bits
    plan.do("reset")
    commit, go = at("BRM_COMMIT"), at("BRM_COMMIT_GO")
    epoch, pending = at("BRM_STATUS_EPOCH"), at("BRM_STATUS_PENDING")
    plan.write(commit, go, "BRM_COMMIT_GO")
    plan.do("wait", 10)
    plan.read(commit, "BRM_COMMIT_GO", 0)
    plan.read(irq_status, "BRM_IRQ_COMMIT_DONE", at("BRM_IRQ_COMMIT_DONE"))
    for i in range(n_inst):
        plan.read(at("BRM_INST_STATUS", i), f"BRM_STATUS_EPOCH of BRM_INST_STATUS({i})", epoch)
    # The instances drain the first commit for 304 cycles, so the second waits
    plan.write(commit, go, "BRM_COMMIT_GO")
    plan.do("wait", 10)
    plan.read(commit, "BRM_COMMIT_GO", go)
    for i in range(n_inst):
        plan.read(at("BRM_INST_STATUS", i), f"BRM_STATUS_PENDING of BRM_INST_STATUS({i})", epoch | pending)
    plan.do("wait", 400)
    plan.read(commit, "BRM_COMMIT_GO", 0)
    for i in range(n_inst):
        plan.read(at("BRM_INST_STATUS", i), f"BRM_STATUS_EPOCH of BRM_INST_STATUS({i})", 0)

    # RTL: soft reset and counter clear bits
    plan.do("reset")
    for i in range(n_inst):
        plan.write(at("BRM_SOFT_RESET"), at("BRM_INST_BIT", i), f"BRM_INST_BIT({i}) in BRM_SOFT_RESET")
        for j in range(n_inst):
            plan.read(at("BRM_INST_EVENTS", j), f"BRM_INST_BIT({i}) in BRM_SOFT_RESET", error=i == j)
        plan.write(at("BRM_SOFT_RESET"), 0, "BRM_SOFT_RESET")
    for i in range(n_inst):
        plan.do("event", i)
    plan.do("tm_error")
    for s in range(n_inst):
        plan.do("jet_overflow", s)
        plan.do("tau_overflow", s)
    for i in range(n_inst):
        plan.write(at("BRM_CNT_CLEAR"), at("BRM_INST_BIT", i), f"BRM_INST_BIT({i}) in BRM_CNT_CLEAR")
        plan.do("wait", 4)
        for j in range(n_inst):
            plan.read(at("BRM_INST_EVENTS", j), f"BRM_INST_BIT({i}) in BRM_CNT_CLEAR", int(j > i))
        plan.read(at("BRM_TM_ERRORS"), f"BRM_INST_BIT({i}) in BRM_CNT_CLEAR", 1)
        plan.read(at("BRM_JET_OVERFLOW", i), f"BRM_INST_BIT({i}) in BRM_CNT_CLEAR", 1)
        plan.read(at("BRM_TAU_OVERFLOW", i), f"BRM_INST_BIT({i}) in BRM_CNT_CLEAR", 1)
    plan.write(at("BRM_CNT_CLEAR"), at("BRM_CNT_CLEAR_CHIP"), "BRM_CNT_CLEAR_CHIP")
    plan.do("wait", 4)
    plan.read(at("BRM_TM_ERRORS"), "BRM_CNT_CLEAR_CHIP", 0)
    for s in range(n_inst):
        plan.read(at("BRM_JET_OVERFLOW", s), f"BRM_CNT_CLEAR_CHIP on BRM_JET_OVERFLOW({s})", 0)
        plan.read(at("BRM_TAU_OVERFLOW", s), f"BRM_CNT_CLEAR_CHIP on BRM_TAU_OVERFLOW({s})", 0)

    # RTL: spy commands, states and row layout
    plan.do("reset")
    state_mask = at("BRM_SPY_STATE_MASK")
    done = at("BRM_SPY_DONE")
    for i in range(n_inst):
        control, status = at("BRM_INST_SPY_CTRL", i), at("BRM_INST_SPY_STATUS", i)
        spy_address, spy_data = at("BRM_INST_SPY_ADDR", i), at("BRM_INST_SPY_DATA", i)

        def state(name, with_done=None):
            expected = at(f"BRM_SPY_STATE_{name}")
            mask = state_mask
            if with_done is not None:
                expected |= done if with_done else 0
                mask |= done
            plan.read(status, f"BRM_SPY_STATE_{name} in BRM_INST_SPY_STATUS({i})", expected, mask)

        plan.write(control, at("BRM_SPY_CLEAR"), "BRM_SPY_CLEAR")
        state("CLEARING", False)
        plan.do("wait", 80)
        state("IDLE", True)
        plan.write(control, at("BRM_SPY_CAPTURE"), "BRM_SPY_CAPTURE")
        state("CAP_ARMED", False)
        plan.write(control, at("BRM_SPY_STOP"), "BRM_SPY_STOP")
        state("IDLE", False)
        plan.write(control, at("BRM_SPY_CAPTURE"), "BRM_SPY_CAPTURE")
        plan.do("start", i, 0x1234_5600 + i)
        plan.do("wait", 2)
        state("CAPTURING")
        plan.do("wait", 80)
        state("IDLE", True)
        plan.read(at("BRM_INST_SPY_RECORDED_ID", i), f"BRM_INST_SPY_RECORDED_ID({i})", 0x1234_5600 + i)

        # A captured row, the last window row and the first row after it
        words = [(f"BRM_SPY_WORD_DATA_LO({link})", at("BRM_SPY_WORD_DATA_LO", link), beat_low(link))
                 for link in range(n_links)]
        words += [(f"BRM_SPY_WORD_DATA_HI({link})", at("BRM_SPY_WORD_DATA_HI", link), beat_high(link))
                  for link in range(n_links)]
        words += [("BRM_SPY_WORD_TVALID", at("BRM_SPY_WORD_TVALID"), (1 << n_links) - 1),
                  ("BRM_SPY_WORD_TLAST", at("BRM_SPY_WORD_TLAST"),
                   sum(1 << link for link in range(1, n_links, 2)))]
        for label, word, expected in words:
            plan.write(spy_address, at("BRM_SPY_ADDR", 10, word), "BRM_SPY_ADDR")
            plan.read(spy_data, f"{label} of BRM_INST_SPY_DATA({i})", expected)
        last_row = at("BRM_SPY_WINDOW_ROWS") - 1
        plan.write(spy_address, at("BRM_SPY_ADDR", last_row, 0), "BRM_SPY_ADDR")
        plan.read(spy_data, "BRM_SPY_WINDOW_ROWS, last row captured", beat_low(0))
        plan.write(spy_address, at("BRM_SPY_ADDR", last_row + 1, 0), "BRM_SPY_ADDR")
        plan.read(spy_data, "BRM_SPY_WINDOW_ROWS, next row not captured", 0)
        plan.write(spy_address, at("BRM_SPY_ADDR", at("BRM_SPY_ROWS") - 1, at("BRM_SPY_ROW_WORDS") - 1),
                   "BRM_SPY_ADDR")
        plan.read(spy_data, "BRM_SPY_ROWS and BRM_SPY_ROW_WORDS, last word", 0)
        plan.write(spy_address, at("BRM_SPY_ADDR", 0, at("BRM_SPY_ROW_WORDS")), "BRM_SPY_ADDR")
        plan.read(spy_data, "BRM_SPY_ROW_WORDS, first word past the row", error=True)

        # Playback
        plan.write(control, at("BRM_SPY_PLAY", 3), "BRM_SPY_PLAY(3)")
        state("PLAY_ARMED", False)
        plan.read(at("BRM_INST_SPY_PLAY_LEFT", i), f"BRM_SPY_PLAY(3) in BRM_INST_SPY_PLAY_LEFT({i})", 3)
        plan.do("start", i, 0)
        plan.do("wait", 2)
        state("PLAYING")
        plan.read(at("BRM_INST_SPY_PLAY_LEFT", i), f"BRM_INST_SPY_PLAY_LEFT({i})", 2)
        plan.write(control, at("BRM_SPY_STOP"), "BRM_SPY_STOP")
        plan.do("wait", 80)
        state("IDLE", True)
        plan.read(at("BRM_INST_SPY_DISCARDED", i), f"BRM_INST_SPY_DISCARDED({i})", "nonzero")

    run_bench(plan, build, check)
    return finish(check, macros)


def counter_address(label, value):
    """Value of a label such as BRM_INST_TRUNC(2, 5, BRM_TYPE_MUON)."""
    match = re.fullmatch(r"(BRM_\w+)(?:\((.*)\))?", label)
    name, arguments = match.group(1), match.group(2)
    if not arguments:
        return value[name]
    index = tuple(int(a) if a.strip().isdigit() else value[a.strip()] for a in arguments.split(","))
    return value[name][index]


def finish(check, macros):
    for name in macros:
        if name not in check.checked and not check.failures:
            check.fail(f"{name} was not compared with anything")
    for message in check.failures[:60]:
        print(message)
    if len(check.failures) > 60:
        print(f"... and {len(check.failures) - 60} more")
    print(f"header check: {len(macros)} macros, {len(check.failures)} mismatches")
    return 1 if check.failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:
        print(f"header check could not run: {error!r}")
        sys.exit(1)
