#!/usr/bin/env python3
"""Layout report check: unrouted nets, router DRC, port delays, and slack,
recovery and removal at both corners."""
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")
ENDPOINT = re.compile(r"^Endpoint: \S+")
CHECK_KIND = re.compile(r"\((\w+) check against")
CHECKS = ("recovery", "removal")

# Reset inputs of each unit, each released by the clock of its own domain
RESETS = {
    "als_port_1g": ("rst_n", "gmii_rx_rst_n", "gmii_tx_rst_n"),
    "als_port_10g": ("rst_n", "xgmii_rx_rst_n", "xgmii_tx_rst_n"),
}


def worst_slack(path):
    slacks = []
    for line in path.read_text().splitlines():
        match = SLACK.match(line)
        if match:
            slacks.append(float(match.group(1)))
    return min(slacks) if slacks else None


def checked_paths(path):
    """Check kind and slack of every path in a report_checks report."""
    paths = []
    kind = None
    endpoint = False
    for line in path.read_text().splitlines():
        # A long endpoint name pushes its check kind onto the next line
        if ENDPOINT.match(line) or endpoint:
            match = CHECK_KIND.search(line)
            if match:
                kind = match.group(1)
            endpoint = bool(ENDPOINT.match(line)) and not match
            continue
        match = SLACK.match(line)
        if match:
            paths.append((kind, float(match.group(1))))
            kind = None
    return paths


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

    # Recovery and removal at each corner, over every asynchronous pin and
    # from each reset input. A report without its check means the reset is
    # not timed.
    path = args.reports / "6_resets.txt"
    resets = RESETS.get(args.unit, ("rst_n",))
    if not path.is_file():
        faults.append(f"missing report {path.name}")
    else:
        listed = path.read_text().split()
        for reset in resets:
            if reset not in listed:
                faults.append(f"reset input {reset} not found in the layout")
        for reset in listed:
            if reset not in resets:
                faults.append(f"unexpected reset input {reset}")
    for corner in CORNERS:
        for check in CHECKS:
            for source in ("",) + resets:
                name = f"{corner}_{check}" + (f"_{source}" if source else "")
                where = f" from {source}" if source else ""
                report = args.reports / f"6_{name}.rpt"
                if not report.is_file():
                    faults.append(f"missing report {report.name}")
                    continue
                paths = checked_paths(report)
                if any(kind is None for kind, _ in paths):
                    faults.append(f"unparsed path in {report.name}")
                slacks = [slack for kind, slack in paths if kind == check]
                if not slacks:
                    faults.append(f"no {check} check{where} at {corner}")
                    continue
                figures[name] = min(slacks)
                if figures[name] < 0:
                    faults.append(f"{corner} {check}{where} slack {figures[name]:.1f} ps")

    # Every input and output with a minimum and a maximum delay
    path = args.reports / "6_port_delays.rpt"
    if not path.is_file():
        faults.append(f"missing report {path.name}")
    else:
        lines = [line for line in path.read_text().splitlines() if line.strip()]
        if not lines or not re.match(r"^inputs \d+ outputs \d+$", lines[0]):
            faults.append(f"no header in {path.name}")
        for line in lines[1:]:
            faults.append(f"port delays: {line.strip()}")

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
