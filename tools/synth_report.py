#!/usr/bin/env python3
"""Figures of one synthesis run: setup at the slow corner, hold at the fast corner, flip-flops per unit."""

import re
import sys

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
    for line in read(path).splitlines():
        if line.endswith("(VIOLATED)"):
            count += 1
        elif line.strip() and not HEADINGS.match(line) and not line.startswith("generated-by"):
            fail(f"{path} has an unparsed line: {line}")
    return count


def unit_of(name):
    unit = "nks_top"
    for part in name.split("."):
        base = part.split("[")[0]
        if base in UNITS:
            unit = UNITS[base]
    return unit


def flops(path):
    counts = {unit: set() for unit in ORDER}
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
            counts[unit_of(row["instance"])].add(row["instance"])
    if sum(len(cells) for cells in counts.values()) == 0:
        fail(f"{path} names no flip-flop")
    return {unit: len(cells) for unit, cells in counts.items()}


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_report.py SYNTH_DIR BUILD")
    folder, build = sys.argv[1], sys.argv[2]
    setup = figure(f"{folder}/wns.rpt", r"^worst slack (\S+)")
    setup_total = figure(f"{folder}/tns.rpt", r"^tns (\S+)")
    setup_failing = endpoints(f"{folder}/failing.rpt")
    hold = figure(f"{folder}/hold_wns.rpt", r"^worst slack min (\S+)")
    hold_total = figure(f"{folder}/hold_tns.rpt", r"^tns min (\S+)")
    hold_failing = violations(f"{folder}/hold_failing.rpt")
    area = figure(f"{folder}/area.rpt", r"^area (\S+)")
    cells = figure(f"{folder}/cells.rpt", r"^\s*(\d+)\s+\S+\s+cells$")
    counts = flops(f"{folder}/registers.tsv")
    total = sum(counts.values())

    print(f"{build} build, synthesized at the slow corner, ideal clocks, data pins timed, period 2083 ps")
    print(f"  {'figure':<36} {'value':>12}")
    print(f"  {'setup worst slack, slow (ps)':<36} {setup:>12.1f}")
    print(f"  {'setup total negative slack (ps)':<36} {setup_total:>12.1f}")
    print(f"  {'setup failing endpoints':<36} {setup_failing:>12d}")
    print(f"  {'hold worst slack, fast (ps)':<36} {hold:>12.1f}")
    print(f"  {'hold total negative slack (ps)':<36} {hold_total:>12.1f}")
    print(f"  {'hold failing endpoints':<36} {hold_failing:>12d}")
    print(f"  {'cells':<36} {int(cells):>12d}")
    print(f"  {'cell area (um^2)':<36} {area:>12.1f}")
    print(f"  {'unit':<36} {'flip-flops':>12} {'share':>7}")
    for unit in ORDER:
        print(f"  {unit:<36} {counts[unit]:>12d} {100.0 * counts[unit] / total:>6.1f}%")
    print(f"  {'total':<36} {total:>12d}")


if __name__ == "__main__":
    main()
