#!/usr/bin/env python3
"""Gather the gatesyn reports of synth.sh into one text summary.

Usage: synth_summary.py BUILD_DIR UNIT..
Exits 1 if a unit lacks a report or a report line does not parse.
"""

import re
import sys
from pathlib import Path


SYNC_FLOP_LIMIT = 3000


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def results(text):
    figures = {}
    for key in ("cells", "registers", "area"):
        match = re.search(rf"^{key} (\S+)$", text, re.M)
        if not match:
            raise ReportError(f"no '{key}' line in results")
        figures[key] = float(match.group(1))
    return figures


def cell_usage(text):
    flops = latches = macros = boxes = 0
    macro_area = 0.0
    for line in text.splitlines():
        match = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if not match:
            continue
        count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
        if cell.startswith("DFF"):
            flops += count
        elif cell.startswith(("DHL", "DLL")):
            latches += count
        elif cell.startswith("fake"):
            macros += count
            macro_area += area
        elif cell.startswith("als_ram"):
            boxes += count
    return {"flops": flops, "latches": latches, "macros": macros,
            "macro_area": macro_area, "boxes": boxes}


def register(pin):
    """Register or port name of a path end, without cell tag and pin."""
    return re.sub(r"\$_\w+_/\w+$", "", pin)


def paths(text):
    found = []
    for block in re.split(r"\n(?=Endpoint )", text.strip()):
        head = re.match(r"Endpoint (\S+), slack (\S+)\nStartpoint (\S+), (.*)", block)
        if not head:
            if block.startswith("Endpoint"):
                raise ReportError(f"path block does not parse: {block[:80]}")
            continue
        end, slack, start, edge = head.groups()
        # Logic depth: cells between start and end, the launching cell not counted
        cells = []
        for instance in re.findall(r"\s(\S+)/\S+ -> \S+ \(", block):
            if instance not in cells:
                cells.append(instance)
        from_port = bool(re.search(r"\(port\)", block))
        depth = len(cells) if from_port else len(cells) - 1
        found.append({"end": register(end), "slack": float(slack),
                      "start": register(start), "edge": edge, "depth": depth})
    return found


def clock_slack(text):
    match = re.search(r"^Endpoint (\S+), slack (\S+)", text, re.M)
    if not match:
        return None
    return float(match.group(2)), match.group(1)


def crossing_clocks(stem):
    """Clock names of a crossing report, whose names hold underscores."""
    names = stem[len("crossing_"):].split("_")
    for cut in range(1, len(names)):
        launch, capture = "_".join(names[:cut]), "_".join(names[cut:])
        if launch == "core" or capture == "core" or launch.split("_")[0] == capture.split("_")[0]:
            return launch, capture
    raise ReportError(f"crossing report {stem} names no clock pair")


def unit_summary(build, unit):
    out = build / unit
    lines = [f"== {unit}"]
    sources = read(out / "sources.txt")
    rams = re.search(r"^rams (\S+)", sources, re.M).group(1)
    changed = [l.split()[1] for l in sources.splitlines()
               if l.startswith("file ") and len(l.split()) > 3]
    log = read(out / "synth.log")
    figures = results(read(out / "results.txt"))
    usage = cell_usage(read(out / "cells.txt"))
    lines.append(f"rams {rams}; files not as committed: {' '.join(changed) or 'none'}")
    lines.append(
        f"cells {int(figures['cells'])} (macros {usage['macros']}, black boxes {usage['boxes']}); "
        f"flip-flops {usage['flops']}; latches {usage['latches']}; "
        f"area {figures['area']:.1f} um2 (macros {usage['macro_area']:.1f})")
    for line in read(out / "clocks.txt").splitlines():
        _, name, period = line.split()
        slack = clock_slack(read(out / f"clock_{name}.txt"))
        if slack is None:
            lines.append(f"clock {name} {period} ps: no timed path")
        else:
            verdict = "met" if slack[0] >= 0 else "MISSED"
            lines.append(f"clock {name} {period} ps: worst slack {slack[0]:.1f} ps ({verdict}) at {register(slack[1])}")
    for report in sorted(out.glob("crossing_*.txt")):
        launch, capture = crossing_clocks(report.stem)
        text = read(report)
        slack = clock_slack(text)
        if slack is None:
            lines.append(f"crossing {launch} -> {capture}: no timed path")
            continue
        start = re.search(r"^Startpoint (\S+)", text, re.M)
        verdict = "met" if slack[0] >= 0 else "MISSED"
        lines.append(f"crossing {launch} -> {capture}: worst slack {slack[0]:.1f} ps ({verdict}) "
                     f"from {register(start.group(1)) if start else '?'} to {register(slack[1])}")
    if unit == "als_sync":
        # The specification's limit for the synchronization unit of sixteen masters
        verdict = "met" if usage["flops"] <= SYNC_FLOP_LIMIT else "MISSED"
        lines.append(f"flip-flops {usage['flops']} against the limit of {SYNC_FLOP_LIMIT} ({verdict})")
    estimate = re.search(r"\[FLOW-040\] (.*)", log)
    lines.append(f"estimate: {estimate.group(1) if estimate else 'no FLOW-040 note'}")
    lines.append("worst paths (slack ps, logic depth, start -> end):")
    worst = paths(read(out / "paths.txt"))
    if not worst:
        raise ReportError("no path in paths.txt")
    for path in worst:
        lines.append(f"  {path['slack']:9.1f} {path['depth']:3d}  {path['start']} -> {path['end']}")
    codes = {}
    for code in re.findall(r"^Warning: \[(\S+)\]", log, re.M):
        codes[code] = codes.get(code, 0) + 1
    lines.append("warnings: " + (", ".join(f"{c} x{n}" for c, n in sorted(codes.items())) or "none"))
    return lines


def main():
    build = Path(sys.argv[1])
    status = 0
    print(read(build / "version.txt").splitlines()[0])
    for unit in sys.argv[2:]:
        try:
            print("\n".join(unit_summary(build, unit)))
        except (ReportError, AttributeError, ValueError) as error:
            print(f"== {unit}\nFAILED: {error}")
            status = 1
        print()
    return status


if __name__ == "__main__":
    sys.exit(main())
