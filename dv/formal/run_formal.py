#!/usr/bin/env python3
"""Run the formal proofs of proofs.tsv and fail on any result but a pass."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
from jobslots import JobSlots  # noqa: E402




def read_table(path):
    rows = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3:
                sys.exit(f"{path}:{number}: expected sby file, task and time-out")
            rows.append((fields[0], fields[1], int(fields[2])))
    return rows


def run(build, sby, task, limit):
    name = f"{os.path.splitext(sby)[0]}_{task}"
    workdir = os.path.join(build, name)
    log_path = os.path.join(build, name + ".log")
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            done = subprocess.run(
                ["sby", "-f", "-d", workdir, sby, task],
                cwd=HERE, stdout=log, stderr=subprocess.STDOUT, timeout=limit)
            code = done.returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.monotonic() - start

    # The status file is the only accepted proof of a pass
    status = "TIMEOUT" if code is None else "ERROR"
    status_path = os.path.join(workdir, "status")
    if code is not None and os.path.exists(status_path):
        with open(status_path) as status_file:
            words = status_file.read().split()
        if words:
            status = words[0]
    if status == "PASS" and code != 0:
        status = "ERROR"
    return name, status, seconds, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2,
                        help="proofs at once, when no make -j hands down its slots")
    parser.add_argument("--table", default=os.path.join(HERE, "proofs.tsv"))
    parser.add_argument("names", nargs="*", help="run only these sby files")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    rows = [row for row in read_table(args.table)
            if not args.names or row[0] in args.names or
            os.path.splitext(row[0])[0] in args.names]
    if not rows:
        sys.exit("no proof selected")

    # The proofs with the longest time-outs start first; the summary keeps
    # the table's order
    slots = JobSlots(args.jobs)

    def run_in_slot(row, token):
        try:
            return run(build, *row)
        finally:
            slots.give(token)

    futures = {}
    with concurrent.futures.ThreadPoolExecutor(len(rows)) as pool:
        for index in sorted(range(len(rows)), key=lambda index: -rows[index][2]):
            futures[index] = pool.submit(run_in_slot, rows[index], slots.take())
    results = [futures[index].result() for index in range(len(rows))]

    lines = [f"{name:32s} {status:8s} {seconds:7.1f} s" for name, status, seconds, _ in results]
    failed = [log for _, status, _, log in results if status != "PASS"]
    lines.append(f"{len(results) - len(failed)} of {len(results)} passed")
    summary = "\n".join(lines) + "\n"
    with open(os.path.join(build, "summary.txt"), "w") as out:
        out.write(summary)
    sys.stdout.write(summary)
    for log in failed:
        sys.stdout.write(f"see {log}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
