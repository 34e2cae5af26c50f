#!/usr/bin/env python3
"""Draw mutant lines with shuf and pick each one's fault from a fixed operator list."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = ("# Deliberate test bugs: each row is a one-line fault that make mutants applies to a copy of the tree, "
          "never to the product, to show that its test fails.\n")
HEADER += "id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("control", r"(?<![<>=!])<(?![<=])", "<="),
    ("control", r"(?<![<>=!-])>(?![>=])", ">="),
    ("control", r"\bif \(", "if (!"),
    ("data", r"(?<![+])\+(?![+:])", "-"),
    ("data", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("data", r">>>", ">>"),
    ("data", r"\^", "&"),
    ("data", r"(?<![&])&(?![&])", "|"),
    ("data", r"~(?=[\w(])", ""),
]

# Units and the test that is meant to catch their faults
UNITS = {
    "regs": ("rtl/regs", "regs_full_s1"),
    "sched": ("rtl/sched", "sched_backlog"),
    "ingest": ("rtl/slice/esm_ingest", "ingest_unit"),
    "fft": ("rtl/slice/esm_fft", "fft_sizes_c1"),
    "demap": ("rtl/slice/esm_demap", "demap_unit"),
    "chest": ("rtl/slice/esm_chest", "chest_unit"),
    "mf": ("rtl/slice/esm_mf", "mf_unit"),
    "comb": ("rtl/core/esm_comb", "comb_random_s1"),
    "ldl": ("rtl/core/esm_ldl", "ldl_band_s1"),
    "det": ("rtl/core/esm_det", "det_random_s1"),
    "cal": ("rtl/core/esm_cal", "cal_basic_s1"),
    "calacc": (("rtl/slice/esm_calacc", "rtl/slice/esm_rbslice"), "calacc_unit"),
    "export": (("rtl/core/esm_export", "rtl/core/esm_rbmux"), "export_basic"),
    "sinr": ("rtl/core/esm_sinr", "sinr_basic_s1"),
}

SKIP = re.compile(r"^\s*(//|`|for\b|end\b|module\b|endmodule|input\b|output\b|wire\b|reg\b|localparam\b|parameter\b|genvar\b|\.|\)|\();?")


# Constant assignments (reset values, defaults) and reset conditions make faults that say
# little about the tests, so they are not drawn
RESET = re.compile(r"^\s*if \(!rst_n\)")
CONSTANT = re.compile(r"^\s*[\w\[\]:+*.]+\s*<?=\s*(\{+[^,]*\{1'b[01]\}\}+|\d*'[bdh][0-9a-fA-F_]+|1'b[01]);\s*$")


def unit_files(prefixes):
    files = []
    for prefix in ([prefixes] if isinstance(prefixes, str) else prefixes):
        base = ROOT / prefix
        if base.is_dir():
            files += sorted(base.glob("*.v"))
        else:
            files += sorted(base.parent.glob(base.name + "*.v"))
    return files


def candidates(units):
    rows = []
    for unit, (prefix, test) in UNITS.items():
        if units and unit not in units:
            continue
        for path in unit_files(prefix):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or RESET.match(text) or CONSTANT.match(text) or not text.strip():
                    continue
                for kind, pattern, replacement in OPERATORS:
                    if re.search(pattern, text):
                        rows.append(f"{unit}\t{path.relative_to(ROOT)}\t{number}\t{test}")
                        break
    return rows


CONTROL_NAME = re.compile(r"valid|ready|state|count|first|last|busy|pending|flag|enable|_en\b|bank|ptr|pointer|"
                          r"wait|open|active|done|credit|phase|slot|sym|prb|part|region|kind|sel|drop|event|evt_|"
                          r"status|irq|commit|swap|clear|quiet|flush|tag|mask|window|grant|req")


def kind_of(text):
    # A line is control when it decides (condition) or sets a control register
    target = text.split("<=")[0] if "<=" in text else text.split("=")[0]
    if re.search(r"\bif \(|\?|==|!=|&&|\|\|", text) or CONTROL_NAME.search(target):
        return "control"
    return "data"


def fault(text):
    for kind, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return kind_of(text), re.sub(pattern, replacement, text, count=1)
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="estragon")
    parser.add_argument("--units", help="comma-separated units to draw from (default: every unit)")
    arguments = parser.parse_args()
    units = set(arguments.units.split(",")) if arguments.units else set()
    unknown = units - set(UNITS)
    if unknown:
        sys.exit(f"draw: unknown units {', '.join(sorted(unknown))}")

    table_lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")] \
        if TABLE.exists() else []
    existing = table_lines[1:]
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    pool = [row for row in candidates(units) if tuple(row.split("\t")[1:3]) not in taken]
    seed_file = ROOT / "build" / "mutants" / "seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes((arguments.seed * 4096).encode())
    print(f"draw: {len(pool)} candidate lines, {len(existing)} rows already drawn")
    drawn = subprocess.run(["shuf", f"--random-source={seed_file}"], input="\n".join(pool) + "\n",
                           capture_output=True, text=True, check=True).stdout.splitlines()

    # Take half control and half data faults, spread over the units in draw order
    want = {"control": arguments.count // 2, "data": arguments.count - arguments.count // 2}
    rows = []
    for entry in drawn:
        unit, file, number, test = entry.split("\t")
        text = (ROOT / file).read_text().splitlines()[int(number) - 1]
        kind, new = fault(text)
        if kind is None or want[kind] == 0:
            continue
        want[kind] -= 1
        rows.append((unit, file, number, kind, text.strip(), new.strip(), test))
        if not any(want.values()):
            break
    if any(want.values()):
        sys.exit(f"draw: not enough candidate lines, still wanted {want}")

    with open(TABLE, "a" if existing else "w") as table:
        if not existing:
            table.write(HEADER)
        first = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
        for index, row in enumerate(rows, first):
            table.write(f"M{index:02d}\t" + "\t".join(row) + "\tdrawn\n")
    print(f"draw: {len(rows)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
