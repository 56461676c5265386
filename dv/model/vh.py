"""Localparams of the shared include files, as a dictionary."""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
INCLUDE = ROOT / "rtl" / "include"
HEADER = ROOT / "sw" / "include" / "als_regs.h"

_LITERAL = re.compile(r"(\d+)?'([bdh])([0-9a-fA-F_xXzZ]+)")


def _to_python(expr):
    def repl(match):
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        return str(int(match.group(3).replace("_", ""), base))
    return _LITERAL.sub(repl, expr)


def load_vh(files=None):
    names = {}
    if files is None:
        order = ["als_params.vh", "als_frame.vh", "als_if.vh", "als_events.vh"]
        files = [INCLUDE / f for f in order]
        files += sorted(p for p in INCLUDE.glob("als_*.vh") if p.name not in order)
    for path in files:
        text = re.sub(r"//[^\n]*", "", Path(path).read_text())
        for match in re.finditer(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", text):
            try:
                names[match.group(1)] = int(eval(_to_python(match.group(2)), {}, names))
            except Exception:
                pass
    return names


def load_header(path=HEADER):
    """#define NAME value lines of the register header."""
    names = {}
    if not Path(path).exists():
        return names
    for line in Path(path).read_text().splitlines():
        match = re.match(r"\s*#\s*define\s+(\w+)\s+(.+?)\s*(?:/[/*].*)?$", line)
        if not match or "(" in match.group(1):
            continue
        expr = re.sub(r"(?<=[0-9a-fA-F])[uUlL]+\b", "", match.group(2))
        try:
            names[match.group(1)] = int(eval(expr, {}, names))
        except Exception:
            pass
    return names


P = load_vh()
