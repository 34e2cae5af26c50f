#!/usr/bin/env python3
"""Check that the register include file, the C header and the SV package agree."""

import re
import sys

VH = "rtl/include/esm_regmap.vh"
HEADER = "sw/esm_regs.h"
PACKAGE = "dv/tb/esm_regs_pkg.sv"

LOCALPARAM = re.compile(r"\s*localparam (integer|\[(\d+):0\]) (\w+) = ([^;]+);")
DEFINE = re.compile(r"#define (\w+) (\S+)")


def verilog_value(text):
    """Value and width of a Verilog literal or integer."""
    match = re.fullmatch(r"(\d+)'([hdb])([0-9A-Fa-f_]+)", text)
    if match:
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base])
        if value >= 1 << int(width):
            raise ValueError(f"{text} does not fit its width")
        return value
    return int(text)


def c_value(text):
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", text)
    if not match:
        raise ValueError(f"unparsed C value {text}")
    return int(match.group(1), 0)


def parse(path, kind):
    values = {}
    errors = []
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        if not stripped:
            continue
        if kind == "c":
            if re.fullmatch(r"/\* .* \*/", stripped) or stripped in (
                "#ifndef ESM_REGS_H",
                "#define ESM_REGS_H",
                "#endif",
            ):
                continue
            match = DEFINE.fullmatch(stripped)
            if match and match.group(1).startswith("ESM_"):
                name = match.group(1)[len("ESM_"):]
                value = c_value(match.group(2))
            else:
                errors.append(f"{path}:{number}: unparsed line: {line}")
                continue
        else:
            if stripped.startswith("//"):
                continue
            if kind == "sv" and stripped in ("package esm_regs_pkg;", "endpackage"):
                continue
            match = LOCALPARAM.fullmatch(line)
            if not match:
                errors.append(f"{path}:{number}: unparsed line: {line}")
                continue
            name = match.group(3)
            value = verilog_value(match.group(4))
            if match.group(2) is not None and value >= 1 << (int(match.group(2)) + 1):
                errors.append(f"{path}:{number}: {name} does not fit its range")
        if name in values:
            errors.append(f"{path}:{number}: {name} defined twice")
        values[name] = value
    return values, errors


def main():
    print("check_regmap: parsing the three register map files")
    include, errors = parse(VH, "vh")
    header, header_errors = parse(HEADER, "c")
    package, package_errors = parse(PACKAGE, "sv")
    errors += header_errors + package_errors
    print(f"check_regmap: {len(include)} names in {VH}, {len(header)} in {HEADER}, "
          f"{len(package)} in {PACKAGE}")
    for other_name, other in ((HEADER, header), (PACKAGE, package)):
        for name in sorted(set(include) - set(other)):
            errors.append(f"{other_name}: {name} is missing")
        for name in sorted(set(other) - set(include)):
            errors.append(f"{other_name}: {name} is not in {VH}")
        for name in sorted(set(include) & set(other)):
            if include[name] != other[name]:
                errors.append(f"{other_name}: {name} = {other[name]:#x}, "
                              f"{VH} has {include[name]:#x}")
    # Offsets of the control block and counters must be distinct
    addresses = {}
    for name, value in include.items():
        if name.startswith("REG_CNT_") and not name.endswith(("_BASE", "_SINGLES", "_BIT")) or (
            name in ("REG_ID", "REG_BANK_STATUS", "REG_BANK_CMD", "REG_COMMIT_STATUS",
                     "REG_COMMIT_FAILS", "REG_STATUS", "REG_IRQ_MASK", "REG_DP_CTRL",
                     "REG_CNT_CLEAR", "REG_CAL_CTRL", "REG_EXPORT_CTRL", "REG_EXPORT_BASE")):
            if value in addresses:
                errors.append(f"{VH}: {name} and {addresses[value]} share {value:#x}")
            addresses[value] = name
    for error in errors:
        print("check_regmap: ERROR " + error)
    if errors:
        print(f"check_regmap: FAIL, {len(errors)} errors")
        return 1
    print(f"check_regmap: PASS, {len(include)} names agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
