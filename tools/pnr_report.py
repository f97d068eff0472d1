#!/usr/bin/env python3
"""Figures of one layout run, read from the flow's reports and metrics."""

import json
import os
import re
import sys

HEADINGS = re.compile(r"^(\S+ group \S+|\s+Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")
END_LINE = re.compile(r"^\S+.*\s(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)( \((VIOLATED|MET)\))?$")


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(2)


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        fail(f"{path} is missing")


def end_report(path):
    """Slacks of an end-format report_checks, one a line."""
    slacks = []
    for line in read(path).splitlines():
        if not line.strip() or HEADINGS.match(line) or line.startswith("generated-by") or line == "No paths found.":
            continue
        match = END_LINE.match(line)
        if match is None:
            fail(f"{path} has an unparsed line: {line}")
        slacks.append(float(match.group(3)))
    return slacks


def worst(path):
    slacks = end_report(path)
    if not slacks:
        fail(f"{path} holds no path")
    return min(slacks)


def failing(path):
    return sum(1 for slack in end_report(path) if slack < 0)


def metric(metrics, path, key):
    if key not in metrics:
        fail(f"{path} has no metric {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        fail(f"{path} metric {key} is not a number: {value}")
    return value


def power(path):
    text = read(path)
    start = text.find("finish report_power")
    if start < 0:
        fail(f"{path} has no report_power section")
    match = re.search(r"^Corner: WC\n(?:.*\n)*?Total\s+\S+\s+\S+\s+\S+\s+(\S+)", text[start:], re.MULTILINE)
    if match is None:
        fail(f"{path} has no total power at the slow corner")
    return float(match.group(1))


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py WORK_HOME BUILD")
    work, build = sys.argv[1], sys.argv[2]
    base = f"asap7/nks_{build}/base"
    reports = os.path.join(work, "reports", base)
    logs = os.path.join(work, "logs", base)
    results = os.path.join(work, "results", base)

    # every net routed: the flow stops at detailed routing otherwise, and writes no final layout
    route_log = read(os.path.join(logs, "5_2_route.log"))
    if "unrouted nets" in route_log:
        fail("detailed routing left unrouted nets")
    for name in ("6_final.odb", "6_final.v"):
        if not os.path.isfile(os.path.join(results, name)):
            fail(f"{name} is missing, so the layout did not finish")

    route_path = os.path.join(logs, "5_2_route.json")
    finish_path = os.path.join(logs, "6_report.json")
    try:
        route = json.loads(read(route_path))
        finish = json.loads(read(finish_path))
    except json.JSONDecodeError as error:
        fail(f"metrics do not parse: {error}")

    rows = []

    def row(name, value, target, met, unit=""):
        rows.append((name, value, target, met, unit))

    for stage, title in (("cts", "after clock tree"), ("final", "after routing")):
        setup = worst(os.path.join(reports, f"nks_{stage}_setup_wc.rpt"))
        setup_count = failing(os.path.join(reports, f"nks_{stage}_setup_wc_failing.rpt"))
        hold = worst(os.path.join(reports, f"nks_{stage}_hold_bc.rpt"))
        hold_count = failing(os.path.join(reports, f"nks_{stage}_hold_bc_failing.rpt"))
        row(f"setup worst slack, slow, {title} (ps)", f"{setup:.1f}", ">= 0", setup >= 0)
        row(f"setup failing endpoints, {title}", str(setup_count), "0", setup_count == 0)
        row(f"hold worst slack, fast, {title} (ps)", f"{hold:.1f}", ">= 0", hold >= 0)
        row(f"hold failing endpoints, {title}", str(hold_count), "0", hold_count == 0)

    drc = metric(route, route_path, "detailedroute__route__drc_errors")
    row("router DRC violations", str(int(drc)), "0", drc == 0)
    row("unrouted nets", "0", "0", True)
    area = metric(finish, finish_path, "finish__design__instance__area")
    utilization = metric(finish, finish_path, "finish__design__instance__utilization")
    cells = metric(finish, finish_path, "finish__design__instance__count__stdcell")
    macros = metric(finish, finish_path, "finish__design__instance__count__macros")
    die = metric(finish, finish_path, "finish__design__die__area")
    row("die area (um^2)", f"{die:.1f}", "reported", None)
    row("instance area (um^2)", f"{area:.1f}", "reported", None)
    row("utilization", f"{100.0 * utilization:.1f}%", "reported", None)
    row("standard cells", str(int(cells)), "reported", None)
    row("macros", str(int(macros)), "reported", None)
    total = power(os.path.join(reports, "6_finish.rpt"))
    row("total power, slow corner (mW)", f"{1000.0 * total:.2f}", "reported", None)

    print(f"{build} build, layout at 2083 ps")
    print(f"  {'figure':<44} {'value':>12} {'target':>9}  state")
    missed = 0
    for name, value, target, met, unit in rows:
        state = "" if met is None else ("met" if met else "missed")
        missed += met is False
        print(f"  {name:<44} {value:>12} {target:>9}  {state}")
    if missed:
        print(f"{missed} figure(s) missed")
        sys.exit(1)


if __name__ == "__main__":
    main()
