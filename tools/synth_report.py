#!/usr/bin/env python3
"""Figures of one synthesis run: setup at the slow corner, hold at the fast corner, flip-flops and multipliers per unit."""

import collections
import os
import re
import sys

# detector units by instance name, the innermost one counts
UNITS = {
    "u_ctx": "nks_ctx",
    "u_babai": "nks_babai",
    "u_lane": "nks_lane",
    "u_expand": "nks_expand",
    "u_merge": "nks_merge",
    "u_cancel": "nks_cancel",
    "u_llr": "nks_llr",
    "u_out": "nks_out",
}
ORDER = ["nks_ctx", "nks_babai", "nks_expand", "nks_merge", "nks_cancel", "nks_lane", "nks_llr", "nks_out", "nks_top"]

# engine units by the instance path below nks_qrd_top, as rtl/nks_qrd_top.sv names them
QRD_UNITS = [
    (re.compile(r"u_regs$"), "nks_qrd_regs"),
    (re.compile(r"u_load$"), "nks_qrd_load"),
    (re.compile(r"g_step\[(\d+)\]\.u_step$"), "nks_qrd_step"),
    (re.compile(r"u_form$"), "nks_qrd_form"),
    (re.compile(r"u_q_store$"), "nks_ram_1r1w (Q store)"),
    (re.compile(r"u_ring$"), "nks_qrd_ring"),
    (re.compile(r"u_apply$"), "nks_qrd_apply"),
    (re.compile(r"u_out$"), "nks_qrd_out"),
]
QRD_ORDER = ["nks_qrd_regs", "nks_qrd_load", "nks_qrd_step", "nks_qrd_form", "nks_ram_1r1w (Q store)", "nks_qrd_ring",
             "nks_qrd_apply", "nks_qrd_out", "nks_qrd_top"]

# estimator units by the instance path below nks_dmrs_top, as rtl/nks_dmrs_top.sv names them
# The channel and report buffers are counted in nks_dmrs_out, which places them.
DMRS_UNITS = [
    (re.compile(r"u_regs$"), "nks_dmrs_regs"),
    (re.compile(r"u_job$"), "nks_dmrs_job"),
    (re.compile(r"u_seq$"), "nks_dmrs_seq"),
    (re.compile(r"u_despread$"), "nks_dmrs_despread"),
    (re.compile(r"u_noise$"), "nks_dmrs_noise"),
    (re.compile(r"u_smooth$"), "nks_dmrs_smooth"),
    (re.compile(r"u_out$"), "nks_dmrs_out"),
]
DMRS_ORDER = ["nks_dmrs_regs", "nks_dmrs_job", "nks_dmrs_seq", "nks_dmrs_despread", "nks_dmrs_noise",
              "nks_dmrs_smooth", "nks_dmrs_out", "nks_dmrs_top"]


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(2)


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        fail(f"{path} is missing")


def figure(path, pattern):
    match = re.search(pattern, read(path), re.MULTILINE)
    if match is None:
        fail(f"{path} has no line matching '{pattern}'")
    return float(match.group(1))


# one endpoint a line, as synthesis writes them
def endpoints(path):
    count = 0
    empty = False
    for line in read(path).splitlines():
        if line.startswith("Endpoint "):
            count += 1
        elif line.strip() == "no path is found":
            empty = True
        elif line.strip() and not line.startswith("generated-by"):
            fail(f"{path} has an unparsed line: {line}")
    if empty and count:
        fail(f"{path} lists endpoints and also reports no path")
    return count


# the end format of report_checks in the layout tool
HEADINGS = re.compile(r"^(\S+ group \S+|\s+Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")


def violations(path):
    count = 0
    empty = False
    for line in read(path).splitlines():
        if line.endswith("(VIOLATED)"):
            count += 1
        elif line.strip() == "No paths found.":
            empty = True
        elif line.strip() and not HEADINGS.match(line) and not line.startswith("generated-by"):
            fail(f"{path} has an unparsed line: {line}")
    if empty and count:
        fail(f"{path} lists violations and also reports no path")
    return count


def unit_of(name):
    unit = "nks_top"
    for part in name.split("."):
        base = part.split("[")[0]
        if base in UNITS:
            unit = UNITS[base]
    return unit


def path_unit_of(name, table, top):
    parts = name.split(".")
    for depth in range(1, len(parts)):
        prefix = ".".join(parts[:depth])
        for pattern, unit in table:
            match = pattern.match(prefix)
            if match:
                return f"{unit} {match.group(1)}" if match.groups() else unit
    # anything below an instance that the table lacks would be counted as top
    if len(parts) > 1 and re.match(r"^(u|g)_", parts[0]):
        fail(f"{name} lies in an instance that the unit table lacks")
    return top


PATH_TABLES = {
    "nks_qrd_top": (QRD_UNITS, QRD_ORDER),
    "nks_dmrs_top": (DMRS_UNITS, DMRS_ORDER),
}


class Design:
    def __init__(self, top):
        if top != "nks_top" and top not in PATH_TABLES:
            fail(f"no unit table for the top {top}")
        self.top = top
        self.table, order = PATH_TABLES.get(top, (None, ORDER))
        self.order = list(order)

    def unit(self, name):
        return path_unit_of(name, self.table, self.top) if self.table else unit_of(name)

    # steps are listed by position, as many as the build has
    def rows(self, units):
        rows = []
        for unit in self.order:
            if unit == "nks_qrd_step":
                steps = sorted((u for u in units if u.startswith("nks_qrd_step ")), key=lambda u: int(u.split()[1]))
                if not steps:
                    fail("no step unit holds a flip-flop")
                rows.extend(steps)
            else:
                rows.append(unit)
        unknown = set(units) - set(rows)
        if unknown:
            fail(f"units outside the table: {', '.join(sorted(unknown))}")
        return rows


def flops(path, design):
    counts = collections.defaultdict(set)
    columns = None
    for number, line in enumerate(read(path).splitlines(), 1):
        if line.startswith("# source"):
            columns = line[2:].split("\t")
            continue
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if columns is None or len(fields) != len(columns):
            fail(f"line {number} of {path} is not a register record line")
        row = dict(zip(columns, fields))
        if row["instance"] != "-":
            counts[design.unit(row["instance"])].add(row["instance"])
    if sum(len(cells) for cells in counts.values()) == 0:
        fail(f"{path} names no flip-flop")
    return {unit: len(cells) for unit, cells in counts.items()}


# multipliers from the word-level equivalence reference
# The reference is flat and unoptimized, one $mul cell for each product that
# the RTL writes in each instance, so a product split into parts counts once a
# part. Its nets carry the hierarchical names of the RTL, but nets that
# synthesis made up (_123_) do not, so each operand is traced back through
# such nets to the nearest named ones.
CELL = re.compile(r"^\s+(\\\S+|\w+)\s+(?:#\((.*?)\)\s+)?(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?);\s*$", re.M)
DECLARE = re.compile(r"^\s*(?:wire|input|output|inout|reg)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)", re.S)
TOKEN = re.compile(r"(\d+'[sS]?[bhdoBHDO][0-9a-fA-FxzXZ_?]+)|(\\\S+|[A-Za-z_][\w$]*)(?:\s*\[(\d+)(?::(\d+))?\])?")
OUTPUT_PINS = {"Y", "Q", "X", "CO", "RD_DATA", "rdata_out"}
ANONYMOUS = re.compile(r"^_\d+_$")


def references(expression):
    found = []
    for match in TOKEN.finditer(expression):
        if match.group(1):
            continue
        name = match.group(2)
        if match.group(3) is None:
            found.append((name, None))
        else:
            high = int(match.group(3))
            low = int(match.group(4)) if match.group(4) is not None else high
            found.append((name, (min(high, low), max(high, low))))
    return found


def multipliers(path, design):
    text = read(path)
    widths = {}
    for match in DECLARE.finditer(text):
        high = int(match.group(1)) if match.group(1) else 0
        low = int(match.group(2)) if match.group(2) else 0
        widths[match.group(3)] = abs(high - low) + 1
    drivers = collections.defaultdict(list)
    readers = collections.defaultdict(list)
    products = []
    for match in CELL.finditer(text):
        kind, connections = match.group(1), match.group(4)
        pins = dict((pin, value.strip()) for pin, value in PIN.findall(connections))
        inputs = " ".join(value for pin, value in pins.items() if pin not in OUTPUT_PINS)
        outputs = " ".join(value for pin, value in pins.items() if pin in OUTPUT_PINS)
        for name, _ in references(outputs):
            drivers[name].append(inputs)
        for name, _ in references(inputs):
            readers[name].append(outputs)
        if kind == "\\$mul":
            if "A" not in pins or "B" not in pins or "Y" not in pins:
                fail(f"a multiplier in {path} lacks a pin")
            products.append((pins["A"], pins["B"], pins["Y"]))
    for match in ASSIGN.finditer(text):
        for name, _ in references(match.group(1)):
            drivers[name].append(match.group(2))
        for name, _ in references(match.group(2)):
            readers[name].append(match.group(1))
    written = len(re.findall(r"^\s+\\\$mul\b", text, re.M))
    if written != len(products):
        fail(f"{path} holds {written} multipliers, of which {len(products)} could be parsed")

    # named bits reached through made-up nets, and the named nets nearest
    def trace(expression, links):
        bits = set()
        nearest = []
        seen = set()
        level = [expression]
        depth = 0
        while level:
            following = []
            for item in level:
                for name, span in references(item):
                    if ANONYMOUS.match(name):
                        if name not in seen:
                            seen.add(name)
                            following.extend(links.get(name, []))
                        continue
                    low, high = span if span else (0, widths.get(name, 1) - 1)
                    bits.update((name, bit) for bit in range(low, high + 1))
                    if not nearest or nearest[0][0] == depth:
                        nearest.append((depth, name))
            level = following
            depth += 1
        return bits, {design.unit(name.lstrip("\\")) for _, name in nearest}

    counts = collections.Counter()
    constants = 0
    # A unit's input port takes the name of the net that drives it, so the
    # result decides where a product lies, and the operands only where the
    # result names no single unit.
    for operand_a, operand_b, result in products:
        bits_a, units_a = trace(operand_a, drivers)
        bits_b, units_b = trace(operand_b, drivers)
        if not bits_a or not bits_b:
            constants += 1
            continue
        _, units_y = trace(result, readers)
        operand_units = units_a | units_b
        for candidates in (units_y, operand_units, units_y & operand_units):
            if len(candidates) == 1:
                counts[next(iter(candidates))] += 1
                break
        else:
            fail(f"a product of {operand_a} and {operand_b} in {path} lies in none or several of the units")
    return counts, constants


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_report.py SYNTH_DIR BUILD")
    folder, build = sys.argv[1], sys.argv[2]
    top = os.environ.get("NKS_TOP") or "nks_top"
    design = Design(top)
    setup = figure(f"{folder}/wns.rpt", r"^worst slack (\S+)")
    setup_total = figure(f"{folder}/tns.rpt", r"^tns (\S+)")
    setup_failing = endpoints(f"{folder}/failing.rpt")
    hold = figure(f"{folder}/hold_wns.rpt", r"^worst slack min (\S+)")
    hold_total = figure(f"{folder}/hold_tns.rpt", r"^tns min (\S+)")
    hold_failing = violations(f"{folder}/hold_failing.rpt")
    area = figure(f"{folder}/area.rpt", r"^area (\S+)")
    cells = figure(f"{folder}/cells.rpt", r"^\s*(\d+)\s+\S+\s+cells$")
    counts = flops(f"{folder}/registers.tsv", design)
    products, constants = multipliers(f"{folder}/reference.v", design)
    rows = design.rows(set(counts) | set(products))
    total = sum(counts.values())

    print(f"{build} build of {top}, synthesized at the slow corner, ideal clocks, data pins timed, period 2083 ps")
    print(f"  {'figure':<36} {'value':>12}")
    print(f"  {'setup worst slack, slow (ps)':<36} {setup:>12.1f}")
    print(f"  {'setup total negative slack (ps)':<36} {setup_total:>12.1f}")
    print(f"  {'setup failing endpoints':<36} {setup_failing:>12d}")
    print(f"  {'hold worst slack, fast (ps)':<36} {hold:>12.1f}")
    print(f"  {'hold total negative slack (ps)':<36} {hold_total:>12.1f}")
    print(f"  {'hold failing endpoints':<36} {hold_failing:>12d}")
    print(f"  {'cells':<36} {int(cells):>12d}")
    print(f"  {'cell area (um^2)':<36} {area:>12.1f}")
    print(f"  {'unit':<36} {'flip-flops':>12} {'share':>7} {'multipliers':>12}")
    for unit in rows:
        share = 100.0 * counts.get(unit, 0) / total
        print(f"  {unit:<36} {counts.get(unit, 0):>12d} {share:>6.1f}% {products.get(unit, 0):>12d}")
    print(f"  {'total':<36} {total:>12d} {'':>7} {sum(products.values()):>12d}")
    print("  multipliers: products of two variable operands in the RTL, one for each part of a split product,")
    print(f"  from the word-level equivalence reference; {constants} products by a constant are not counted")


if __name__ == "__main__":
    main()
