#!/usr/bin/env python3
"""Figures of one layout run, read from the flow's reports, logs and metrics."""

import json
import os
import re
import sys

HEADINGS = re.compile(r"^(\S+ group \S+|\s+Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")
END_LINE = re.compile(r"^\S+.*\s(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)( \((VIOLATED|MET)\))?$")
TIME_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .*Peak memory: (\d+)KB\.$", re.MULTILINE)
ERROR_LINE = re.compile(
    r"^(\[ERROR |Error|ERROR|error:|Command terminated by signal|Command exited with non-zero status"
    r"|Segmentation fault|Killed|terminate called|make(\[\d+\])?: \*\*\*)"
)

EXIT_MISSED = 1
EXIT_UNREADABLE = 2
EXIT_INCOMPLETE = 3

# flow stages in order: log stem, result that marks it done, title, metrics shown
STAGES = (
    ("1_1_yosys_canonicalize", None, "netlist import", ()),
    ("1_2_yosys", "1_2_yosys.v", "netlist copy", ()),
    ("1_synth", "1_synth.odb", "netlist read", ()),
    ("2_1_floorplan", "2_1_floorplan.odb", "floorplan", (
        ("design__die__area", "die area", "{:.1f} um^2"),
        ("design__core__area", "core area", "{:.1f} um^2"),
        ("design__instance__count__stdcell", "standard cells", "{:.0f}"),
        ("design__instance__count__macros", "macros", "{:.0f}"),
        ("design__instance__utilization", "utilization", "{:.1%}"),
        ("timing__setup__ws", "setup worst slack", "{:.1f} ps"),
    )),
    ("2_2_floorplan_macro", "2_2_floorplan_macro.odb", "macro placement", ()),
    ("2_3_floorplan_tapcell", "2_3_floorplan_tapcell.odb", "tap cells", ()),
    ("2_4_floorplan_pdn", "2_4_floorplan_pdn.odb", "power grid", ()),
    ("3_1_place_gp_skip_io", "3_1_place_gp_skip_io.odb", "global placement before pins", ()),
    ("3_2_place_iop", "3_2_place_iop.odb", "pin placement", ()),
    ("3_3_place_gp", "3_3_place_gp.odb", "global placement", (
        ("route__wirelength__estimated", "estimated wire length", "{:.1f} um"),
        ("timing__setup__ws", "setup worst slack", "{:.1f} ps"),
    )),
    ("3_4_place_resized", "3_4_place_resized.odb", "resizing", (
        ("design__instance__count__stdcell", "standard cells", "{:.0f}"),
        ("design__instance__utilization", "utilization", "{:.1%}"),
        ("timing__setup__ws", "setup worst slack", "{:.1f} ps"),
        ("timing__setup__tns", "setup total negative slack", "{:.1f} ps"),
    )),
    ("3_5_place_dp", "3_5_place_dp.odb", "detailed placement", (
        ("design__violations", "placement violations", "{:.0f}"),
        ("timing__setup__ws", "setup worst slack", "{:.1f} ps"),
        ("timing__hold__ws", "hold worst slack", "{:.1f} ps"),
    )),
    ("4_1_cts", "4_1_cts.odb", "clock tree", (
        ("timing__setup__ws", "setup worst slack", "{:.1f} ps"),
        ("timing__hold__ws", "hold worst slack", "{:.1f} ps"),
        ("clock__skew__setup", "clock skew", "{:.1f} ps"),
    )),
    ("5_1_grt", "5_1_grt.odb", "global routing", (
        ("global_route__wirelength", "wire length", "{:.0f} um"),
        ("timing__setup__ws", "setup worst slack", "{:.1f} ps"),
        ("timing__hold__ws", "hold worst slack", "{:.1f} ps"),
        ("antenna__violating__nets", "antenna violating nets", "{:.0f}"),
    )),
    ("5_2_route", "5_2_route.odb", "detailed routing", (
        ("route__drc_errors", "router DRC violations", "{:.0f}"),
        ("route__wirelength", "wire length", "{:.0f} um"),
        ("antenna__violating__nets", "antenna violating nets", "{:.0f}"),
    )),
    ("5_3_fillcell", "5_3_fillcell.odb", "fill cells", ()),
    ("6_1_fill", "6_1_fill.odb", "metal fill", ()),
    ("6_report", "6_final.odb", "final report", (
        ("design__instance__count__stdcell", "standard cells", "{:.0f}"),
        ("timing__setup__ws", "setup worst slack", "{:.1f} ps"),
        ("timing__hold__ws", "hold worst slack", "{:.1f} ps"),
    )),
    ("6_1_merge", "6_final.gds", "GDS merge", ()),
)


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(EXIT_UNREADABLE)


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


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        fail(f"{path} does not parse: {error}")


def metric(values, path, suffix):
    """The one metric whose name ends in the suffix after its stage prefix."""
    names = [name for name in values if name == suffix or name.endswith("__" + suffix)]
    names = [name for name in names if name.count("__") == suffix.count("__") + 1 or name == suffix]
    if len(names) != 1:
        fail(f"{path} has {len(names)} metrics named {suffix}")
    value = values[names[0]]
    if not isinstance(value, (int, float)):
        fail(f"{path} metric {names[0]} is not a number: {value}")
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


def run_record(path):
    record = {}
    for line in read(path).splitlines():
        key, _, value = line.partition(" ")
        record[key] = value
    for key in ("status", "stopped_by", "seconds", "time_limit_s", "memory_limit_kb", "peak_rss_kb", "peak_process", "peak_second"):
        if key not in record:
            fail(f"{path} has no {key} line")
    try:
        for key in ("status", "seconds", "memory_limit_kb", "peak_rss_kb", "peak_second"):
            record[key] = int(record[key])
        record["time_limit_s"] = float(record["time_limit_s"])
    except ValueError:
        fail(f"{path} has a field that is not a number")
    return record


def stage_time(path, text):
    """Seconds and peak kB of a finished stage, from the timing line its log ends with."""
    match = TIME_LINE.search(text)
    if match is None:
        fail(f"{path} has no elapsed time line")
    hours, minutes, seconds, peak = match.groups()
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), int(peak)


def first_error(*texts):
    for text in texts:
        for line in text.splitlines():
            if ERROR_LINE.match(line.strip()):
                return line.strip()
    return None


def clock(seconds):
    seconds = int(round(seconds))
    return f"{seconds // 3600}:{seconds // 60 % 60:02d}:{seconds % 60:02d}"


def gigabytes(kilobytes):
    return f"{kilobytes * 1024 / 1e9:.2f} GB"


def signoff(reports, logs, results, stage_values):
    """Sign-off figures of a finished layout, as (name, value, target, met)."""
    rows = []
    route_log = read(os.path.join(logs, "5_2_route.log"))
    if "unrouted nets" in route_log:
        fail("detailed routing left unrouted nets")
    for name in ("6_final.odb", "6_final.v"):
        if not os.path.isfile(os.path.join(results, name)):
            fail(f"{name} is missing, so the layout did not finish")

    for stage, title in (("cts", "after clock tree"), ("final", "after routing")):
        for check, corner, slack, count in corner_figures(reports, stage):
            rows.append((f"{check} worst slack, {corner}, {title} (ps)", f"{slack:.1f}", ">= 0", slack >= 0))
            rows.append((f"{check} failing endpoints, {corner}, {title}", str(count), "0", count == 0))

    route, route_path = stage_values["5_2_route"]
    finish, finish_path = stage_values["6_report"]
    drc = metric(route, route_path, "route__drc_errors")
    rows.append(("router DRC violations", str(int(drc)), "0", drc == 0))
    rows.append(("unrouted nets", "0", "0", True))
    rows.append(("die area (um^2)", f"{metric(finish, finish_path, 'design__die__area'):.1f}", "reported", None))
    rows.append(("instance area (um^2)", f"{metric(finish, finish_path, 'design__instance__area'):.1f}", "reported", None))
    utilization = metric(finish, finish_path, "design__instance__utilization")
    rows.append(("utilization", f"{100.0 * utilization:.1f}%", "reported", None))
    cells = metric(finish, finish_path, "design__instance__count__stdcell")
    rows.append(("standard cells", str(int(cells)), "reported", None))
    macros = metric(finish, finish_path, "design__instance__count__macros")
    rows.append(("macros", str(int(macros)), "reported", None))
    total = power(os.path.join(reports, "6_finish.rpt"))
    rows.append(("total power, slow corner (mW)", f"{1000.0 * total:.2f}", "reported", None))
    return rows


def corner_figures(reports, stage):
    """Setup and hold at both corners written by the timing hooks of one stage."""
    figures = []
    for check in ("setup", "hold"):
        for scene, corner in (("wc", "slow"), ("bc", "fast")):
            name = os.path.join(reports, f"nks_{stage}_{check}_{scene}")
            figures.append((check, corner, worst(f"{name}.rpt"), failing(f"{name}_failing.rpt")))
    return figures


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py WORK_HOME BUILD")
    work, build = sys.argv[1], sys.argv[2]
    base = f"asap7/nks_{build}/base"
    reports = os.path.join(work, "reports", base)
    logs = os.path.join(work, "logs", base)
    results = os.path.join(work, "results", base)
    run_path = os.path.join(work, "run.txt")
    run = run_record(run_path)
    flow_log = read(os.path.join(work, "flow.log"))

    # stage states from logs and results
    done = []
    stopped = None
    stage_values = {}
    lines = []
    last_finish = None
    for stem, result, title, shown in STAGES:
        log_path = os.path.join(logs, f"{stem}.log")
        text = read(log_path) if os.path.isfile(log_path) else None
        finished = (text is not None and TIME_LINE.search(text) is not None
                    and (result is None or os.path.isfile(os.path.join(results, result))))
        if stopped is not None:
            lines.append((stem, title, "not run", "", "", ""))
        elif finished:
            seconds, peak = stage_time(log_path, text)
            last_finish = os.path.getmtime(log_path)
            done.append(title)
            figures = []
            if shown:
                json_path = os.path.join(logs, f"{stem}.json")
                values = metrics(json_path)
                stage_values[stem] = (values, json_path)
                for suffix, label, form in shown:
                    figures.append(f"{label} {form.format(metric(values, json_path, suffix))}")
            lines.append((stem, title, "done", clock(seconds), gigabytes(peak), ", ".join(figures)))
        else:
            partial_path = os.path.join(logs, f"{stem}.tmp.log")
            if text is None and os.path.isfile(partial_path):
                text = read(partial_path)
            stopped = {"stem": stem, "title": title, "log": text or "", "started": text is not None}
            # time from the end of the last finished stage to the end of the run
            since = os.path.getmtime(run_path) - last_finish if last_finish else run["seconds"]
            state = "stopped" if stopped["started"] else "not started"
            lines.append((stem, title, state, f"~{clock(max(0.0, since))}", "", ""))

    print(f"{build} build, layout at 2083 ps")
    limit = "none" if run["memory_limit_kb"] == 0 else gigabytes(run["memory_limit_kb"])
    print(f"  run: exit status {run['status']} after {clock(run['seconds'])}, time limit {clock(run['time_limit_s'])}, "
          f"memory limit {limit}")
    print(f"  peak resident memory of the run: {gigabytes(run['peak_rss_kb'])} "
          f"({run['peak_process']}, {clock(run['peak_second'])} into the run)")
    print()
    print(f"  {'stage':<24} {'title':<30} {'state':<12} {'time':>9} {'peak':>9}  figures")
    for stem, title, state, seconds, peak, figures in lines:
        print(f"  {stem:<24} {title:<30} {state:<12} {seconds:>9} {peak:>9}  {figures}".rstrip())

    if stopped is not None or run["status"] != 0:
        print()
        # corner figures of the timing hooks that ran
        for stem, stage, title in (("4_1_cts", "cts", "after clock tree"), ("6_report", "final", "after routing")):
            if stem in stage_values:
                for check, corner, slack, count in corner_figures(reports, stage):
                    print(f"  {title}: {check} {slack:.1f} ps at the {corner} corner, {count} failing endpoints")
        print(f"  incomplete: last stage completed {done[-1] if done else 'none'}", end="")
        if stopped is not None and stopped["started"]:
            print(f", stopped in {stopped['title']} ({stopped['stem']})")
        elif stopped is not None:
            print(f", stopped before {stopped['title']} ({stopped['stem']}) started")
        else:
            print(", every stage finished but the run failed")
        if run["stopped_by"] == "time":
            cause = f"time limit of {clock(run['time_limit_s'])} reached"
        elif run["stopped_by"] == "memory":
            cause = f"memory limit of {gigabytes(run['memory_limit_kb'])} passed"
        elif run["stopped_by"] == "signal":
            cause = "interrupted by a signal"
        else:
            error = first_error(stopped["log"] if stopped else "", flow_log)
            cause = f"error: {error}" if error else f"exit status {run['status']} with no error line"
        print(f"  cause: {cause}")
        sys.exit(EXIT_INCOMPLETE)

    # sign-off figures of a finished run
    rows = signoff(reports, logs, results, stage_values)
    print()
    print(f"  {'figure':<44} {'value':>12} {'target':>9}  state")
    missed = 0
    for name, value, target, met in rows:
        state = "" if met is None else ("met" if met else "missed")
        missed += met is False
        print(f"  {name:<44} {value:>12} {target:>9}  {state}".rstrip())
    if missed:
        print(f"{missed} figure(s) missed")
        sys.exit(EXIT_MISSED)


if __name__ == "__main__":
    main()
