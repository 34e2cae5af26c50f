#!/usr/bin/env python3
"""Size a square die for a gate netlist from its cell area, port count and macro sizes."""

import argparse
import gzip
import math
import re
import sys
from pathlib import Path

CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
AREA = re.compile(r"^\s*area\s*:\s*([\d.eE+-]+)")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);")
INSTANCE = re.compile(r"^\s*([\w$]+)\s+(\\\S+|[\w$.\[\]]+)\s*\(")
LEF_MACRO = re.compile(r"^\s*MACRO\s+(\S+)")
LEF_SIZE = re.compile(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)")


def fail(message):
    print(f"floorplan: {message}", file=sys.stderr)
    sys.exit(2)


def read_areas(paths):
    areas = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        with opener(path, "rt") as handle:
            for line in handle:
                match = CELL.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = AREA.match(line)
                if match and cell and cell not in areas:
                    areas[cell] = float(match.group(1))
    return areas


def read_sizes(paths):
    sizes = {}
    for path in paths:
        macro = None
        for line in Path(path).read_text().splitlines():
            match = LEF_MACRO.match(line)
            if match:
                macro = match.group(1)
                continue
            match = LEF_SIZE.match(line)
            if match and macro:
                sizes[macro] = (float(match.group(1)), float(match.group(2)))
                macro = None
        if macro:
            fail(f"no SIZE for macro {macro} in {path}")
    return sizes


def read_netlist(path, top, areas):
    # Read the ports of every module and the masters of its instances
    ports = {}
    instances = {}
    module = None
    for line in Path(path).read_text().splitlines():
        if line.startswith("module "):
            module = line.split()[1].split("(")[0]
            ports[module] = 0
            instances[module] = []
            continue
        if module is None:
            continue
        if line.startswith("endmodule"):
            module = None
            continue
        match = PORT.match(line)
        if match:
            width = 1
            if match.group(2) is not None:
                width = abs(int(match.group(2)) - int(match.group(3))) + 1
            ports[module] += width * len(match.group(4).split(","))
            continue
        match = INSTANCE.match(line)
        if match and match.group(1) not in ("assign", "wire", "module"):
            instances[module].append(match.group(1))
    if top not in instances:
        return 0, 0.0, set(), set()

    # Add up the cells of the top, through the modules that synthesis kept
    missing = set()
    masters = set()
    totals = {}

    def module_area(name, path):
        if name in totals:
            return totals[name]
        if name in path:
            fail(f"module {name} instantiates itself")
        area = 0.0
        for master in instances[name]:
            if master in areas:
                area += areas[master]
                masters.add(master)
            elif master in instances:
                area += module_area(master, path + (name,))
            else:
                missing.add(master)
                masters.add(master)
        totals[name] = area
        return area

    area = module_area(top, ())
    return ports[top], area, missing, masters


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--lef", action="append", default=[], help="LEF of a macro")
    parser.add_argument("--halo", type=float, default=2.0, help="um kept clear around a macro")
    parser.add_argument("--utilization", type=float, default=0.4)
    parser.add_argument("--pin-pitch", type=float, default=0.048, help="um per pin on an edge")
    parser.add_argument("--margin", type=float, default=2.0, help="um between die and core")
    args = parser.parse_args()

    # Sum the cell area and count the port bits
    areas = read_areas(args.lib)
    port_bits, area, missing, masters = read_netlist(args.netlist, args.top, areas)
    if missing:
        fail(f"no Liberty area for {' '.join(sorted(missing)[:5])}")
    if area <= 0 or port_bits == 0:
        fail(f"no cells or no ports of {args.top} in {args.netlist}")

    # Take the larger of the side for the area and the side for the pins
    area_side = math.sqrt(area / args.utilization)
    pin_side = 1.25 * port_bits * args.pin_pitch / 4 + 2 * args.margin
    core_side = max(area_side, pin_side - 2 * args.margin)

    # Fit the longest side of every macro with its halo on both sides
    sizes = read_sizes(args.lef)
    macro_side = max((max(sizes[master]) for master in masters if master in sizes), default=0.0)
    core_side = max(core_side, macro_side + 2 * args.halo)
    core_side = math.ceil(core_side)
    die_side = core_side + 2 * args.margin
    print(f"floorplan: {args.top} {area:.1f} um2 of cells, {port_bits} port bits, "
          f"longest macro side {macro_side:g} um, core {core_side} um square", file=sys.stderr)
    margin = args.margin
    print(f"DIE_AREA='0 0 {die_side:g} {die_side:g}' "
          f"CORE_AREA='{margin:g} {margin:g} {core_side + margin:g} {core_side + margin:g}'")


if __name__ == "__main__":
    main()
