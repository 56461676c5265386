#!/usr/bin/env python3
"""Run the mutant table: apply each row alone to a copy of rtl/ and run
the test the table names for it. A mutant is killed only when that test
fails (a failed check, assertion or the cycle watchdog); a build error is
no kill. Rows of units not listed in enabled_units.txt are not run, and
the report says so."""

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
from jobslots import JobSlots  # noqa: E402


def load_rows(table):
    rows = []
    for line in table.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        ident, place, kind, unit, old, new, test = line.split("\t")
        rows.append(dict(id=ident, place=place, kind=kind, unit=unit, old=old, new=new, test=test))
    return rows


EQY_SCRIPT = """[gold]
read_verilog -I{inc} {gold}
prep -top {top}

[gate]
read_verilog -I{inc} {gate}
prep -top {top}

[strategy sat]
use sat
depth 5
"""


def prove_equivalent(row, work, path, mutated):
    """A row whose test is eqy:MODULE is proved equal to the original
    module by eqy; an undecided or failed proof is no pass."""
    top = row["test"].split(":", 1)[1]
    script = work / "mutant.eqy"
    script.write_text(EQY_SCRIPT.format(inc=Path("rtl/include").resolve(), gold=Path(path).resolve(),
                                        gate=mutated.resolve(), top=top))
    with open(work / "eqy.log", "w") as log:
        proc = subprocess.run(["eqy", "-f", str(script), "-d", str(work / "eqy")],
                              stdout=log, stderr=subprocess.STDOUT)
    if proc.returncode == 0:
        return row, "proved equivalent (eqy)", ""
    return row, "SURVIVED", "eqy did not prove it equivalent"


def run_one(row, build, seed, limit):
    work = build / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree("rtl", work / "rtl")
    path, number = row["place"].rsplit(":", 1)
    target = work / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line moved with an edit above it: find the same text once
        places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return row, "line gone", "the table's old text is not in the file exactly once"
        index = places[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    if row["test"].startswith("eqy:"):
        return prove_equivalent(row, work, path, target)
    suite, _, case = row["test"].partition(":")
    cmd = ["make", "-s", f"test-{suite}", f"RTL={work / 'rtl'}", f"BUILD={work}",
           f"SEED={seed}", f"TESTCASE={case}"]

    # The first failing test decides the row, so the cases after it are
    # not run
    env = dict(os.environ, COCOTB_MAX_FAILURES="1")
    with open(work / "run.log", "w") as log:
        proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                env=env)
        try:
            proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, 9)
            proc.wait()
            return row, "not killed (wall-clock time-out)", f"after {limit} s"
    text = (work / "run.log").read_text()
    if proc.returncode == 0:
        return row, "SURVIVED", ""
    if "no test ran" in text:
        return row, "not killed (build error)", ""
    return row, "killed", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--enabled", default=str(HERE / "enabled_units.txt"))
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="cores, for half as many mutants at once when no make -j "
                        "hands down its slots")
    parser.add_argument("--only", action="append", default=[], help="run just these ids")
    parser.add_argument("--limit", type=int, default=600, help="wall-clock seconds a mutant")
    args = parser.parse_args()

    table = Path(args.table)
    if not table.exists():
        print(f"missing mutant table {table}", file=sys.stderr)
        sys.exit(1)
    enabled = {u.split("#")[0].strip() for u in Path(args.enabled).read_text().splitlines()}
    enabled.discard("")
    rows = load_rows(table)
    chosen = [r for r in rows if r["unit"] in enabled and (not args.only or r["id"] in args.only)]
    for r in rows:
        if r["unit"] not in enabled:
            print(f"mutant {r['id']} ({r['unit']}): not run, unit's own tests not yet in CI")
    waived = [r for r in chosen if r["test"].startswith("waived")]
    for r in waived:
        print(f"mutant {r['id']} {r['place']}: {r['test']}")
    if len(waived) > 2:
        print("more than two mutants are waived", file=sys.stderr)
        sys.exit(1)
    chosen = [r for r in chosen if r not in waived]
    bad = [r for r in chosen if r["test"] == "-"]
    if bad:
        print("rows with no test named: " + ", ".join(r["id"] for r in bad), file=sys.stderr)
        sys.exit(1)
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    slots = JobSlots(max(1, args.jobs // 2))

    def run_in_slot(row, token):
        try:
            return run_one(row, build, args.seed, args.limit)
        finally:
            slots.give(token)

    with ThreadPoolExecutor(max_workers=max(1, len(chosen))) as pool:
        futures = [pool.submit(run_in_slot, row, slots.take()) for row in chosen]
    results = [future.result() for future in futures]
    killed = 0
    for row, verdict, note in results:
        print(f"mutant {row['id']} {row['place']} [{row['test']}]: {verdict} {note}".rstrip())
        killed += verdict in ("killed", "proved equivalent (eqy)")
    failed = len(results) - killed
    print(f"mutants: {killed} passed, {failed} failed")
    sys.exit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
