#!/usr/bin/env python3
"""Print the layout figures of each unit and fail on a missing or failed check."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECK_LINE = re.compile(r"^(\w+) (.+)$")
SLACK_LINE = re.compile(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)\s*$")
TIME_LINE = re.compile(r"^(\w+) ([\d.]+) s (\d+) KB$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_checks(path):
    checks = {}
    for line in read(path).splitlines():
        match = CHECK_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        key, value = match.groups()
        if key in ("open", "halo"):
            continue
        checks[key] = value
    for key in ("signal_nets", "open_nets", "cells", "macros", "core_um", "macro_gap_um",
                "halo_faults") + tuple(f"port_clock_{corner}" for corner in CORNERS):
        if key not in checks:
            raise ReportError(f"{path}: no {key} line")
    for corner in CORNERS:
        latency = checks[f"port_clock_{corner}"].split()
        if len(latency) != 2:
            raise ReportError(f"{path}: cannot parse the port clock of {corner}")
        checks[f"port_clock_{corner}"] = [float(value) for value in latency]
    return checks


def read_slack(path):
    slacks = []
    for line in read(path).splitlines():
        if "slack (" in line:
            match = SLACK_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line.strip()}'")
            slacks.append(float(match.group(1)))
    if not slacks:
        raise ReportError(f"{path}: no path with a slack")
    return min(slacks)


def read_drc(reports, logs):
    metrics = json.loads(read(logs / "5_2_route.json"))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{logs / '5_2_route.json'}: no {key}")
    listed = read(reports / "5_route_drc.rpt").count("violation type")
    return max(int(metrics[key]), listed)


def read_times(path):
    times = {}
    for line in read(path).splitlines():
        if line.startswith("Command exited"):
            continue
        match = TIME_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        times[match.group(1)] = (float(match.group(2)), int(match.group(3)))
    for step in ("synthesis", "layout", "equivalence"):
        if step not in times:
            raise ReportError(f"{path}: no {step} time")
    return times


def read_equivalence(path):
    for line in read(path).splitlines():
        if line.startswith("equivalence exit "):
            return int(line.split()[-1])
    raise ReportError(f"{path}: no equivalence line")


def unit_figures(out):
    tag = out.name
    reports = out / "flow" / "reports" / "asap7" / tag / "base"
    logs = out / "flow" / "logs" / "asap7" / tag / "base"
    checks = read_checks(reports / "layout_checks.rpt")
    figures = {
        "unit": tag,
        "cells": int(checks["cells"]),
        "macros": int(checks["macros"]),
        "core": checks["core_um"],
        "nets": int(checks["signal_nets"]),
        "open": int(checks["open_nets"]),
        "halo": int(checks["halo_faults"]),
        "gap": checks["macro_gap_um"],
        "drc": read_drc(reports, logs),
        "equivalence": read_equivalence(out / "status.txt"),
        "times": read_times(out / "times.txt"),
        "port_clock": {corner: checks[f"port_clock_{corner}"] for corner in CORNERS},
    }
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            figures[f"{kind}_{corner}"] = read_slack(reports / f"layout_{kind}_{corner}.rpt")
    return figures


def misses(figures):
    found = []
    if figures["open"]:
        found.append(f"{figures['open']} open nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} router DRC violations")
    if figures["halo"]:
        found.append(f"{figures['halo']} logic cells inside a macro halo")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures[f"{kind}_{corner}"]
            if slack < 0:
                found.append(f"{kind} slack {slack:.1f} ps at {corner}")
    if figures["equivalence"] != 0:
        found.append(f"equivalence exit {figures['equivalence']}")
    return found


def main():
    if len(sys.argv) < 2:
        print("report: name the layout folders")
        return 2
    header = (f"{'unit':34} {'cells':>8} {'macros':>6} {'core um':>15} {'open':>4} {'drc':>4} "
              f"{'halo':>4} {'gap um':>6} {'setup WC':>8} {'setup BC':>8} {'hold WC':>8} {'hold BC':>8} "
              f"{'eq':>3} {'layout':>8} {'peak':>7}")
    print(header)
    status = 0
    for folder in sys.argv[1:]:
        out = Path(folder)
        try:
            figures = unit_figures(out)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"{out.name:34} report error: {error}")
            status = 1
            continue
        layout_seconds, layout_kb = figures["times"]["layout"]
        core = " x ".join(figures["core"].split())
        print(f"{figures['unit']:34} {figures['cells']:>8} {figures['macros']:>6} {core:>15} "
              f"{figures['open']:>4} {figures['drc']:>4} {figures['halo']:>4} {figures['gap']:>6} "
              f"{figures['setup_WC']:>8.1f} {figures['setup_BC']:>8.1f} "
              f"{figures['hold_WC']:>8.1f} {figures['hold_BC']:>8.1f} "
              f"{figures['equivalence']:>3} {layout_seconds / 60:>6.1f} m "
              f"{layout_kb / 1048576:>5.1f} G")
        clocks = ", ".join(f"{corner} {figures['port_clock'][corner][0]:.1f} to "
                           f"{figures['port_clock'][corner][1]:.1f} ps" for corner in CORNERS)
        print(f"{'':34} port clock: {clocks}")
        for miss in misses(figures):
            print(f"{'':34} miss: {miss}")
            status = 1
    print("report: " + ("every layout passes its checks" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
