#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)


class Failure(Exception):
    pass


def parse_lines(text, where):
    lines = set()
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part.strip())
        if not match:
            raise Failure(f"{where}: cannot read line range '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_data(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = RECORD.match(line)
            if not match:
                raise Failure(f"{path}:{number}: unparsed coverage line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise Failure(f"{path}:{number}: coverage point without '{key}'")
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        raise Failure(f"{path}: no coverage points")
    return points


# Lines may also be named by the RTL text, so that an entry survives edits
# above it: function:NAME takes that function from its header to endfunction,
# and text:STRING every line that holds STRING once blanks are removed.
def source_lines(file, spec, where):
    kind, _, name = spec.partition(":")
    if kind not in ("function", "text") or not name:
        return parse_lines(spec, where)
    try:
        text = Path(file).read_text(encoding="utf-8").splitlines()
    except OSError as error:
        raise Failure(f"{where}: {error}")
    lines = set()
    if kind == "function":
        header = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
        first = next((number for number, line in enumerate(text, 1) if header.search(line)), None)
        if first is not None:
            last = next((number for number, line in enumerate(text, 1)
                         if number > first and re.match(r"^\s*endfunction\b", line)), None)
            if last is None:
                raise Failure(f"{where}: function {name} has no endfunction in {file}")
            lines.update(range(first, last + 1))
    else:
        lines.update(number for number, line in enumerate(text, 1) if name in "".join(line.split()))
    if not lines:
        raise Failure(f"{where}: {spec} names no line of {file}")
    return lines


def read_exclusions(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 3)
            where = f"{path}:{number}"
            if len(words) < 4 or words[2] not in ("line", "branch", "all"):
                raise Failure(f"{where}: expected FILE LINES KIND REASON")
            if len(words[3].split()) < 3:
                raise Failure(f"{where}: the reason must be a sentence")
            lines = None if words[1] == "*" else source_lines(words[0], words[1], where)
            entries.append({"file": words[0], "lines": lines, "kind": words[2], "where": where, "used": False})
    return entries


def excluded(entries, file, lines, kind):
    for entry in entries:
        if entry["file"] != file or entry["kind"] not in (kind, "all"):
            continue
        if entry["lines"] is None or lines & entry["lines"]:
            entry["used"] = True
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def in_scope(file, args):
    return file.startswith(args.rtl) and not any(file.startswith(prefix) for prefix in args.skip)


def tally(exclusions, line_hits, branch_hits):
    table = defaultdict(lambda: [0, 0, 0, 0])
    missed = defaultdict(list)
    for (file, line), count in line_hits.items():
        if excluded(exclusions, file, {line}, "line"):
            continue
        table[file][1] += 1
        if count:
            table[file][0] += 1
        else:
            missed[file].append(line)
    missed_branches = defaultdict(list)
    for (file, line, _, kind), count in branch_hits.items():
        if excluded(exclusions, file, {line}, "branch"):
            continue
        table[file][3] += 1
        if count:
            table[file][2] += 1
        else:
            missed_branches[file].append((line, kind))
    return table, missed, missed_branches


def print_table(table, goal, title):
    failures = []
    where = f"{title}: " if title else ""
    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    for file in sorted(table):
        row = table[file]
        total = [a + b for a, b in zip(total, row)]
        print(f"{file:34} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}% "
              f"{row[2]:5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':34} {total[0]:5}/{total[1]:<5} {line_total:5.1f}% "
          f"{total[2]:5}/{total[3]:<5} {branch_total:5.1f}%")
    if total[1] == 0 or total[3] == 0:
        failures.append(f"{where}no RTL lines or branches in the data")
    if line_total < goal:
        failures.append(f"{where}line coverage {line_total:.1f}% is below {goal:g}%")
    if branch_total < goal:
        failures.append(f"{where}branch coverage {branch_total:.1f}% is below {goal:g}%")
    return failures


def write_missed(path, missed, missed_branches):
    with open(path, "w", encoding="utf-8") as handle:
        for file in sorted(set(missed) | set(missed_branches)):
            lines = " ".join(str(line) for line in sorted(missed[file]))
            branches = " ".join(f"{line}:{kind}" for line, kind in sorted(missed_branches[file]))
            handle.write(f"{file}\n  lines: {lines}\n  branches: {branches}\n")


# A run passed when every line of the list for this build and the Verilator
# model has a zero status and a closing line, and has left its data after the
# model and the list last changed. Lines marked x are known failures, so their
# data are left out. The data files of the passing lines are printed.
def check_run(args):
    model = Path(args.model)
    logs = Path(args.logs)
    runs = Path(args.runs)
    if not model.is_file():
        raise Failure(f"{model} is missing")
    built = max(model.stat().st_mtime, Path(args.tests).stat().st_mtime)
    expected = []
    known = set()
    with open(args.tests, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 4:
                raise Failure(f"{args.tests}:{number}: expected BUILD SIMS TEST SEED")
            build, sims, test, seed = words[:4]
            if build != args.check_run or "v" not in sims:
                continue
            name = f"{number}-{test}-{seed}"
            if "x" in sims:
                known.add(name)
                continue
            expected.append(name)
            status = logs / f"{name}.status"
            log = logs / f"{name}.log"
            data = runs / f"{name}.dat"
            if not status.is_file() or status.stat().st_mtime < built:
                raise Failure(f"{name} has no status from a run of the current model and list in {logs}")
            if status.read_text(encoding="utf-8").strip() != "0":
                raise Failure(f"{name} did not pass (see {log})")
            text = log.read_text(encoding="latin-1") if log.is_file() else ""
            if not re.search(r" [0-9]+ passed, 0 failed$", text, re.M):
                raise Failure(f"{name} has no passing closing line in {log}")
            if not data.is_file() or data.stat().st_mtime < built:
                raise Failure(f"{name} left no coverage data of the current model and list in {runs}")
    if not expected:
        raise Failure(f"{args.tests} selects no Verilator line for {args.check_run}")
    extra = sorted(path.stem for path in runs.glob("*.dat") if path.stem not in set(expected) | known)
    if extra:
        raise Failure(f"{runs} holds data of runs outside the list: {' '.join(extra)}")
    for name in expected:
        print(runs / f"{name}.dat")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", action="append", metavar="NAME=FILE")
    parser.add_argument("--exclusions")
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--skip", action="append", default=[], metavar="PREFIX",
                        help="leave out RTL files whose path starts with PREFIX")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--per-set", action="store_true",
                        help="report and hold to the goal every run set as well as their union")
    parser.add_argument("--missed", help="write the unhit RTL lines to this file")
    parser.add_argument("--cover-source", action="append", default=[], metavar="FILE",
                        help="every cover point declared in FILE must be in the data of some run set")
    parser.add_argument("--check-run", metavar="BUILD",
                        help="only check that the test list passed for BUILD and left its data")
    parser.add_argument("--tests", help="test list, with --check-run")
    parser.add_argument("--logs", help="log folder of the run, with --check-run")
    parser.add_argument("--runs", help="coverage data folder of the run, with --check-run")
    parser.add_argument("--model", help="Verilator model of the run, with --check-run")
    args = parser.parse_args()

    if args.check_run:
        if not (args.tests and args.logs and args.runs and args.model):
            parser.error("--check-run needs --tests, --logs, --runs and --model")
        try:
            return check_run(args)
        except (Failure, OSError) as error:
            print(f"error: {args.check_run}: {error}", file=sys.stderr)
            return 1
    if not args.data or not args.exclusions:
        parser.error("--data and --exclusions are required")

    failures = []
    try:
        exclusions = read_exclusions(args.exclusions)
        sets = []
        for item in args.data:
            name, _, path = item.partition("=")
            sets.append((name, read_data(path)))
    except (Failure, OSError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    # lines and branches, summed over instances, per run set
    line_hits = {}
    branch_hits = {}
    covers = defaultdict(lambda: defaultdict(int))
    for name, points in sets:
        line_hits[name] = defaultdict(int)
        branch_hits[name] = defaultdict(int)
        for point in points:
            file = point["f"]
            if point["t"] == "user":
                covers[name][(file, point["o"])] += point["count"]
                continue
            if not in_scope(file, args):
                continue
            try:
                span = parse_lines(point.get("S", point["l"]), file)
            except Failure as error:
                print(f"error: {error}", file=sys.stderr)
                return 1
            span.add(int(point["l"]))
            for line in span:
                line_hits[name][(file, line)] += point["count"]
            if point["o"] in BRANCH_KINDS:
                key = (file, int(point["l"]), point.get("n", ""), point["o"])
                branch_hits[name][key] += point["count"]

    # the union of all run sets, and each set on its own where asked
    union_lines = defaultdict(int)
    union_branches = defaultdict(int)
    for name, _ in sets:
        for key, count in line_hits[name].items():
            union_lines[key] += count
        for key, count in branch_hits[name].items():
            union_branches[key] += count
    reports = [(name, line_hits[name], branch_hits[name]) for name, _ in sets] if args.per_set else []
    reports.append(("all" if args.per_set else None, union_lines, union_branches))

    for index, (title, lines_of, branches_of) in enumerate(reports):
        table, missed, missed_branches = tally(exclusions, lines_of, branches_of)
        if index:
            print()
        if title:
            print(f"{title}:")
        failures += print_table(table, args.goal, title)
        if title in (None, "all") and args.missed:
            write_missed(args.missed, missed, missed_branches)

    print()
    width = max([8] + [len(name) for name, _ in sets])
    print(f"{'run set':{width}} {'cover point':36} {'count':>10}")
    for name, _ in sets:
        if not covers[name]:
            failures.append(f"{name}: no cover points in the data")
        for (file, label), count in sorted(covers[name].items()):
            print(f"{name:{width}} {label:36} {count:10}")
            if count == 0:
                failures.append(f"{name}: cover point {label} ({file}) is unhit")

    # a point missing from every run set was never built into a model
    built = {(os.path.normpath(file), label) for name, _ in sets for file, label in covers[name]}
    for source in args.cover_source:
        try:
            text = Path(source).read_text(encoding="utf-8")
        except OSError as error:
            print(f"error: {error}", file=sys.stderr)
            return 1
        labels = COVER_LABEL.findall(text)
        if not labels:
            failures.append(f"{source}: no cover points declared")
        for label in labels:
            if (os.path.normpath(source), label) not in built:
                failures.append(f"{source}: cover point {label} is in no run set")

    for entry in exclusions:
        if in_scope(entry["file"], args) and not entry["used"]:
            failures.append(f"{entry['where']}: exclusion matches no coverage point")

    for message in failures:
        print(f"error: {message}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
