"""Localparams of the RTL include files."""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
INCLUDE_DIR = ROOT / "rtl" / "include"

_DECLARATION = re.compile(
    r"^\s*localparam\s+(?:integer\s+|signed\s+)?(?:signed\s+)?(?:\[[^\]]*\]\s*)?"
    r"(\w+)\s*=\s*([^;]+);")


def _clog2(value):
    return max(value - 1, 0).bit_length()


def _value(text, known):
    text = text.strip()
    negative = text.startswith("-")
    if negative:
        text = text[1:].strip()
    sized = re.fullmatch(r"(\d+)?'s?([bdhoBDHO])([0-9a-fA-F_]+)", text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16, "o": 8}[sized.group(2).lower()]
        number = int(sized.group(3).replace("_", ""), base)
    elif re.fullmatch(r"[0-9_]+", text):
        number = int(text.replace("_", ""))
    else:
        # Expression of earlier names and $clog2
        expression = re.sub(r"(?<!\$)\b([A-Za-z_]\w*)\b",
                            lambda match: str(known[match.group(1)]), text)
        expression = expression.replace("$clog2", "clog2")
        if not re.fullmatch(r"(?:[0-9+\-*/() ]|clog2)+", expression):
            raise ValueError(f"cannot evaluate localparam value {text!r}")
        number = eval(expression.replace("/", "//"), {"clog2": _clog2})
    return -number if negative else number


def read_include(path):
    values = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("//")[0]
        if "localparam" not in line:
            continue
        match = _DECLARATION.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed localparam line")
        values[match.group(1)] = _value(match.group(2), values)
    return values


def load(names=("esm_params", "esm_tag", "esm_link", "esm_desc", "esm_factor",
                "esm_tuser", "esm_timing")):
    """Return one namespace object holding the localparams of the named files."""
    values = {}
    for name in names:
        part = read_include(INCLUDE_DIR / f"{name}.vh")
        values.update({key: value for key, value in part.items()})

    class Params:
        pass

    params = Params()
    for key, value in values.items():
        setattr(params, key, value)
    return params


P = load()
