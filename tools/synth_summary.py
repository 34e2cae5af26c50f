#!/usr/bin/env python3
"""Summarize one synthesis run from its run record and reports."""

import argparse
import json
import re
import sys
from pathlib import Path

ESTIMATE = re.compile(
    r"(?P<cells>\d+) cells, (?P<registers>\d+) of them registers, area (?P<area>[\d.]+); "
    r"the clock of (?P<period>\d+) ps is (?P<rest>.*)"
)
SPARE = re.compile(r"met with (?P<spare>-?[\d.]+) ps to spare")
HEADROOM = re.compile(r"a build for speed would have some (?P<headroom>\d+) ps to spare")
# A path inside a module that is built apart is named with its module
CRITICAL = re.compile(r"the latest path runs from (?P<start>\S+) to (?P<end>\S+?)(?: in module (?P<module>\S+))?[;,]")
LATEST = re.compile(r"^Path from (?P<start>\S+) to (?P<end>\S+): .*slack (?P<slack>-?[\d.]+)$")
MISS = re.compile(r"missed by (?P<miss>[\d.]+) ps")


def fail(message):
    print(f"synth: {message}")
    sys.exit(2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("unit")
    parser.add_argument("--macros", default="", help="names of the SRAM macro cells")
    args = parser.parse_args()

    # Check that the run came to its end
    record_path = args.out / "run.json"
    if not record_path.is_file():
        fail(f"{record_path} is missing")
    record = json.loads(record_path.read_text())
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        reasons = "; ".join(str(r.get("detail", r)) for r in record.get("reasons", []))
        fail(f"{args.unit}: the run ended as {record.get('end')} ({reasons})")

    # Read the layout estimate
    native = record.get("native", "")
    match = ESTIMATE.search(native)
    if not match:
        fail(f"{args.unit}: unparsed estimate line: {native}")
    spare = SPARE.search(match["rest"])
    miss = MISS.search(match["rest"])
    if spare:
        estimate_slack = float(spare["spare"])
    elif miss:
        estimate_slack = -float(miss["miss"])
    else:
        fail(f"{args.unit}: the estimate gives no slack: {native}")

    # Read the timing report under ideal clocks
    results = {}
    results_path = args.out / "results.txt"
    if not results_path.is_file():
        fail(f"{results_path} is missing")
    for line in results_path.read_text().splitlines():
        for key in ("cells", "registers", "area", "worst slack"):
            if line.startswith(key + " "):
                results[key] = line[len(key) + 1:].strip()
    try:
        ideal_slack = float(results["worst slack"])
    except (KeyError, ValueError):
        fail(f"{args.unit}: {results_path} has no timed worst slack")

    # Name the latest paths of the estimate and the worst ends under ideal clocks
    estimate_path = args.out / "estimate.txt"
    endpoints_path = args.out / "endpoints.txt"
    for path in (estimate_path, endpoints_path):
        if not path.is_file():
            fail(f"{path} is missing")
    latest = []
    for line in estimate_path.read_text().splitlines():
        path_match = LATEST.match(line)
        if path_match:
            latest.append(f"{path_match['start']} -> {path_match['end']}, slack {float(path_match['slack']):.1f}")
    if not latest:
        fail(f"{args.unit}: {estimate_path} names no path")
    worst = [line for line in endpoints_path.read_text().splitlines() if line.startswith("Endpoint")]

    # Read the guess of the spare time of a build for speed, where it is given
    log_path = args.out / "synth.log"
    log_text = log_path.read_text() if log_path.is_file() else ""
    headroom = HEADROOM.search(log_text)
    critical = CRITICAL.search(log_text)
    if not critical:
        fail(f"{args.unit}: {log_path} names no latest path")

    # Count the SRAM macros in the cell usage
    cells_path = args.out / "cells.txt"
    if not cells_path.is_file():
        fail(f"{cells_path} is missing")
    macro_names = set(args.macros.split())
    # Modules that are built apart have sections of their own; the section
    # of the top module, where there is one, counts the whole design
    macros = 0
    section = 0
    for line in cells_path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] in macro_names and fields[0].isdigit():
            section += int(fields[0])
        elif "Chip area for top module" in line:
            macros = section
            break
        elif "Chip area for module" in line:
            macros += section
            section = 0
    else:
        macros += section

    met = estimate_slack >= 0
    summary = [
        f"unit {args.unit}",
        f"period_ps {match['period']}",
        f"estimate_slack_ps {estimate_slack:.1f}",
        f"ideal_clock_slack_ps {ideal_slack:.1f}",
        f"cells {match['cells']}",
        f"registers {match['registers']}",
        f"area_um2 {match['area']}",
        f"sram_macros {macros}",
        f"speed_build_spare_ps {headroom['headroom'] if headroom else 'not_given'}",
        f"clock {'met' if met else 'missed'}",
        f"critical_path {critical['start']} -> {critical['end']}"
        + (f" in {critical['module']}" if critical["module"] else ""),
    ]
    summary += [f"latest_path {line}" for line in latest]
    summary += [f"ideal_clock_worst {line}" for line in worst[:3]]
    (args.out / "summary.txt").write_text("\n".join(summary) + "\n")
    for line in summary:
        print(f"synth: {line}")
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
