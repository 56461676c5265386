#!/usr/bin/env python3
"""Run the RAM wrapper tests at every shape, in the flop build and in the
macro build, through tools/simrun.py. Fails if any run fails."""

import argparse
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# Depth, width and address bits: the shapes of the design first, then
# shapes that reach the other macros, odd depths and a flop-only array
SHAPES = [
    (256, 256, 8),
    (256, 348, 8),
    (1024, 49, 10),
    (2048, 22, 11),
    (2048, 56, 11),
    (2048, 112, 11),
    (4096, 56, 12),
    (2048, 11, 11),
    (4096, 12, 12),
    (4096, 32, 12),
    (1024, 32, 10),
    (1024, 128, 10),
    (128, 96, 7),
    (64, 96, 6),
    (32, 82, 5),
    (512, 30, 9),
    (32, 130, 5),
    (1000, 33, 10),
    (100, 50, 7),
]


def run(args, shape, build):
    depth, width, addr_w = shape
    sim = "sim" if args.sim == "default" else args.sim
    name = f"{sim}_{build}_{depth}x{width}"
    cmd = [sys.executable, "tools/simrun.py", "--top", "tb_ram", "--module", "test_ram",
           "--pythonpath", "dv/unit/ram", "-f", "rtl/common/common.f",
           "--source", "dv/unit/ram/tb_ram.sv", "--incdir", "rtl/include",
           "--build", f"{args.build}/{name}", "--seed", str(args.seed),
           "--param", f"DEPTH={depth}", "--param", f"WIDTH={width}",
           "--param", f"ADDR_W={addr_w}", "--env", f"RAM_DEPTH={depth}",
           "--env", f"RAM_BUILD={build}", "--env", f"RAM_CYCLES={args.cycles}"]
    if args.sim != "default":
        cmd += ["--sim", args.sim]
    if args.coverage:
        cmd += ["--coverage"]
    if build == "macros":
        cmd += ["-f", "rtl/macros/macros.f", "--define", "ALS_ASAP7_MACROS"]
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    lines = (proc.stdout + proc.stderr).strip().splitlines()
    summary = next((x for x in lines if x.startswith("test_ram on")), lines[-1] if lines else "")
    return name, proc.returncode, summary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default="default", help="default or verilator")
    parser.add_argument("--build", default="build/ram")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=4000)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--coverage", action="store_true",
                        help="count line and branch coverage (Verilator only)")
    parser.add_argument("--shape", action="append", default=[],
                        help="DEPTHxWIDTH to run alone (repeatable)")
    args = parser.parse_args()

    shapes = [s for s in SHAPES if not args.shape or f"{s[0]}x{s[1]}" in args.shape]
    if not shapes:
        sys.exit(f"no shape matches {args.shape}")
    jobs = [(s, b) for s in shapes for b in ("flops", "macros")]
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda j: run(args, *j), jobs))
    failed = 0
    for name, rc, summary in results:
        print(f"{'ok  ' if rc == 0 else 'FAIL'} {name}: {summary}")
        failed += rc != 0
    print(f"{len(results) - failed} of {len(results)} runs passed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
