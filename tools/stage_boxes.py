#!/usr/bin/env python3
"""Append the reference's black boxes to every synthesis stage netlist that lacks them."""

# The stage netlists instantiate the macros without defining them, and eqcheck leaves out
# every stage with an undefined module, so it would read none of them as hints.
import gzip
import pathlib
import re
import sys

boxes_path, stages = sys.argv[1:3]
boxes_file = pathlib.Path(boxes_path)
text = boxes_file.read_text() if boxes_file.exists() else ""
boxes = {}
for match in re.finditer(r"(\(\*\s*blackbox\s*\*\)\s*)?module\s+([^\s(#;]+).*?endmodule\n?", text, re.S):
    boxes[match.group(2)] = match.group(0)
count = 0
for path in sorted(pathlib.Path(stages).rglob("*")):
    packed = path.name.endswith(".v.gz")
    if not (packed or path.suffix == ".v"):
        continue
    body = gzip.decompress(path.read_bytes()).decode() if packed else path.read_text()
    defined = set(re.findall(r"^\s*module\s+([^\s(#;]+)", body, re.M))
    extra = "".join("\n" + boxes[name] for name in boxes if name not in defined)
    if not extra:
        continue
    with (gzip.open(path, "ab") if packed else open(path, "ab")) as stage:
        stage.write(extra.encode())
    count += 1
print(f"{len(boxes)} black boxes appended to {count} stage netlists")
