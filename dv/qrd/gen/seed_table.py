#!/usr/bin/env python3
"""Print the seed table of the inverse square root, or check a copy of it."""

import argparse
import math
import re
import sys

FIRST = 16
COUNT = 48
WIDTH = 18
PER_LINE = 8


def seeds():
    return [round(2 ** 19 / math.sqrt(index + 0.5)) for index in range(FIRST, FIRST + COUNT)]


def table_text():
    values = list(reversed(seeds()))
    lines = []
    for start in range(0, COUNT, PER_LINE):
        chunk = ", ".join(f"{WIDTH}'d{value}" for value in values[start:start + PER_LINE])
        lines.append(f"    {chunk}{',' if start + PER_LINE < COUNT else ''}")
    body = "\n".join(lines)
    return (f"  localparam logic [SEED_COUNT-1:0][RSQ_W-1:0] RSQ_SEED = {{\n{body}\n  }};")


def table_in(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"RSQ_SEED\s*=\s*\{([^}]*)\}", text)
    if not match:
        raise ValueError(f"{path}: no RSQ_SEED table")
    body = match.group(1)
    values = re.findall(r"(\d+)'d(\d+)", body)
    leftover = re.sub(r"(\d+)'d(\d+)|[,\s]", "", body)
    if leftover:
        raise ValueError(f"{path}: unparsed text in RSQ_SEED: {leftover[:40]}")
    widths = {int(width) for width, _ in values}
    if widths != {WIDTH}:
        raise ValueError(f"{path}: RSQ_SEED entries are not {WIDTH} bits wide")
    return [int(value) for _, value in values]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", metavar="FILE", help="compare the RSQ_SEED table of FILE with the formula")
    args = parser.parse_args(argv)
    if not args.check:
        print(table_text())
        return 0
    try:
        found = table_in(args.check)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    expected = list(reversed(seeds()))
    if len(found) != COUNT:
        print(f"error: {args.check}: RSQ_SEED has {len(found)} entries, expected {COUNT}", file=sys.stderr)
        return 1
    wrong = [(COUNT - 1 - position + FIRST, value, want)
             for position, (value, want) in enumerate(zip(found, expected)) if value != want]
    for index, value, want in wrong:
        print(f"error: SEED({index}) is {value}, expected {want}", file=sys.stderr)
    if wrong:
        return 1
    print(f"{args.check}: RSQ_SEED matches the formula ({COUNT} entries)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
