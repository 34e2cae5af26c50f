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
STA_SLACK = re.compile(r"^worst slack (?P<kind>max|min) (?P<slack>-?[\d.]+)$")
STA_ENDPOINT = re.compile(r"^(?P<start>\S+) (?P<end>\S+) (?P<slack>-?[\d.]+)$")


def fail(message):
    print(f"synth: {message}")
    sys.exit(2)


def read_summary(path):
    if not path.is_file():
        fail(f"{path} is missing")
    fields = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        fields.setdefault(key, value)
    return fields


def read_lines(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def block(args):
    """Add up the units and esm_top of a bottom-up run."""
    top = read_summary(args.out / "esm_top" / "summary.txt")
    units = {}
    for pair in args.block.split():
        name, _, folder = pair.partition("=")
        units[name] = (Path(folder), read_summary(Path(folder) / "summary.txt"))

    # Count the places of each unit in the top
    cells_path = args.out / "esm_top" / "cells.txt"
    if not cells_path.is_file():
        fail(f"{cells_path} is missing")
    places = {}
    model_area = 0.0
    for line in cells_path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] in units and fields[0].isdigit():
            places[fields[2]] = int(fields[0])
            model_area += float(fields[1])
    for name in units:
        if name not in places:
            fail(f"esm_top places no {name}")

    # Take the unit cells out of the top's own figures, at the area of their models
    own_cells = int(top["cells"]) - sum(places.values())
    own_area = float(top["area_um2"]) - model_area
    totals = {
        "cells": own_cells + sum(places[n] * int(u["cells"]) for n, (_, u) in units.items()),
        "registers": int(top["registers"]) + sum(places[n] * int(u["registers"]) for n, (_, u) in units.items()),
        "sram_macros": int(top["sram_macros"]) + sum(places[n] * int(u["sram_macros"]) for n, (_, u) in units.items()),
        "area_um2": own_area + sum(places[n] * float(u["area_um2"]) for n, (_, u) in units.items()),
    }

    # Take each unit's own worst slack in the static timing analyzer from its model run
    unit_sta = {}
    for name, (folder, _) in units.items():
        for line in read_lines(folder / "model.log"):
            match = STA_SLACK.match(line)
            if match and match["kind"] == "max":
                unit_sta[name] = f"{float(match['slack']):.1f}"
        if name not in unit_sta:
            fail(f"{folder}/model.log gives no worst slack max")

    rows = [("unit", "places", "slack_ps", "sta_slack_ps", "cells", "registers", "macros", "area_um2",
             "wall_s", "peak_mb")]
    for name, (_, unit) in units.items():
        rows.append((name, str(places[name]), unit["estimate_slack_ps"], unit_sta[name], unit["cells"],
                     unit["registers"], unit["sram_macros"], unit["area_um2"], unit["wall_s"],
                     unit["peak_memory_mb"]))
    rows.append(("esm_top (own logic and paths between units)", "1", top["estimate_slack_ps"], "-",
                 str(own_cells), top["registers"], top["sram_macros"], f"{own_area:.1f}", top["wall_s"],
                 top["peak_memory_mb"]))
    missed = [row[0] for row in rows[1:] if float(row[2]) < 0 or (row[3] != "-" and float(row[3]) < 0)]

    # Read the worst slacks of the static timing analyzer at the top
    sta = args.out / "esm_top" / "sta"
    slacks = {}
    for line in read_lines(sta / "slack.txt"):
        match = STA_SLACK.match(line)
        if match:
            slacks[match["kind"]] = float(match["slack"])
    for kind in ("max", "min"):
        if kind not in slacks:
            fail(f"{sta}/slack.txt gives no worst slack {kind}")

    # Sort the worst path to each endpoint by where it starts and ends
    instances = set()
    for line in read_lines(args.out / "esm_top" / "netlist.v"):
        fields = line.split()
        if len(fields) >= 2 and fields[0] in units:
            instances.add(fields[1].replace("\\", ""))
    classes = {}
    for number, line in enumerate(read_lines(sta / "endpoints.txt"), 1):
        match = STA_ENDPOINT.match(line.replace("\\", ""))
        if not match:
            fail(f"{sta}/endpoints.txt:{number}: unparsed line: {line}")
        start_unit = match["start"].rpartition("/")[0] in instances
        end_unit = match["end"].rpartition("/")[0] in instances
        start_port = "/" not in match["start"]
        end_port = "/" not in match["end"]
        kind = ("unit_to_unit" if start_unit and end_unit else
                "port_to_unit" if start_port and end_unit else
                "unit_to_port" if start_unit and end_port else "top_logic")
        slack = float(match["slack"])
        if kind not in classes or slack < classes[kind][0]:
            classes[kind] = (slack, f"{match['start']} -> {match['end']}")
    if "unit_to_unit" not in classes:
        fail(f"{sta}/endpoints.txt names no path between units")
    if slacks["max"] < 0:
        missed.append("esm_top (static timing analysis)")

    summary = [f"build {args.build}"]
    summary += ["table " + " | ".join(row) for row in rows]
    summary += [
        f"total_cells {totals['cells']}",
        f"total_registers {totals['registers']}",
        f"total_sram_macros {totals['sram_macros']}",
        f"total_area_um2 {totals['area_um2']:.1f}",
        f"top_critical_path {top['critical_path']}",
    ]
    summary += [
        f"top_sta_setup_slack_ps {slacks['max']:.1f}",
        f"top_sta_hold_slack_ps {slacks['min']:.1f}",
    ]
    summary += [f"top_sta_worst_{kind} {slack:.1f} {path}" for kind, (slack, path) in sorted(classes.items())]
    summary += [
        f"clock {'missed by ' + ', '.join(missed) if missed else 'met'}",
    ]
    (args.out / "summary.txt").write_text("\n".join(summary) + "\n")
    for line in summary:
        print(f"synth: {line}")
    sys.exit(1 if missed else 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("unit")
    parser.add_argument("--macros", default="", help="names of the SRAM macro cells")
    parser.add_argument("--block", default="", help="unit=folder pairs of a bottom-up run")
    parser.add_argument("--build", default="", help="name of the build, for --block")
    args = parser.parse_args()
    if args.block:
        block(args)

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

    # Run time and peak memory of the run
    volatile = record.get("volatile", {})
    wall = volatile.get("wall_s")
    peak = volatile.get("peak_rss_mb")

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
        f"wall_s {wall if wall is not None else 'not_given'}",
        f"peak_memory_mb {peak if peak is not None else 'not_given'}",
    ]
    summary += [f"latest_path {line}" for line in latest]
    summary += [f"ideal_clock_worst {line}" for line in worst[:3]]
    (args.out / "summary.txt").write_text("\n".join(summary) + "\n")
    for line in summary:
        print(f"synth: {line}")
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
