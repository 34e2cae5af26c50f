#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the tests that run under Verilator, and the test
plan's cover points over the top-level tests and the unit tests with a cover file that ran."""

import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TEST_LIST = ROOT / "dv" / "tests.list"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
OUT_DIR = ROOT / "build" / "coverage"
COVER_POINTS = ROOT / "dv" / "coverage" / "cover_points.txt"
DESIGN_PREFIX = "rtl/"


def test_lines():
    # Name and command of every test line, without comments and job pool markers
    for line in TEST_LIST.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "@")):
            yield line.split(None, 1)


def read_vsim_tests():
    tests = []
    for name, command in test_lines():
        if re.search(r"\bmake\s+(-s\s+)?vsim\b", command):
            match = re.search(r"\bOUT=(\S+)", command)
            if not match:
                sys.exit(f"coverage: test {name} gives no OUT folder")
            tests.append((name, ROOT / match.group(1)))
    return tests


def read_top_tests():
    # Tests of the top testbench and their output folders
    tests = []
    for name, command in test_lines():
        match = re.search(r"\bOUT=(\S+)", command)
        if re.search(r"\bTB=tb_top\b", command) and match:
            tests.append((name, ROOT / match.group(1)))
    return tests


def read_unit_cover_tests():
    # Unit tests whose output folder holds a cover file from their checker
    tests = []
    for name, command in test_lines():
        match = re.search(r"\bOUT=(\S+)", command)
        if match and not re.search(r"\bTB=tb_top\b", command) and \
                (ROOT / match.group(1) / "cover.txt").exists():
            tests.append((name, ROOT / match.group(1)))
    return tests


def cover_points():
    """Merge the cover point counts of the top-level tests and of the unit tests with a cover
    file that passed; a list of failures."""
    points = {}
    for number, line in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) != 2:
            sys.exit(f"{COVER_POINTS}:{number}: expected a name and a description")
        points[fields[0]] = {"hits": 0, "tests": []}
    counted, skipped = [], []
    problems = []
    for name, out in read_top_tests() + read_unit_cover_tests():
        path = out / "cover.txt"
        if not path.exists():
            skipped.append(f"{name} (no cover file, not run)")
            continue
        lines = path.read_text().splitlines()
        if not lines or lines[0].strip() != "result pass":
            skipped.append(f"{name} (did not pass)")
            continue
        counted.append(name)
        for line in lines[1:]:
            fields = line.split()
            if len(fields) != 2 or not fields[1].isdigit():
                problems.append(f"{path.relative_to(ROOT)}: cannot read the line {line!r}")
                continue
            if fields[0] not in points:
                problems.append(f"{path.relative_to(ROOT)}: point {fields[0]} is not in "
                                f"{COVER_POINTS.relative_to(ROOT)}")
                continue
            points[fields[0]]["hits"] += int(fields[1])
            if int(fields[1]):
                points[fields[0]]["tests"].append(name)

    # Report every point with the tests that hit it
    report = [f"Cover points over {len(counted)} passing top-level and unit tests", ""]
    report.append(f"{'point':<26} {'hits':>8}  tests")
    for point, entry in points.items():
        tests = ", ".join(entry["tests"][:4]) + (" ..." if len(entry["tests"]) > 4 else "")
        report.append(f"{point:<26} {entry['hits']:>8}  {tests or 'NOT HIT'}")
    if skipped:
        report.append("")
        report.append("Tests not counted:")
        report.extend(f"  {item}" for item in skipped)
    text = "\n".join(report)
    print(text)
    OUT_DIR.mkdir(parents=True, exist_ok=True)
    (OUT_DIR / "cover_points.txt").write_text(text + "\n")
    if not counted:
        problems.append("no passing top-level test left a cover file")
    missed = [point for point, entry in points.items() if entry["hits"] == 0]
    if missed:
        problems.append(f"{len(missed)} cover points not hit: {', '.join(missed)}")
    return problems


def function_ranges(pattern, names, number):
    # Line ranges of the named functions in every design file that matches
    ranges = []
    for path in sorted(ROOT.glob(pattern)):
        lines = path.read_text(errors="replace").splitlines()
        for name in names:
            start = next((index for index, text in enumerate(lines, 1) if re.match(
                rf"\s*function\b.*\b{re.escape(name)}\s*;", text)), None)
            if start is None:
                sys.exit(f"{EXCLUSIONS}:{number}: no function {name} in {path.relative_to(ROOT)}")
            end = next((index for index, text in enumerate(lines[start:], start + 1)
                        if re.match(r"\s*endfunction\b", text)), None)
            if end is None:
                sys.exit(f"{EXCLUSIONS}:{number}: function {name} of "
                         f"{path.relative_to(ROOT)} has no end")
            ranges.append((str(path.relative_to(ROOT)), start, end))
    if not ranges:
        sys.exit(f"{EXCLUSIONS}:{number}: no file matches {pattern}")
    return ranges


def read_exclusions():
    # Each line: a path pattern, a line range, '*' or function:NAME,NAME, and the reason
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{EXCLUSIONS}:{number}: expected a path, a line range and a reason")
        pattern, lines, reason = fields
        if lines.startswith("function:"):
            names = [name for name in lines[len("function:"):].split(",") if name]
            for path, first, last in function_ranges(pattern, names, number):
                rules.append({"pattern": path, "first": first, "last": last,
                              "reason": reason, "points": 0})
            continue
        if lines == "*":
            first, last = 0, sys.maxsize
        else:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            if not match:
                sys.exit(f"{EXCLUSIONS}:{number}: bad line range {lines}")
            first = int(match.group(1))
            last = int(match.group(2) or match.group(1))
        rules.append({"pattern": pattern, "first": first, "last": last, "reason": reason,
                      "points": 0})
    return rules


def parse_points(path):
    # A point is one line or branch arm of the source, hit if any instance hit it
    points = defaultdict(int)
    record = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = record.match(line)
        if not match:
            if line.startswith("C "):
                sys.exit(f"coverage: cannot read the line {line[:80]!r} of {path}")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            continue
        if "f" not in fields or "l" not in fields:
            sys.exit(f"coverage: a point of {path} has no file or line")
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        points[key] += int(match.group(2))
    return points


def unit_name(path):
    return Path(path).stem


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--target", type=float, default=90.0, help="percent")
    parser.add_argument("--no-run", action="store_true",
                        help="merge the coverage files of an earlier run")
    parser.add_argument("--points-only", action="store_true",
                        help="merge only the cover points of the top-level tests that ran")
    arguments = parser.parse_args()

    if arguments.points_only:
        problems = cover_points()
        for problem in problems:
            print(f"coverage: {problem}")
        print("coverage: FAIL" if problems else "coverage: PASS, every cover point hit")
        return 1 if problems else 0

    tests = read_vsim_tests()
    if not tests:
        sys.exit("coverage: no test of dv/tests.list runs under Verilator")
    failed = []

    # Run the Verilator tests with coverage
    if not arguments.no_run:
        for _, out in tests:
            (out / "coverage.dat").unlink(missing_ok=True)
        names = "|".join(re.escape(name) for name, _ in tests)
        print(f"coverage: running {len(tests)} Verilator tests with coverage", flush=True)
        environment = dict(os.environ, VSIM_COVERAGE="1")
        status = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests"), "-j",
                                 str(arguments.jobs), "--tests", f"^({names})$"],
                                cwd=ROOT, env=environment)
        if status.returncode != 0:
            failed.append("at least one test failed (see its log in build/test)")

    # Merge the coverage files
    files = []
    for name, out in tests:
        data = out / "coverage.dat"
        if data.exists():
            files.append(str(data))
        else:
            failed.append(f"{name} wrote no coverage file ({data.relative_to(ROOT)})")
    if not files:
        print("coverage: FAIL, no coverage file to merge")
        return 1
    OUT_DIR.mkdir(parents=True, exist_ok=True)
    merged = OUT_DIR / "merged.dat"
    print(f"coverage: merging {len(files)} coverage files into {merged.relative_to(ROOT)}",
          flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + files, cwd=ROOT, check=True)
    annotated = OUT_DIR / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), str(merged)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    # Count the design's points, less the exclusions
    rules = read_exclusions()
    totals = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = defaultdict(set)
    for (path, line, _, kind, _), hits in parse_points(merged).items():
        path = os.path.relpath(os.path.join(ROOT, path), ROOT)
        if not path.startswith(DESIGN_PREFIX):
            continue
        rule = next((r for r in rules if fnmatch.fnmatch(path, r["pattern"])
                     and r["first"] <= line <= r["last"]), None)
        if rule:
            rule["points"] += 1
            continue
        totals[path][kind][1] += 1
        if hits > 0:
            totals[path][kind][0] += 1
        else:
            missed[path].add(line)

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    # Report per unit and in total
    # Verilator counts a line point per block of statements and a branch point per arm
    report = [f"{'unit':<24} {'line points':>15} {'%':>6} {'branch points':>15} {'%':>6}"]
    total = {"line": [0, 0], "branch": [0, 0]}
    for path in sorted(totals, key=unit_name):
        unit = totals[path]
        for kind in total:
            total[kind][0] += unit[kind][0]
            total[kind][1] += unit[kind][1]
        below = " below target" if min(percent(unit["line"]), percent(unit["branch"])) < \
            arguments.target else ""
        report.append(f"{unit_name(path):<24} {unit['line'][0]:>7}/{unit['line'][1]:<7} "
                      f"{percent(unit['line']):>6.1f} {unit['branch'][0]:>7}/"
                      f"{unit['branch'][1]:<7} {percent(unit['branch']):>6.1f}{below}")
    report.append(f"{'total':<24} {total['line'][0]:>7}/{total['line'][1]:<7} "
                  f"{percent(total['line']):>6.1f} {total['branch'][0]:>7}/"
                  f"{total['branch'][1]:<7} {percent(total['branch']):>6.1f}")

    # Name the design files that no Verilator test reached
    listed = set()
    for build in ("full", "base"):
        for line in (ROOT / "rtl" / f"esm_{build}.f").read_text().splitlines():
            line = line.strip()
            if line.endswith(".v"):
                listed.add(line)
    unreached = sorted(path for path in listed if path not in totals and not any(
        fnmatch.fnmatch(path, r["pattern"]) and r["first"] == 0 for r in rules))
    # List the lines with a missed point in every file below target
    below_target = [path for path in sorted(totals, key=unit_name) if min(
        percent(totals[path]["line"]), percent(totals[path]["branch"])) < arguments.target]
    if below_target:
        report.append("")
        report.append("Lines with a missed point, in the files below target:")
        for path in below_target:
            report.append(f"  {path}: {', '.join(str(line) for line in sorted(missed[path]))}")
    report.append("")
    report.append("Exclusions:")
    for rule in rules:
        lines = "all lines" if rule["first"] == 0 else f"lines {rule['first']}-{rule['last']}"
        report.append(f"  {rule['pattern']} ({lines}, {rule['points']} points): {rule['reason']}")
    report.append("  dv/ (testbenches and checkers): not design code")
    if unreached:
        report.append("")
        report.append("Design files without coverage points (not instantiated by a Verilator test, "
                      "or holding only instances and continuous assignments):")
        report.extend(f"  {path}" for path in unreached)
    text = "\n".join(report)
    print(text)
    (OUT_DIR / "report.txt").write_text(text + "\n")

    line_total = percent(total["line"])
    branch_total = percent(total["branch"])

    # Cover points of the top-level tests
    print("")
    failed += cover_points()
    for reason in failed:
        print(f"coverage: {reason}")
    if failed:
        print("coverage: FAIL, the coverage run is incomplete or a cover point is not hit")
        return 1
    if min(line_total, branch_total) < arguments.target:
        print(f"coverage: FAIL, line {line_total:.1f}% and branch {branch_total:.1f}% "
              f"against a target of {arguments.target:.0f}%")
        return 1
    print(f"coverage: PASS, line {line_total:.1f}% and branch {branch_total:.1f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
