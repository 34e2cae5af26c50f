#!/usr/bin/env python3
"""Units of a top module and the source files of each, as a make include."""

import argparse
import ast
import re
import sys
from pathlib import Path

COMMENTS = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
INCLUDE = re.compile(r'`include\s+"([^"]+)"')
LOCALPARAM = re.compile(r"localparam\s+(?:integer\s+)?(\w+)\s*=\s*(\d+)\s*;")
TOKEN = re.compile(
    r"\bif\s*\((?P<cond>[^;]*?)\)\s*begin\b"
    r"|\b(?P<begin>begin)\b"
    r"|\b(?P<end>end)\b"
    r"|^[ \t]*(?P<module>\w+)\b[ \t]*(?:#[ \t]*\(|\w+[ \t]*\()",
    re.M,
)


def fail(message):
    print(f"synth_units: {message}", file=sys.stderr)
    sys.exit(2)


def read_list(path):
    sources, include_dirs = [], []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("#", "//")):
            continue
        if line.startswith("+incdir+"):
            include_dirs += [part for part in line[len("+incdir+"):].split("+") if part]
        else:
            sources.append(line)
    return sources, include_dirs


def resolve_include(name, include_dirs):
    for folder in include_dirs:
        candidate = Path(folder) / name
        if candidate.is_file():
            return str(candidate)
    fail(f"include file {name} is not found in {' '.join(include_dirs)}")


def build_values(include_dirs):
    """Integer localparams of the include files, for generate conditions of the top."""
    values = {}
    for folder in include_dirs:
        for header in sorted(Path(folder).glob("*.vh")):
            for name, value in LOCALPARAM.findall(COMMENTS.sub("", header.read_text())):
                values[name] = int(value)
    return values


def evaluate(condition, values):
    """Value of a generate condition, or None where it names anything but known constants."""
    expression = condition.replace("||", " or ").replace("&&", " and ")
    expression = re.sub(r"!(?!=)", " not ", expression)
    try:
        tree = ast.parse(expression, mode="eval")
    except SyntaxError:
        return None

    def value(node):
        if isinstance(node, ast.BoolOp):
            results = [value(item) for item in node.values]
            return all(results) if isinstance(node.op, ast.And) else any(results)
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Not):
            return not value(node.operand)
        if isinstance(node, ast.Compare) and len(node.ops) == 1:
            left, right = value(node.left), value(node.comparators[0])
            compare = {ast.Eq: left == right, ast.NotEq: left != right, ast.Lt: left < right,
                       ast.LtE: left <= right, ast.Gt: left > right, ast.GtE: left >= right}
            return compare[type(node.ops[0])]
        if isinstance(node, ast.Name) and node.id in values:
            return values[node.id]
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        raise ValueError(ast.dump(node))

    try:
        return bool(value(tree.body))
    except (ValueError, KeyError):
        return None


def instances(text, known, values=None):
    """Module names instantiated in a text, leaving out generate branches that are off."""
    found = []
    stack = []
    for match in TOKEN.finditer(text):
        if match["cond"] is not None:
            state = evaluate(match["cond"], values) if values is not None else None
            stack.append(state is not False)
        elif match["begin"]:
            stack.append(True)
        elif match["end"]:
            if stack:
                stack.pop()
        elif match["module"] in known and all(stack):
            found.append(match["module"])
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", required=True, help="file list, repeatable")
    parser.add_argument("--top", required=True)
    parser.add_argument("--inline", default="", help="modules that stay in the top")
    parser.add_argument("--dir", required=True, help="folder of the unit runs")
    parser.add_argument("--build", required=True, help="name of the build")
    parser.add_argument("--build-dir", required=True, help="folder of the include files of the build")
    args = parser.parse_args()

    sources, include_dirs = [], []
    for list_file in args.list:
        list_sources, list_dirs = read_list(list_file)
        sources += list_sources
        include_dirs += list_dirs

    # Map each module to its file and read what it instantiates and includes
    files = {}
    texts = {}
    for source in sources:
        if not Path(source).is_file():
            fail(f"{source} is missing")
        text = COMMENTS.sub("", Path(source).read_text())
        for name in MODULE.findall(text):
            files[name] = source
            texts[name] = text
    if args.top not in files:
        fail(f"no module {args.top} in {' '.join(args.list)}")

    def closure(root):
        seen, queue, needed = set(), [root], set()
        while queue:
            name = queue.pop()
            if name in seen:
                continue
            seen.add(name)
            needed.add(files[name])
            for header in INCLUDE.findall(texts[name]):
                needed.add(resolve_include(header, include_dirs))
            queue += instances(texts[name], files)
        return sorted(needed)

    # Units are the modules that the top places in this build
    inline = set(args.inline.split())
    placed = instances(texts[args.top], files, build_values(include_dirs))
    units = []
    for name in placed:
        if name not in units and name not in inline:
            units.append(name)
    if not units:
        fail(f"{args.top} places no unit")

    top_sources = {files[args.top]}
    top_sources.update(resolve_include(header, include_dirs) for header in INCLUDE.findall(texts[args.top]))
    for name in inline:
        if name in files:
            top_sources.update(closure(name))

    print("# Generated by tools/synth_units.py from the file lists; do not edit")
    print(f"SYN_BLOCKS := {' '.join(units)}")
    print(f"SYN_BLOCK_TOP_SOURCES := {' '.join(sorted(top_sources))}")

    # A unit that reads no file of the build is shared by all builds
    build_dir = Path(args.build_dir).resolve()
    for name in units:
        needed = closure(name)
        own = any(build_dir in Path(path).resolve().parents for path in needed)
        folder = f"{args.dir}/{name}.{args.build}" if own else f"{args.dir}/{name}"
        print(f"SYN_BLOCK_DIR_{name} := {folder}")
        print(f"{folder}/netlist.v: {' '.join(needed)}")


if __name__ == "__main__":
    main()
