#!/usr/bin/env python3
"""Layout sign-off check"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr-check: FAIL {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def section(text, name, path):
    match = re.search(rf"^== {name}\n(.*?)(?=^== )", text, re.M | re.S)
    if not match:
        fail(f"no '{name}' section in {path}")
    return match.group(1)


def number(text, pattern, path):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"no line matching '{pattern}' in {path}")
    return match.group(1)


def main():
    if len(sys.argv) != 3:
        fail("usage: check_pnr.py WORK_HOME PLATFORM/NICKNAME/VARIANT")
    work = Path(sys.argv[1])
    dirs = sys.argv[2]
    logs = work / "logs" / dirs
    reports = work / "reports" / dirs
    failures = []

    # Read the router's last violation count
    route_log = logs / "5_2_route.log"
    counts = re.findall(r"Number of violations = (\d+)", read(route_log))
    if not counts:
        fail(f"no violation count in {route_log}")
    drc = int(counts[-1])
    print(f"pnr-check: router DRC violations {drc}")
    if drc != 0:
        failures.append(f"{drc} router DRC violations")

    # Count the placed cells other than fill and tap cells
    report_log = logs / "6_report.log"
    usage = re.search(r"Cell type report:.*?^\s+Total\s+(\d+)", read(report_log), re.M | re.S)
    if not usage:
        fail(f"no cell type report in {report_log}")
    physical = sum(int(count) for count in re.findall(
        r"^\s+(?:Fill|Tap) cell\s+(\d+)", usage.group(0), re.M))
    print(f"pnr-check: {int(usage.group(1)) - physical} cells placed, not counting fill and tap")

    # Read the sign-off report
    signoff = reports / "7_signoff.rpt"
    text = read(signoff)
    if not re.search(r"^== end$", text, re.M):
        fail(f"{signoff} is incomplete")

    insertion = number(text, r"^insertion delay WC, BC: (.+) ps$", signoff)
    print(f"pnr-check: virtual clock latency WC, BC {insertion} ps")

    slack = section(text, "slack", signoff)
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            value = number(slack, rf"^{corner} {kind} (\S+)$", signoff)
            print(f"pnr-check: {corner} {kind} slack {value} ps")
            if value == "none":
                failures.append(f"no constrained {kind} path at {corner}")
            elif value.startswith("-"):
                # A slack rounded to -0.0 in the report is still negative
                failures.append(f"negative {kind} slack at {corner} ({value} ps)")

    # A block without asynchronous flops has no reset check to make
    reset = section(text, "reset", signoff)
    for corner in CORNERS:
        for kind in ("recovery", "removal"):
            value, count = number(reset, rf"^{corner} {kind} (\S+ \d+)$", signoff).split()
            print(f"pnr-check: {corner} {kind} slack {value} ps over {count} endpoints")
            if value.startswith("-"):
                failures.append(f"negative {kind} slack at {corner} ({value} ps)")

    ports = section(text, "ports", signoff)
    checked = int(number(ports, r"^ports checked (\d+)$", signoff))
    missing = int(number(ports, r"^port delays missing (\d+)$", signoff))
    print(f"pnr-check: {checked} ports, {missing} minimum or maximum delays missing")
    if checked == 0 or missing != 0:
        failures.append(f"{missing} port delays missing of {checked} ports")

    routing = section(text, "routing", signoff)
    nets = int(number(routing, r"^nets checked (\d+)$", signoff))
    unrouted = int(number(routing, r"^nets unrouted (\d+)$", signoff))
    print(f"pnr-check: {nets} nets, {unrouted} unrouted")
    if nets == 0 or unrouted != 0:
        failures.append(f"{unrouted} unrouted nets of {nets}")

    taps = section(text, "taps", signoff)
    rows = int(number(taps, r"^rows checked (\d+)$", signoff))
    bare = int(number(taps, r"^rows without tap (\d+)$", signoff))
    print(f"pnr-check: {rows} rows, {bare} without a tap cell")
    if rows == 0 or bare != 0:
        failures.append(f"{bare} rows without a tap cell of {rows}")

    # Sum run time and take the peak memory over every step
    seconds = 0.0
    peak_kb = 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        for elapsed, peak in re.findall(
            r"Elapsed time: ([\d:.]+).*?Peak memory: (\d+)KB", read(log)
        ):
            fields = [float(field) for field in elapsed.split(":")]
            seconds += sum(value * 60**power for power, value in enumerate(reversed(fields)))
            peak_kb = max(peak_kb, int(peak))
    # The flow logs peak memory in KiB, and every figure of the project is in GB (10^9 bytes)
    print(f"pnr-check: flow time {seconds / 60:.1f} min, peak memory {peak_kb * 1024 / 1e9:.2f} GB")

    if failures:
        for item in failures:
            print(f"pnr-check: FAIL {item}")
        sys.exit(1)
    print(f"pnr-check: PASS {dirs}")


if __name__ == "__main__":
    main()
