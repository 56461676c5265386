#!/usr/bin/env python3
"""Build and run one cocotb test module on the simulator (Poppy) or on
Verilator, then fail unless at least one test ran and none failed."""

import argparse
import os
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def read_filelist(path, sources, incdirs):
    base = Path(path).resolve().parent
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            for d in line[len("+incdir+"):].split("+"):
                if d:
                    incdirs.append(str((base / d).resolve()))
        elif line.startswith("-f ") or line.startswith("-F "):
            read_filelist(base / line[3:].strip(), sources, incdirs)
        else:
            src = str((base / line).resolve())
            if src not in sources:
                sources.append(src)


def cocotb_env(args, build):
    env = dict(os.environ)
    py = sys.executable
    env["COCOTB_TEST_MODULES"] = args.module
    env["COCOTB_TOPLEVEL"] = args.top
    env["COCOTB_RESULTS_FILE"] = str(build / "results.xml")
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["PYGPI_PYTHON_BIN"] = py
    paths = [str(Path(d).resolve()) for d in args.pythonpath]
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(paths)
    if args.testcase:
        env["COCOTB_TEST_FILTER"] = args.testcase
    for item in args.env:
        key, _, value = item.partition("=")
        env[key] = value
    return env


def run_poppy(args, sources, incdirs, build):
    libpython = subprocess.check_output(["cocotb-config", "--libpython"], text=True).strip()
    entry = subprocess.check_output(
        [sys.executable, "-m", "cocotb_tools.config", "--pygpi-entry-point"], text=True).strip()
    vpi = subprocess.check_output(
        ["cocotb-config", "--lib-name-path", "vpi", "icarus"], text=True).strip()
    env = cocotb_env(args, build)
    env["GPI_USERS"] = f"{libpython};{entry}"
    cmd = ["poppy", "sim", "--top", args.top, "--timescale", "1ns/1ps", "-vpi", vpi,
           "--seed", str(args.seed), "-initreg", f"random:{args.seed}"]
    cmd += [f"+incdir+{d}" for d in incdirs]
    cmd += [f"+define+{d}" for d in args.define]
    cmd += [f"-G{p}" for p in args.param]
    cmd += sources
    with open(build / "sim.log", "w") as log:
        proc = subprocess.run(cmd, cwd=build, env=env, stdout=log, stderr=subprocess.STDOUT)
    return proc.returncode


def run_verilator(args, sources, incdirs, build):
    from cocotb_tools.runner import get_runner
    runner = get_runner("verilator")
    build_args = ["--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                  "--x-assign", "unique", "--x-initial", "unique"]
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-toggle", "--coverage-user"]
    defines = dict(d.partition("=")[::2] for d in args.define)
    params = dict(p.partition("=")[::2] for p in args.param)
    runner.build(sources=sources, hdl_toplevel=args.top, includes=incdirs,
                 defines=defines, parameters=params, build_args=build_args,
                 build_dir=str(build), always=True, timescale=("1ns", "1ps"))
    env = cocotb_env(args, build)
    sys.path[:0] = env["PYTHONPATH"].split(os.pathsep)
    env.pop("PYTHONPATH")
    try:
        runner.test(test_module=args.module, hdl_toplevel=args.top, build_dir=str(build),
                    test_dir=str(build), seed=args.seed, extra_env=env,
                    plusargs=[f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"],
                    results_xml=str(build / "results.xml"))
    except SystemExit:
        pass
    except RuntimeError as err:
        # The runner raises this when the simulation stops on a failed
        # assertion; the tests that ran are still read from the results
        print(f"simulator stopped: {err}", file=sys.stderr)
        return 1
    return 0


def count_results(path, known):
    """Tests, failures, skips and known failures; a known failure is a
    test listed in the known-issues list, run and reported, not counted."""
    counts = {"tests": 0, "failed": 0, "skipped": 0, "known": 0}
    if not path.exists():
        return counts
    for case in ET.parse(path).getroot().iter("testcase"):
        counts["tests"] += 1
        name = case.get("name", "")
        bad = case.find("failure") is not None or case.find("error") is not None
        if bad and name in known:
            counts["known"] += 1
            print(f"known failure (listed in doc/known_issues.rst): {name}")
        elif bad:
            counts["failed"] += 1
            print(f"FAILED: {name}")
        elif case.find("skipped") is not None:
            counts["skipped"] += 1
        elif name in known:
            print(f"listed as a known failure but passed: {name}")
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", choices=["poppy", "verilator"], default="poppy")
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True, help="cocotb test module")
    parser.add_argument("--pythonpath", action="append", default=[])
    parser.add_argument("-f", "--filelist", action="append", default=[])
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("--incdir", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--env", action="append", default=[])
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--testcase", default="")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--known-fail", action="append", default=[],
                        help="test name listed in doc/known_issues.rst")
    args = parser.parse_args()

    sources, incdirs = [], [str(Path(d).resolve()) for d in args.incdir]
    for f in args.filelist:
        read_filelist(f, sources, incdirs)
    sources += [str(Path(s).resolve()) for s in args.source]
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    results = build / "results.xml"
    if results.exists():
        results.unlink()

    run = run_poppy if args.sim == "poppy" else run_verilator
    rc = run(args, sources, incdirs, build)
    counts = count_results(results, set(args.known_fail))
    passed = counts["tests"] - counts["failed"] - counts["skipped"] - counts["known"]
    if rc != 0 and counts["tests"] and not counts["failed"]:
        # Every test passed but the simulator failed an assertion or stopped
        # with an error: the run counts as one failure
        print("FAILED: simulator error or failed assertion after the tests")
        counts["failed"] = 1
        passed = max(0, passed - 1)
    print(f"{args.module} on {args.sim}: {passed} passed, {counts['failed']} failed, "
          f"{counts['skipped']} skipped, {counts['known']} known failures")
    if counts["tests"] == 0:
        # Exit 3 tells a build failure or an empty run from a failing test
        print(f"no test ran; see {build}/sim.log", file=sys.stderr)
        sys.exit(3)
    if rc != 0 or counts["failed"] != 0:
        if rc != 0:
            print(f"simulator exited with {rc}; see {build}/sim.log", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
