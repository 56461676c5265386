#!/usr/bin/env python3
"""Copies of the platform's RAM macro LEFs for the layout run."""
import argparse
import re
from pathlib import Path

# Every signal pin lies on M4 at the left edge (x 0 to 0.024). The supply
# rectangles begin at 0.048, and the wide-metal spacing of M4 is 0.072, so
# each wire that reaches a pin breaks a rule against a macro's own shape.
# We start M4 supply and blockage at 0.1, as the register files' blockage
# already does.
EDGE = 0.1
RECT = re.compile(r"^(\s*RECT\s+)(\S+)(\s+\S+\s+)(\S+)(\s+\S+\s*;.*)$")


def trim(text):
    lines = []
    section = None
    layer = None
    for line in text.splitlines():
        words = line.split()
        if words[:1] == ["PIN"]:
            section = words[1]
        elif words[:1] == ["OBS"]:
            section = "OBS"
        elif words[:1] == ["END"] and len(words) == 2 and words[1] == section:
            section = None
        if words[:1] == ["LAYER"]:
            layer = words[1]
        match = RECT.match(line)
        if match and layer == "M4" and section in ("VDD", "VSS", "OBS"):
            left, right = float(match.group(2)), float(match.group(4))
            if left < EDGE < right:
                line = f"{match.group(1)}{EDGE:.3f}{match.group(3)}{match.group(4)}{match.group(5)}"
        lines.append(line)
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--platform", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("macros", nargs="+")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for macro in args.macros:
        source = args.platform / "lef" / f"{macro}.lef"
        (args.out / source.name).write_text(trim(source.read_text()))


if __name__ == "__main__":
    main()
