#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")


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
            lines = None if words[1] == "*" else parse_lines(words[1], where)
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", action="append", required=True, metavar="NAME=FILE")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--missed", help="write the unhit RTL lines to this file")
    args = parser.parse_args()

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

    # lines and branches, summed over instances and run sets
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    covers = defaultdict(lambda: defaultdict(int))
    for name, points in sets:
        for point in points:
            file = point["f"]
            if point["t"] == "user":
                covers[name][(file, point["o"])] += point["count"]
                continue
            if not file.startswith(args.rtl):
                continue
            try:
                span = parse_lines(point.get("S", point["l"]), file)
            except Failure as error:
                print(f"error: {error}", file=sys.stderr)
                return 1
            span.add(int(point["l"]))
            for line in span:
                line_hits[(file, line)] += point["count"]
            if point["o"] in BRANCH_KINDS:
                key = (file, int(point["l"]), point.get("n", ""), point["o"])
                branch_hits[key] += point["count"]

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
        failures.append("no RTL lines or branches in the data")
    if line_total < args.goal:
        failures.append(f"line coverage {line_total:.1f}% is below {args.goal:g}%")
    if branch_total < args.goal:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.goal:g}%")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for file in sorted(set(missed) | set(missed_branches)):
                lines = " ".join(str(line) for line in sorted(missed[file]))
                branches = " ".join(f"{line}:{kind}" for line, kind in sorted(missed_branches[file]))
                handle.write(f"{file}\n  lines: {lines}\n  branches: {branches}\n")

    print()
    print(f"{'run set':8} {'cover point':36} {'count':>10}")
    for name, _ in sets:
        if not covers[name]:
            failures.append(f"{name}: no cover points in the data")
        for (file, label), count in sorted(covers[name].items()):
            print(f"{name:8} {label:36} {count:10}")
            if count == 0:
                failures.append(f"{name}: cover point {label} ({file}) is unhit")

    for entry in exclusions:
        if not entry["used"]:
            failures.append(f"{entry['where']}: exclusion matches no coverage point")

    for message in failures:
        print(f"error: {message}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
