#!/usr/bin/env python3
"""Draw the mutant lines once and write the mutant table.

Candidate lines are RTL statements of the units (not the shared include
files or the wrappers) to which one operator of the fixed list applies.
shuf draws them with a fixed random source, half from control logic and
half from datapath lines, spread across the units. Later draws only add
rows to an existing table."""

import argparse
import re
import subprocess
from pathlib import Path

UNITS = ["port", "bufsys", "cls", "fwd", "timing", "regs", "sync"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),  # only inside expressions; see apply_operator
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("+ 1'b1", "+ 1'b0"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
    (" & ", " | "),
    (" | ", " & "),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|gnt|ack|done|busy|full|empty|flush|en)\b|_valid|_ready|_req|_gnt|_state|_full|_empty|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire\s*\[.*\]\s*\w+\s*;|reg\s|module|endmodule|end\b|begin\b|else\s*begin\s*$|\)|\(|genvar)")


def suite_of(path):
    """The unit suite (make target test-NAME) that runs a file's logic."""
    name = Path(path).name
    unit = Path(path).parts[1]
    if unit == "bufsys":
        return "bm" if name.startswith("als_bm") else "ingress"
    if unit == "timing":
        return "egress" if name.startswith("als_egress") else "sched"
    if unit == "regs":
        return "host" if name.startswith("als_host") else "regs"
    if unit == "sync":
        if name == "als_sync_median.v":
            return "sync-median"
        control_side = ("als_sync_ctrl", "als_sync_fsm", "als_sync_corr", "als_sync_point",
                        "als_sync_deviation", "als_sync_events", "als_sync_judge", "als_sync_sequencer")
        return "sync-ctrl" if name.startswith(control_side) else "sync-frame"
    return unit


def rhs_part(line):
    """The part of a statement that an operator may change: the right side
    of a nonblocking or continuous assignment, or an if condition."""
    m = re.match(r"^(\s*\w[\w\[\]:+*. ]*<=\s*)(.*)$", line)
    if m:
        return m.group(1), m.group(2)
    m = re.match(r"^(\s*assign\s+[^=]+=\s*)(.*)$", line)
    if m:
        return m.group(1), m.group(2)
    m = re.match(r"^(\s*(?:end\s+else\s+)?(?:else\s+)?if\s*)(\(.*)$", line)
    if m:
        return m.group(1), m.group(2)
    return None, None


def apply_operator(line):
    head, tail = rhs_part(line)
    if head is None:
        return None
    for old, new in OPERATORS:
        if old in tail:
            return head + tail.replace(old, new, 1)
    return None


# Reset branches and constant loads are left out: a fault there tells
# little about the tests
RESET_OR_CONSTANT = re.compile(
    r"\brst_n\b|(<=|=)\s*(\{[^}]*\{\d+'[bdh][0-9a-fA-F_]+\}\}|\d+'[bdh][0-9a-fA-F_]+|\d+)\s*;")


def candidates(rtl, units):
    control, data = [], []
    for unit in units:
        for path in sorted((rtl / unit).glob("*.v")):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or not text.strip() or RESET_OR_CONSTANT.search(text):
                    continue
                if apply_operator(text) is None:
                    continue
                row = f"{path.relative_to(rtl.parent)}:{number}"
                (control if CONTROL.search(text) else data).append(row)
    return control, data


def shuf(rows, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    Path("/tmp/als_shuf_source").write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/als_shuf_source"],
                         input="\n".join(rows) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="alshain-mutants-1")
    parser.add_argument("--units", nargs="*", default=UNITS,
                        help="draw from these units only (a later unit's share)")
    args = parser.parse_args()

    rtl = Path(args.rtl)
    table = Path(args.table)
    control, data = candidates(rtl, args.units)
    half = args.count // 2
    drawn = [(r, "control") for r in shuf(control, half, args.seed + "c")]
    drawn += [(r, "datapath") for r in shuf(data, args.count - half, args.seed + "d")]

    existing = table.read_text().splitlines() if table.exists() else []
    have = {line.split("\t")[1] for line in existing if line and not line.startswith("#") and not line.startswith("id\t")}
    rows = [line for line in existing if line]
    if not rows:
        rows = ["# Deliberate test bugs. Each row is applied alone to a copy of rtl/ by",
                "# run_mutants.py and run against the named test; the product never holds them.",
                "id\tplace\tkind\tunit\told\tnew\ttest"]
    next_id = max([int(line.split("\t")[0]) for line in rows if line[:1].isdigit()] or [0]) + 1
    for place, kind in drawn:
        if place in have:
            continue
        path, number = place.rsplit(":", 1)
        old = Path(path).read_text().splitlines()[int(number) - 1]
        new = apply_operator(old)
        unit = Path(path).parts[1]
        rows.append(f"{next_id}\t{place}\t{kind}\t{unit}\t{old.strip()}\t{new.strip()}"
                    f"\t{suite_of(path)}")
        next_id += 1
    table.write_text("\n".join(rows) + "\n")
    print(f"{table}: {next_id - 1} mutants")


if __name__ == "__main__":
    main()
