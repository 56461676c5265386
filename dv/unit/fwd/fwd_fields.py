"""Field positions read from the localparam include files."""

import re
from pathlib import Path

INCLUDE = Path(__file__).resolve().parents[3] / "rtl" / "include"
FILES = ["als_params.vh", "als_frame.vh", "als_if.vh", "als_events.vh", "als_fwd_tables.vh"]


def _load():
    names = {}
    pattern = re.compile(r"^\s*localparam\s+(\w+)\s*=\s*(.+?);")
    for name in FILES:
        for line in (INCLUDE / name).read_text().splitlines():
            m = pattern.match(line.split("//")[0])
            if not m:
                continue
            expr = m.group(2)
            expr = re.sub(r"(\d+)'[dD](\d+)", r"\2", expr)
            expr = re.sub(r"(\d+)'[hH]([0-9a-fA-F]+)", r"0x\2", expr)
            expr = re.sub(r"(\d+)'[bB]([01]+)", r"0b\2", expr)
            try:
                names[m.group(1)] = eval(expr, {}, dict(names))
            except Exception:
                pass
    return names


P = _load()


def put(word, lsb, width, value):
    mask = (1 << width) - 1
    return (word & ~(mask << lsb)) | ((value & mask) << lsb)


def get(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)
