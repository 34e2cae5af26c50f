#!/usr/bin/env python3
"""Prove that a mutant row cannot change its module's outputs."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants" / "prove"

# Prove these rows with the Yosys equiv passes on the flattened module instead of eqy, because
# eqy starts one Yosys run per partition, thousands of them for esm_sinr_engine, although the
# row leaves nearly every cell as it was.
EQUIV_ROWS = {"M39"}


def file_list(name):
    includes, files = [], []
    for line in (ROOT / name).read_text().splitlines():
        line = line.strip()
        if line.startswith("+incdir+"):
            includes.append(line[len("+incdir+"):])
        elif line.endswith(".v"):
            files.append(line)
    return includes, files


def read_script(includes, files, blackboxes, top, defer=False):
    flags = " ".join(f"-I {ROOT / path}" for path in includes)
    lines = [f"read_verilog -lib {flags} {ROOT / path}" for path in blackboxes]
    lines += [f"read_verilog {'-defer ' if defer else ''}{flags} {path}" for path in files]
    lines += [f"hierarchy -check -top {top}", "proc -norom", "opt_clean", "memory_map", "opt_clean"]
    return "\n".join(lines) + "\n"


def equiv_script(includes, gold, gate, blackboxes, top):
    script = read_script(includes, gold, blackboxes, top, defer=True)
    script += f"flatten\nrename {top} gold\ndesign -stash gold\n"

    # Keep the gate design loaded, so that the black boxes come with their port directions
    script += read_script(includes, gate, blackboxes, top, defer=True)
    script += f"flatten\nrename {top} gate\ndesign -copy-from gold -as gold gold\n"

    # Pair the signals and black boxes of equal name and prove every pair. A paired black box
    # compares its inputs and shares its outputs. One without a partner stays free in the
    # induction, which only makes it harder to pass.
    script += "equiv_make gold gate equiv\nhierarchy -check -top equiv\nasync2sync\nequiv_struct\n"
    script += "equiv_simple\nequiv_induct -ignore-unknown-cells\nequiv_status -assert\n"
    return script


def run_eqy(row, work, config, top, jobs):
    print(f"prove: {row['id']}: running eqy, log in {work.relative_to(ROOT)}/eqy.log", flush=True)
    with open(work / "eqy.log", "w") as log:
        status = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(config)], cwd=work,
                                stdout=log, stderr=subprocess.STDOUT).returncode
    text = (work / "eqy.log").read_text()
    if status == 0 and "Successfully proved designs equivalent" in text:
        print(f"prove: {row['id']}: PASS, eqy proved {top} equivalent")
        return 0
    for line in text.splitlines()[-15:]:
        print(f"prove: {line}")
    print(f"prove: {row['id']}: FAIL, eqy exit status {status} and no proof")
    return 1


def run_equiv(row, work, script, top):
    print(f"prove: {row['id']}: running the Yosys equiv passes, log in {work.relative_to(ROOT)}/equiv.log",
          flush=True)
    (work / "equiv.ys").write_text(script)
    status = subprocess.run(["yosys", "-ql", "equiv.log", "equiv.ys"], cwd=work,
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
    text = (work / "equiv.log").read_text()
    counts = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    proven = int(counts[-1][0]) if counts else 0
    if status == 0 and counts and counts[-1][1] == "0" and proven > 0 \
            and "Equivalence successfully proven!" in text:
        print(f"prove: {row['id']}: PASS, all {proven} signal pairs of {top} proved equal")
        return 0
    unproven = sorted({line.strip() for line in text.splitlines() if line.strip().startswith("Unproven $equiv")})
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    for line in unproven[:15] + (errors or text.splitlines()[-5:]):
        print(f"prove: {line}")
    print(f"prove: {row['id']}: FAIL, yosys exit status {status} and no proof")
    return 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row id, for example M39")
    parser.add_argument("--top", help="module to compare (default: the module named after the row's file)")
    parser.add_argument("--box", default="rtl/common/esm_ram_1r1w.v,rtl/common/esm_ram_sp.v",
                        help="unchanged files whose modules are compared as black boxes")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="parallel eqy jobs")
    parser.add_argument("--method", choices=("eqy", "equiv"),
                        help="proof method (default: equiv for the rows in EQUIV_ROWS, eqy for the others)")
    parser.add_argument("--new", help="faulty text to use in place of the row's, for checking that a "
                        "non-equivalent change fails")
    arguments = parser.parse_args()

    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    names = lines[0].split("\t")
    rows = {fields[0]: dict(zip(names, fields)) for fields in (line.split("\t") for line in lines[1:] if line)}
    if arguments.row not in rows:
        sys.exit(f"prove: no row {arguments.row} in {TABLE.relative_to(ROOT)}")
    row = rows[arguments.row]
    top = arguments.top or Path(row["file"]).stem
    method = arguments.method or ("equiv" if row["id"] in EQUIV_ROWS else "eqy")
    new = row["new"] if arguments.new is None else arguments.new

    # Write the mutated copy of the row's file
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    matches = [index for index, line in enumerate(source) if line.strip() == row["old"]]
    if len(matches) != 1:
        sys.exit(f"prove: {row['id']}: the line of the row is not unique in {row['file']}")
    print(f"prove: {row['id']}: {row['file']}:{matches[0] + 1}, top {top}, method {method}")
    if new != row["new"]:
        print(f"prove: {row['id']}: faulty text replaced by {new}")
    source[matches[0]] = source[matches[0]].replace(row["old"], new, 1)
    mutated = work / Path(row["file"]).name
    mutated.write_text("".join(source))

    # Compare the original and the mutated module with every other file shared
    includes, files = file_list("rtl/esm_full.f")
    _, blackboxes = file_list("rtl/macros_bb.f")
    # Keep the RAM wrappers as black boxes, because the tools split their flop arrays into
    # thousands of partitions. They are the same in both designs, and the row must not touch them.
    boxed = [path for path in arguments.box.split(",") if path]
    if row["file"] in boxed:
        sys.exit(f"prove: {row['id']}: the row's file cannot be a black box")
    blackboxes += boxed
    files = [path for path in files if not path.startswith("rtl/common/macros/") and path not in boxed]
    gold = [str(ROOT / path) for path in files]
    gate = [str(mutated) if path == row["file"] else str(ROOT / path) for path in files]
    if method == "equiv":
        return run_equiv(row, work, equiv_script(includes, gold, gate, blackboxes, top), top)
    config = work / f"{row['id']}.eqy"
    config.write_text("[gold]\n" + read_script(includes, gold, blackboxes, top)
                      + "\n[gate]\n" + read_script(includes, gate, blackboxes, top)
                      + "\n[strategy sat]\nuse sat\ndepth 5\n"
                      + "\n[strategy sby]\nuse sby\ndepth 5\nengine smtbmc\n")
    return run_eqy(row, work, config, top, arguments.jobs)


if __name__ == "__main__":
    sys.exit(main())
