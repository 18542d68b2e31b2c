#!/usr/bin/env python3
"""Run one gate step under a time and memory limit"""

import argparse
import os
import resource
import signal
import subprocess
import sys
import time

PAGE_KB = os.sysconf("SC_PAGE_SIZE") // 1024
EXIT_TIMEOUT = 124
EXIT_MEMORY = 125


def available_mb():
    with open("/proc/meminfo", encoding="ascii") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) // 1024
    return 0


def session_rss_kb(session):
    """Return the summed and the largest resident memory of the processes in a session"""
    total = 0
    largest = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="ascii", errors="replace") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        # Fields after the name start at state, so session is index 3 and rss index 21
        if int(fields[3]) == session:
            rss = int(fields[21]) * PAGE_KB
            total += rss
            largest = max(largest, rss)
    return total, largest


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", required=True)
    parser.add_argument("--timeout", type=int, required=True)
    parser.add_argument("--floor-mb", type=int, required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        sys.exit("run_limited: no command")

    # Start the step in its own session so that every process it starts is counted
    start = time.monotonic()
    with open(args.log, "w", encoding="utf-8") as log:
        child = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                 start_new_session=True)
    peak_kb = 0
    largest_kb = 0
    lowest_mb = available_mb()
    verdict = None
    while child.poll() is None:
        total_kb, process_kb = session_rss_kb(child.pid)
        peak_kb = max(peak_kb, total_kb)
        largest_kb = max(largest_kb, process_kb)
        free_mb = available_mb()
        lowest_mb = min(lowest_mb, free_mb)
        elapsed = time.monotonic() - start

        # Stop the whole session before the machine runs out of memory
        if free_mb < args.floor_mb:
            verdict = EXIT_MEMORY
        elif elapsed > args.timeout:
            verdict = EXIT_TIMEOUT
        if verdict:
            os.killpg(child.pid, signal.SIGKILL)
            child.wait()
            break
        time.sleep(0.5 if elapsed < 10 else 2)

    # Take the largest single process too, which a short step can reach between samples
    code = verdict or child.returncode
    elapsed = time.monotonic() - start
    largest_kb = max(largest_kb, resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss)
    peak_kb = max(peak_kb, largest_kb)
    print(f"== gate {args.label}: {elapsed:.0f} s, peak {peak_kb / 1048576:.2f} GB "
          f"(largest process {largest_kb / 1048576:.2f} GB), "
          f"lowest available {lowest_mb / 1024:.1f} GB, exit {code}")
    if verdict == EXIT_MEMORY:
        print(f"== gate {args.label}: stopped with {peak_kb / 1048576:.2f} GB in use, because "
              f"less than {args.floor_mb} MB of memory was left")
    elif verdict == EXIT_TIMEOUT:
        print(f"== gate {args.label}: stopped after {args.timeout} s")
    return code if code >= 0 else 128 - code


if __name__ == "__main__":
    sys.exit(main())
