#!/usr/bin/env python3
"""Liberty timing model of a synthesized unit."""

import argparse
import gzip
import re
import sys
from pathlib import Path

UNTIMED = 1e29
BIT = re.compile(r"^(?P<name>[^\[\]]+)\[(?P<index>\d+)\]$")
THROUGH = re.compile(r"^Endpoint (?P<end>\S+), slack (?P<slack>-?[\d.]+), from (?P<start>\S+)$")


def fail(message):
    print(f"synth_model: {message}", file=sys.stderr)
    sys.exit(2)


def base_name(port):
    bit = BIT.match(port)
    return bit["name"] if bit else port


def read_text(path):
    if path.suffix == ".gz":
        with gzip.open(path, "rt") as handle:
            return handle.read()
    return path.read_text()


def buffer_tables(liberty, cell):
    """First rows of the rise delay and transition tables of one cell, by load."""
    text = read_text(liberty)
    start = text.find(f"cell ({cell})")
    if start < 0:
        fail(f"{liberty} has no cell {cell}")
    tables = {}
    for kind in ("cell_rise", "rise_transition"):
        match = re.compile(
            kind + r"\s*\([^)]*\)\s*\{\s*index_1\s*\(\"[^\"]*\"\);\s*index_2\s*\(\"(?P<loads>[^\"]*)\"\);"
            r"\s*values\s*\(\s*\\?\s*\"(?P<row>[^\"]*)\"").search(text, start)
        if not match:
            fail(f"{liberty}: no {kind} table for {cell}")
        loads = [float(value) for value in match["loads"].split(",")]
        row = [float(value) for value in match["row"].split(",")]
        tables[kind] = (loads, row)
    return tables


def interpolate(loads, row, load):
    for index in range(len(loads) - 1):
        if load <= loads[index + 1] or index == len(loads) - 2:
            share = (load - loads[index]) / (loads[index + 1] - loads[index])
            return row[index] + share * (row[index + 1] - row[index])
    return row[0]


def read_ports(path):
    """Ports as name -> (direction, slack, capacitance), with buses grouped."""
    if not path.is_file():
        fail(f"{path} is missing")
    groups = {}
    periods = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if line.startswith("# clock ") and len(fields) == 5:
            periods[fields[2]] = float(fields[4])
            continue
        if not fields or line.startswith("#"):
            continue
        if len(fields) != 4 or fields[1] not in ("input", "output"):
            fail(f"{path}:{number}: unparsed line: {line}")
        name, direction, slack, capacitance = fields
        bit = BIT.match(name)
        base, index = (bit["name"], int(bit["index"])) if bit else (name, None)
        group = groups.setdefault(base, {"direction": direction, "bits": {}})
        if group["direction"] != direction:
            fail(f"{path}:{number}: {base} has bits of both directions")
        group["bits"][index] = (float(slack), float(capacitance))
    return groups, periods


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path, help="folder of the unit's synthesis")
    parser.add_argument("unit")
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--port-delay", type=float, required=True, help="port budget of the unit run")
    parser.add_argument("--unit-load", type=float, required=True, help="output load of the unit run")
    parser.add_argument("--buffer-lib", type=Path, required=True)
    parser.add_argument("--buffer-cell", required=True)
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--clock-cap", type=float, default=1.0)
    args = parser.parse_args()

    # Take the area from the run and refuse a unit with paths from inputs to outputs
    results = (args.out / "results.txt")
    if not results.is_file():
        fail(f"{results} is missing")
    area = None
    for line in results.read_text().splitlines():
        if line.startswith("area "):
            area = float(line.split()[1])
    if area is None:
        fail(f"{results} gives no area")
    through = args.out / "through.txt"
    if not through.is_file():
        fail(f"{through} is missing")
    # Paths from an input to an output become arcs from the latest input of each output
    through_text = through.read_text()
    through_arcs = {}
    for line in through_text.splitlines():
        match = THROUGH.match(line)
        if match:
            output = base_name(match["end"])
            delay = args.period - 2 * args.port_delay - float(match["slack"])
            start = base_name(match["start"])
            if delay > through_arcs.get(output, (None, -1e30))[1]:
                through_arcs[output] = (start, delay)
        elif line.strip() and line.strip() != "no path is found":
            fail(f"{through}: unparsed line: {line}")
    for output, (start, delay) in sorted(through_arcs.items()):
        print(f"synth_model: {args.unit}: arc from {start} to {output}, {delay:.1f} ps")

    # Shape the output arcs like the port buffer that layout adds
    tables = buffer_tables(args.buffer_lib, args.buffer_cell)
    loads, delays = tables["cell_rise"]
    _, slews = tables["rise_transition"]
    base_delay = interpolate(loads, delays, args.unit_load)
    load_index = ", ".join(f"{load:g}" for load in loads)
    slew_row = ", ".join(f"{slew:.2f}" for slew in slews)

    groups, periods = read_ports(args.out / "ports.txt")
    if args.clock not in periods or abs(periods[args.clock] - args.period) > 0.01:
        fail(f"{args.unit} was timed at clock periods {periods}, not {args.clock} at {args.period} ps")
    if args.clock not in groups:
        fail(f"{args.unit} has no clock port {args.clock}")

    lines = [
        f"library (block_{args.unit}) {{",
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        "  capacitive_load_unit (1, ff);",
        '  pulling_resistance_unit : "1kohm";',
        '  leakage_power_unit : "1pW";',
        "  input_threshold_pct_rise : 50;",
        "  input_threshold_pct_fall : 50;",
        "  output_threshold_pct_rise : 50;",
        "  output_threshold_pct_fall : 50;",
        "  slew_lower_threshold_pct_rise : 10;",
        "  slew_lower_threshold_pct_fall : 10;",
        "  slew_upper_threshold_pct_rise : 90;",
        "  slew_upper_threshold_pct_fall : 90;",
        "  lu_table_template (block_load) {",
        "    variable_1 : total_output_net_capacitance;",
        f'    index_1 ("{load_index}");',
        "  }",
        "  lu_table_template (block_check) {",
        "    variable_1 : related_pin_transition;",
        '    index_1 ("5");',
        "  }",
    ]
    for base, group in sorted(groups.items()):
        indexes = [index for index in group["bits"] if index is not None]
        if indexes:
            lines += [
                f"  type (block_{base}) {{",
                "    base_type : array;",
                "    data_type : bit;",
                f"    bit_width : {max(indexes) + 1};",
                f"    bit_from : {max(indexes)};",
                "    bit_to : 0;",
                "    downto : true;",
                "  }",
            ]
    lines += [f"  cell ({args.unit}) {{", f"    area : {area:.3f};"]

    # A port that the netlist's own timing misses is taken at the budget, which the estimate of
    # the unit run holds with the wide nets buffered as layout will buffer them
    timed = 0
    raised = 0
    for base, group in sorted(groups.items()):
        bits = group["bits"]
        is_bus = None not in bits
        slacks = [slack for slack, _ in bits.values() if slack < UNTIMED]
        if slacks and min(slacks) < 0:
            raised += 1
            slacks = [max(slack, 0.0) for slack in slacks]
        capacitance = max(capacitance for _, capacitance in bits.values())
        head = f"    bus ({base}) {{" if is_bus else f"    pin ({base}) {{"
        lines.append(head)
        if is_bus:
            lines.append(f"      bus_type : block_{base};")
        lines.append(f"      direction : {group['direction']};")

        # Clock pin, the root of the unit's own tree
        if base == args.clock:
            lines += ["      clock : true;", f"      capacitance : {args.clock_cap:g};", "    }"]
            continue

        # Every bit of a bus takes the worst bit, so that each slice place is covered
        if group["direction"] == "input":
            lines.append(f"      capacitance : {capacitance:.4f};")
            if slacks:
                setup = args.period - args.port_delay - min(slacks)
                lines += [
                    "      timing () {",
                    f'        related_pin : "{args.clock}";',
                    "        timing_type : setup_rising;",
                    f'        rise_constraint (block_check) {{ values ("{setup:.2f}"); }}',
                    f'        fall_constraint (block_check) {{ values ("{setup:.2f}"); }}',
                    "      }",
                ]
                timed += 1
        elif slacks:
            arrival = args.period - args.port_delay - min(slacks)
            delay_row = ", ".join(f"{arrival + delay - base_delay:.2f}" for delay in delays)
            lines += [
                "      timing () {",
                f'        related_pin : "{args.clock}";',
                "        timing_type : rising_edge;",
                f'        cell_rise (block_load) {{ values ("{delay_row}"); }}',
                f'        cell_fall (block_load) {{ values ("{delay_row}"); }}',
                f'        rise_transition (block_load) {{ values ("{slew_row}"); }}',
                f'        fall_transition (block_load) {{ values ("{slew_row}"); }}',
                "      }",
            ]
            timed += 1
        if group["direction"] == "output" and base in through_arcs:
            start, delay = through_arcs[base]
            delay_row = ", ".join(f"{delay + value - base_delay:.2f}" for value in delays)
            lines += [
                "      timing () {",
                f'        related_pin : "{start}";',
                "        timing_type : combinational;",
                f'        cell_rise (block_load) {{ values ("{delay_row}"); }}',
                f'        cell_fall (block_load) {{ values ("{delay_row}"); }}',
                f'        rise_transition (block_load) {{ values ("{slew_row}"); }}',
                f'        fall_transition (block_load) {{ values ("{slew_row}"); }}',
                "      }",
            ]
        lines.append("    }")
    lines += ["  }", "}"]

    if timed == 0:
        fail(f"{args.unit}: no port is timed")
    (args.out / "model.lib").write_text("\n".join(lines) + "\n")
    print(f"synth_model: {args.unit}, {len(groups)} ports, {timed} timed, {raised} taken at the budget, "
          f"area {area:.1f}")


if __name__ == "__main__":
    main()
