#!/usr/bin/env python3
"""Plant each fault of the table in a copy of the RTL and check that its proof fails."""

import argparse
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def plant(row, number, work, sby):
    copy = work / f"{number:02d}"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(ROOT / "formal", copy / "formal")

    target = copy / "rtl" / row["file"]
    text = target.read_text()
    if text.count(row["old"]) != 1:
        return "not planted", f"old text found {text.count(row['old'])} times"
    target.write_text(text.replace(row["old"], row["new"]))

    unit, _, task = row["job"].partition("-")
    command = [sby, "-f", "-d", str(copy / "run"), f"{unit}.sby"]
    if task:
        command.append(task)
    with open(copy / "run.log", "w") as log:
        subprocess.run(command, cwd=copy / "formal", stdout=log, stderr=subprocess.STDOUT)

    status_file = copy / "run" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    # only a counterexample counts, because an undecided proof shows nothing
    return ("caught" if status == "FAIL" else "missed"), status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--sby", default="sby")
    args = parser.parse_args()

    args.work.mkdir(parents=True, exist_ok=True)
    with open(args.table, newline="") as table:
        rows = list(csv.DictReader(table, delimiter="\t"))

    caught = 0
    for number, row in enumerate(rows, start=1):
        verdict, detail = plant(row, number, args.work.resolve(), args.sby)
        caught += verdict == "caught"
        print(f"fault {number} ({row['group']}, {row['job']}): {verdict} ({detail})", flush=True)

    print(f"faults: {caught} passed, {len(rows) - caught} failed")
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
