#!/usr/bin/env python3
"""Split a top netlist into its own cells and the unit instances around them."""

import argparse
import json
import re
import sys
from pathlib import Path

PLAIN = re.compile(r"^[A-Za-z_][A-Za-z0-9_$]*$")
CONSTANTS = {"0": "1'b0", "1": "1'b1", "x": "1'bx", "z": "1'bz"}


def fail(message):
    print(f"own_logic: {message}", file=sys.stderr)
    sys.exit(2)


def identifier(name):
    return name if PLAIN.match(name) else f"\\{name} "


def plain_name(text):
    return re.sub(r"_+", "_", re.sub(r"[^A-Za-z0-9_]", "_", text)).strip("_")


def bit_name(name, bits, index):
    return name if len(bits) == 1 else f"{name}[{index}]"


def expression(bits, names):
    # Write a bus as a concatenation, its highest bit first
    parts = [CONSTANTS.get(bit) if isinstance(bit, str) else names[bit] for bit in reversed(bits)]
    if any(part is None for part in parts):
        fail(f"unknown bit value in {bits}")
    return parts[0] if len(parts) == 1 else "{ " + ", ".join(parts) + " }"


def declaration(kind, name, bits):
    width = f"[{len(bits) - 1}:0] " if len(bits) > 1 else ""
    return f"  {kind} {width}{identifier(name)};"


def instance(cell_type, cell_name, connections, names):
    lines = [f"  {identifier(cell_type)} {identifier(cell_name)} ("]
    pins = [f"    .{identifier(pin)}({expression(bits, names)})" for pin, bits in connections.items()]
    lines.append(",\n".join(pins))
    lines.append("  );")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="the top netlist as JSON")
    parser.add_argument("top")
    parser.add_argument("--boxes", required=True, help="unit modules, kept outside")
    parser.add_argument("--module", required=True, help="name of the module of own cells")
    parser.add_argument("--own", required=True, help="Verilog of the own cells")
    parser.add_argument("--wrapper", required=True, help="Verilog of the top around them")
    args = parser.parse_args()

    design = json.loads(Path(args.netlist).read_text())
    if args.top not in design["modules"]:
        fail(f"no module {args.top} in {args.netlist}")
    top = design["modules"][args.top]
    boxes = set(args.boxes.split())

    # Sort the cells into unit instances and own cells
    own_cells, box_cells = {}, {}
    for name, cell in top["cells"].items():
        if cell["type"] in boxes:
            box_cells[name] = cell
        elif set(cell.get("port_directions", {})) == set(cell["connections"]):
            own_cells[name] = cell
        else:
            fail(f"cell {name} of {cell['type']} is neither a unit nor a known cell")
    if not own_cells:
        fail(f"{args.top} has no cells of its own")

    # Name each net by a port bit of the top where it is one
    top_names = {}
    port_bits = []
    for port, entry in top["ports"].items():
        for index, bit in enumerate(entry["bits"]):
            name = bit_name(port, entry["bits"], index)
            port_bits.append((entry["direction"], name, bit))
            if isinstance(bit, int) and (bit not in top_names or entry["direction"] == "input"):
                top_names[bit] = name

    # Find the nets that own cells drive and read, and the unit pins on each
    driven, read, box_pins = set(), set(), {}
    for cell in own_cells.values():
        for pin, bits in cell["connections"].items():
            target = driven if cell["port_directions"][pin] == "output" else read
            target.update(bit for bit in bits if isinstance(bit, int))
    for name, cell in box_cells.items():
        for pin, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                if isinstance(bit, int):
                    box_pins.setdefault(bit, []).append(
                        (name, bit_name(pin, bits, index)))

    # Give the own module a port for each net that leaves its cells
    own_nets = driven | read
    outside = set(top_names) | set(box_pins)
    used = set()
    own_names, own_ports = {}, []
    for bit in sorted(own_nets):
        if bit not in outside:
            continue
        if bit in top_names:
            name = plain_name(top_names[bit])
        else:
            # Name a net of several units by their common pin
            cell_name, pin = sorted(box_pins[bit])[0]
            if len(box_pins[bit]) > 1 and len({pin for _, pin in box_pins[bit]}) == 1:
                cell_name = "units"
            name = plain_name(f"{cell_name}_{pin}")
        if name in used:
            name = f"{name}_{bit}"
        used.add(name)
        own_names[bit] = name
        own_ports.append(("output" if bit in driven else "input", name, bit))
    for bit in sorted(own_nets - outside):
        own_names[bit] = f"n{bit}"
        if own_names[bit] in used:
            fail(f"net name n{bit} is taken by a port")

    # Write the own cells as a module of their own
    lines = [f"module {identifier(args.module)} ("]
    lines.append(",\n".join(f"    {identifier(name)}" for _, name, _ in own_ports))
    lines.append(");")
    lines += [f"  {direction} {identifier(name)};" for direction, name, _ in own_ports]
    lines += [f"  wire {own_names[bit]};" for bit in sorted(own_nets - outside)]
    for name, cell in own_cells.items():
        lines += instance(cell["type"], name, cell["connections"], own_names)
    lines.append("endmodule")
    Path(args.own).write_text("\n".join(lines) + "\n")

    # Write the top with the unit instances and one instance of the own module
    names = dict(top_names)
    for cell in box_cells.values():
        for bits in cell["connections"].values():
            for bit in bits:
                if isinstance(bit, int) and bit not in names:
                    names[bit] = f"n{bit}"
    for bit in own_nets:
        names.setdefault(bit, f"n{bit}")
    inner = sorted(bit for bit, name in names.items() if bit not in top_names)
    lines = [f"module {identifier(args.top)} ("]
    lines.append(",\n".join(f"    {identifier(port)}" for port in top["ports"]))
    lines.append(");")
    lines += [declaration(entry["direction"], port, entry["bits"])
              for port, entry in top["ports"].items()]
    lines += [f"  wire {names[bit]};" for bit in inner]
    for direction, name, bit in port_bits:
        if direction == "output" and names.get(bit) != name:
            lines.append(f"  assign {name} = {expression([bit], names)};")
    for name, cell in box_cells.items():
        lines += instance(cell["type"], name, cell["connections"], names)
    own_connections = {name: [bit] for _, name, bit in own_ports}
    lines += instance(args.module, "u_own", own_connections, names)
    lines.append("endmodule")
    Path(args.wrapper).write_text("\n".join(lines) + "\n")

    inputs = sum(1 for direction, _, _ in own_ports if direction == "input")
    print(f"own_logic: {args.top}: {len(own_cells)} own cells, {len(box_cells)} unit instances, "
          f"{inputs} inputs and {len(own_ports) - inputs} outputs of {args.module}", file=sys.stderr)


if __name__ == "__main__":
    main()
