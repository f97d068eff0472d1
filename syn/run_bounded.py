#!/usr/bin/env python3

import argparse
import os
import signal
import subprocess
import sys
import time

EXIT_TIME = 124
EXIT_MEMORY = 125
PAGE_KB = os.sysconf("SC_PAGE_SIZE") // 1024
interrupted = []


def scan(group):
    total = 0
    live = 0
    largest = (0, "")
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                stat = handle.read()
        except OSError:
            continue
        # the command name may hold spaces, so fields are counted after its closing parenthesis
        name = stat[stat.find("(") + 1:stat.rfind(")")]
        fields = stat[stat.rfind(")") + 2:].split()
        if int(fields[2]) != group or fields[0] == "Z":
            continue
        resident = int(fields[21]) * PAGE_KB
        live += 1
        total += resident
        largest = max(largest, (resident, name))
    return total, largest[1], live


def stop(child, group):
    for sig, grace in ((signal.SIGTERM, 30), (signal.SIGKILL, 10)):
        try:
            os.killpg(group, sig)
        except ProcessLookupError:
            return
        deadline = time.monotonic() + grace
        while time.monotonic() < deadline:
            child.poll()
            if scan(group)[2] == 0:
                return
            time.sleep(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--time", type=float, required=True, help="seconds, 0 for no limit")
    parser.add_argument("--memory-gb", type=float, required=True, help="resident GB of the group, 0 for no limit")
    parser.add_argument("--record", required=True, help="file that receives the outcome")
    parser.add_argument("--interval", type=float, default=2.0)
    parser.add_argument("command", nargs=argparse.REMAINDER)
    options = parser.parse_args()
    command = options.command[1:] if options.command[:1] == ["--"] else options.command
    if not command:
        parser.error("no command given")

    # decimal gigabytes, in the kibibytes that /proc counts
    limit_kb = int(options.memory_gb * 1e9 / 1024)
    for sig in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(sig, lambda number, frame: interrupted.append(number))
    start = time.monotonic()
    child = subprocess.Popen(command, start_new_session=True)
    group = child.pid
    cause = "none"
    peak_kb, peak_name, peak_second = 0, "", 0

    # sample until the command ends or a limit is passed
    while child.poll() is None:
        resident, name, _ = scan(group)
        elapsed = time.monotonic() - start
        if resident > peak_kb:
            peak_kb, peak_name, peak_second = resident, name, int(elapsed)
        if interrupted:
            cause = "signal"
        elif limit_kb and resident > limit_kb:
            cause = "memory"
        elif options.time and elapsed > options.time:
            cause = "time"
        if cause != "none":
            stop(child, group)
            break
        try:
            child.wait(timeout=options.interval)
        except subprocess.TimeoutExpired:
            pass

    status = child.wait()
    elapsed = time.monotonic() - start
    # a signal shows as a negative status, reported as the shell does
    if status < 0:
        status = 128 - status
    exit_status = status
    if cause == "time":
        exit_status = EXIT_TIME
    elif cause == "memory":
        exit_status = EXIT_MEMORY
    elif cause == "signal":
        exit_status = 128 + interrupted[0]

    with open(options.record, "w") as handle:
        handle.write(f"command {' '.join(command)}\n")
        handle.write(f"status {exit_status}\n")
        handle.write(f"stopped_by {cause}\n")
        handle.write(f"seconds {elapsed:.0f}\n")
        handle.write(f"time_limit_s {options.time:g}\n")
        handle.write(f"memory_limit_kb {limit_kb}\n")
        handle.write(f"peak_rss_kb {peak_kb}\n")
        handle.write(f"peak_process {peak_name or '-'}\n")
        handle.write(f"peak_second {peak_second}\n")
    sys.exit(exit_status)


if __name__ == "__main__":
    main()
