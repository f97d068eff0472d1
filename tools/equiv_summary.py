#!/usr/bin/env python3
"""Summary of the per-module equivalence parts, and its check."""

import json
import re
import sys
from pathlib import Path

OPEN_KINDS = ("x", "z", "undriven", "full_case", "parallel_case")
HEADER = "part verdict exit synth_s check_s rss_mb compared unproven open_values"
LINE = re.compile(
    r"^(?P<part>\S+) (?P<verdict>[A-Z_-]+) (?P<exit>-?\d+) (?P<synth>\d+\.\d|-) (?P<check>\d+\.\d|-) "
    r"(?P<rss>\d+|-) (?P<compared>\d+|-) (?P<unproven>\d+|-) (?P<open>\d+)$"
)
TOTAL = re.compile(r"^total (\d+) parts, (\d+) equivalent, (\d+) unproven points, (\d+) s wall$")


def unproven_points(design):
    points = design["compare_points"]
    count = points["open"] + points["agreed_open"] + points["broken"] + points["one_sided"]
    return count + sum(points["skipped"].values())


def part_line(part):
    module = part.name
    result = (part / "result.txt").read_text().split() if (part / "result.txt").exists() else []
    findings = part / "in" / "reference.findings"
    open_values = 0
    if findings.exists():
        open_values = sum(1 for line in findings.read_text().splitlines() if line.split(" ")[0] in OPEN_KINDS)
    if len(result) != 5 or result[1] != "exit":
        return f"{module} NO_RESULT -1 - - - - - {open_values}"
    status = int(result[2])
    times = f"{float(result[3]):.1f} {float(result[4]):.1f}"
    report = part / "report.json"
    if not report.exists():
        return f"{module} NO_REPORT {status} {times} - - - {open_values}"
    data = json.loads(report.read_text())
    verdict = data.get("verdict", "UNKNOWN").replace(" ", "_")
    rss = round(data["resources"]["peak_rss_mb"])
    compared = data["comparison"]["compare_points_compared"]
    unproven = sum(unproven_points(design) for design in data["designs"])
    return f"{module} {verdict} {status} {times} {rss} {compared} {unproven} {open_values}"


def write(work, seconds):
    lines = [part_line(part) for part in sorted(Path(work, "parts").iterdir())]
    passed = sum(1 for line in lines if line.split()[1:3] == ["EQUIVALENT", "0"])
    unproven = sum(int(field) for field in (line.split()[7] for line in lines) if field.isdigit())
    print(HEADER)
    for line in lines:
        print(line)
    print(f"total {len(lines)} parts, {passed} equivalent, {unproven} unproven points, {seconds} s wall")


def check(summary, modules):
    expected = Path(modules).read_text().split()
    lines = Path(summary).read_text().splitlines()
    errors = []
    if not lines or lines[0] != HEADER:
        errors.append("the header line is missing")
    seen = {}
    total = None
    for number, line in enumerate(lines[1:], start=2):
        match = LINE.match(line)
        if match:
            seen.setdefault(match["part"], []).append(match)
            continue
        if TOTAL.match(line) and total is None:
            total = TOTAL.match(line)
            continue
        errors.append(f"line {number} is not understood: {line}")
    if total is None:
        errors.append("the total line is missing")
    for module in expected:
        matches = seen.get(module, [])
        if len(matches) != 1:
            errors.append(f"{module}: {len(matches)} lines, one expected")
            continue
        match = matches[0]
        if match["verdict"] != "EQUIVALENT" or match["exit"] != "0":
            errors.append(f"{module}: {match['verdict']} with exit status {match['exit']}")
        elif match["unproven"] != "0":
            errors.append(f"{module}: {match['unproven']} points not proven")
    for module in seen:
        if module not in expected:
            errors.append(f"{module}: not a module of the netlist")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        return 1
    print(f"equivalence passed: {len(expected)} parts, every point proven")
    return 0


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "write":
        write(sys.argv[2], sys.argv[3])
        return 0
    if len(sys.argv) == 4 and sys.argv[1] == "check":
        return check(sys.argv[2], sys.argv[3])
    print("usage: equiv_summary.py write WORK_DIR SECONDS | check SUMMARY MODULES", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
