#!/usr/bin/env python3
"""Layout report check: unrouted nets, router DRC, slack at both corners."""
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")


def worst_slack(path):
    slacks = []
    for line in path.read_text().splitlines():
        match = SLACK.match(line)
        if match:
            slacks.append(float(match.group(1)))
    return min(slacks) if slacks else None


def drc_count(path):
    text = path.read_text()
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--reports", type=Path, required=True)
    args = parser.parse_args()

    faults = []
    figures = {}

    # Worst setup and hold slack at each corner
    for corner in CORNERS:
        for delay, name in (("max", "setup"), ("min", "hold")):
            path = args.reports / f"6_{corner}_{delay}.rpt"
            if not path.is_file():
                faults.append(f"missing report {path.name}")
                continue
            slack = worst_slack(path)
            if slack is None:
                faults.append(f"no timed path in {path.name}")
                continue
            figures[f"{corner}_{name}"] = slack
            if slack < 0:
                faults.append(f"{corner} {name} slack {slack:.1f} ps")

    # Clock-domain crossings, each against its maximum delay; a pair with
    # no path between its clocks has an empty report
    path = args.reports / "6_crossings.txt"
    if not path.is_file():
        faults.append(f"missing report {path.name}")
    else:
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) != 2:
                faults.append(f"unparsed line in {path.name}: {line}")
                continue
            launch, capture = words
            for corner in CORNERS:
                report = args.reports / f"6_{corner}_crossing_{launch}_{capture}.rpt"
                if not report.is_file():
                    faults.append(f"missing report {report.name}")
                    continue
                slack = worst_slack(report)
                if slack is None:
                    continue
                figures[f"{corner}_crossing_{launch}_{capture}"] = slack
                if slack < 0:
                    faults.append(f"{corner} crossing {launch} to {capture} slack {slack:.1f} ps")

    # Cells, area and wiring
    path = args.reports / "6_layout.rpt"
    layout = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) != 2:
                faults.append(f"unparsed line in {path.name}: {line}")
                continue
            layout[words[0]] = float(words[1])
    else:
        faults.append(f"missing report {path.name}")
    for key in ("cells", "macros", "cell_area", "macro_area", "core_area", "utilisation",
                "signal_nets", "unrouted_nets"):
        if key not in layout:
            faults.append(f"no {key} in 6_layout.rpt")
    figures.update(layout)
    if layout.get("unrouted_nets", 0) > 0:
        faults.append(f"{int(layout['unrouted_nets'])} unrouted nets")

    # Router DRC violations
    path = args.reports / "5_route_drc.rpt"
    if path.is_file():
        figures["drc"] = drc_count(path)
        if figures["drc"]:
            faults.append(f"{figures['drc']} DRC violations")
    else:
        faults.append(f"missing report {path.name}")

    print(f"unit {args.unit}")
    for key, value in figures.items():
        print(f"{key} {value:g}" if isinstance(value, float) else f"{key} {value}")
    for fault in faults:
        print(f"FAIL {fault}")
    print("result", "fail" if faults else "pass")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
