#!/usr/bin/env python3
"""Build and run one cocotb test module on the simulator (Poppy) or on
Verilator, then fail unless at least one test ran and none failed.
Verilator models are shared by every suite of the same design."""

import argparse
import fcntl
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

import cocotb_tools.config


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
    # make passes COVERAGE=1 on to the environment, where cocotb would take
    # it as a request for Python coverage of the testbench
    env.pop("COVERAGE", None)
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
    elif args.case:
        names = "|".join(re.escape(name) for name in args.case)
        env["COCOTB_TEST_FILTER"] = rf"\.(?:{names})$"
    elif args.except_case:
        names = "|".join(re.escape(name) for name in args.except_case)
        env["COCOTB_TEST_FILTER"] = rf"^[^.]+\.(?!(?:{names})$)"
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
           "--seed", str(args.seed)]
    if args.gates:
        # The cell models' flip-flops are sequential tables, which -initreg
        # would fill; a netlist starts from unknowns, untimed
        cmd += ["-nospecify"]
    else:
        cmd += ["-initreg", f"random:{args.seed}"]
    cmd += [f"+incdir+{d}" for d in incdirs]
    cmd += [f"+define+{d}" for d in args.define]
    cmd += [f"-G{p}" for p in args.param]
    cmd += sources
    with open(build / "sim.log", "w") as log:
        proc = subprocess.run(cmd, cwd=build, env=env, stdout=log, stderr=subprocess.STDOUT)
    return proc.returncode


VERILATOR_ARGS = ["--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                  "--x-assign", "unique", "--x-initial", "unique"]


def file_digest(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def model_inputs(model, sources):
    """Every file the model was built from: the sources, Verilator's own
    dependency list (include files, Verilator itself) and cocotb's main."""
    files = set(sources)
    depend = model / "Vtop__ver.d"
    if depend.exists():
        text = depend.read_text().replace("\\\n", " ")
        for line in text.splitlines():
            _, _, inputs = line.partition(":")
            files.update(name for name in inputs.split() if not name.startswith(str(model)))
    files.add(str(cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"))
    return sorted(files)


# Taken once, so that a model is stamped with the code that built it
SIMRUN_DIGEST = file_digest(__file__)


def model_stamp(options, files):
    stamp = {"options": options, "simrun": SIMRUN_DIGEST, "files": {}}
    for name in files:
        stamp["files"][name] = file_digest(name) if Path(name).exists() else "missing"
    return stamp


def model_is_current(model, options, binary):
    stamp_path = model / "stamp.json"
    if not stamp_path.exists() or not binary.exists():
        return False
    try:
        stamp = json.loads(stamp_path.read_text())
    except ValueError:
        return False
    return stamp == model_stamp(options, sorted(stamp.get("files", {})))


def compile_cached(folder, command):
    """Compiler launcher for Verilator's makefile. Every model compiles the
    same runtime (Verilator's library and cocotb's main), so a source from
    outside the model folder is compiled once for each preprocessed text,
    compiler and flags, and its object is copied into every later model."""
    model = Path.cwd().resolve()
    source = Path(command[-1]).resolve()
    if "-c" not in command or "-o" not in command or source.is_relative_to(model):
        return subprocess.run(command).returncode
    output = Path(command[command.index("-o") + 1])
    depend = output.with_suffix(".d")
    kept = [arg for index, arg in enumerate(command)
            if arg not in ("-c", "-MMD") and command[index - 1] != "-o" and arg != "-o"]
    text = subprocess.run(kept + ["-E"], capture_output=True)
    if text.returncode != 0:
        return subprocess.run(command).returncode
    version = subprocess.run([command[0], "--version"], capture_output=True).stdout
    digest = hashlib.sha256(json.dumps(kept[:-1]).encode() + version + text.stdout).hexdigest()
    cached = Path(folder) / f"{source.stem}-{digest[:24]}"
    if not (cached.with_suffix(".o").exists() and cached.with_suffix(".d").exists()):
        proc = subprocess.run(command)
        if proc.returncode != 0:
            return proc.returncode
        cached.parent.mkdir(parents=True, exist_ok=True)
        for built, suffix in ((depend, ".d"), (output, ".o")):
            temporary = cached.with_suffix(f"{suffix}.{os.getpid()}")
            shutil.copyfile(built, temporary)
            os.replace(temporary, cached.with_suffix(suffix))
        return 0
    shutil.copyfile(cached.with_suffix(".d"), depend)
    shutil.copyfile(cached.with_suffix(".o"), output)
    return 0


def make_flags():
    """The calling make's job server, without its variables, so that the
    model's compile takes its slots from the same pool as the other runs."""
    words = os.environ.get("MAKEFLAGS", "").split()
    if "--" in words:
        words = words[:words.index("--")]
    kept = [word for word in words if word.startswith(("-j", "--jobserver-auth="))]
    return " ".join(kept) if any(w.startswith("--jobserver-auth=") for w in kept) else ""


def build_model(args, sources, incdirs, model, binary, options, jobs):
    libs = cocotb_tools.config.libs_dir
    main_cpp = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    cmd = ["verilator", "--cc", "--exe", "-Mdir", str(model),
           "--top-module", args.top, "--vpi", "--prefix", "Vtop",
           "-o", binary.name, "--timescale", "1ns/1ps",
           "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
    cmd += options["arguments"]

    # With every signal visible to cocotb the top model has four times the
    # C++ and builds several times slower, so a bench that touches only
    # the top module's own signals asks for those alone
    if options["visible"] == "top":
        control = model / "visible.vlt"
        control.write_text(f'`verilator_config\npublic_flat_rw -module "{args.top}" -var "*"\n')
        cmd.append(str(control))
    else:
        cmd.append("--public-flat-rw")
    cmd += [f"-D{d}" for d in args.define]
    cmd += [f"-I{d}" for d in incdirs]
    cmd += [f"-G{p}" for p in args.param]
    cmd += [str(main_cpp)] + sources

    # The model is compiled with Verilator's own flags. The caller's CFLAGS
    # and the like could bring in -march=native, and make's variables would
    # reach Verilator's makefile, so only the job server is handed down;
    # without one the compile takes ALS_VERILATOR_JOBS jobs.
    env = {k: v for k, v in os.environ.items()
           if k not in ("CFLAGS", "CXXFLAGS", "CPPFLAGS", "LDFLAGS", "MAKEFLAGS", "MFLAGS")}
    compile_cmd = ["make", "-C", str(model), "-f", "Vtop.mk"]
    env["OBJCACHE"] = f"{sys.executable} {Path(__file__).resolve()} --compile-cache " \
        f"{model.parent / 'objects'}"
    if make_flags():
        env["MAKEFLAGS"] = make_flags()
    else:
        compile_cmd.append(f"-j{jobs}")
    (model / "stamp.json").unlink(missing_ok=True)
    start = time.monotonic()
    with open(model / "build.log", "w") as log:
        for step in (cmd, compile_cmd):
            log.write(" ".join(step) + "\n")
            log.flush()
            proc = subprocess.run(step, env=env, stdout=log, stderr=subprocess.STDOUT)
            if proc.returncode != 0:
                break
    if proc.returncode != 0 or not binary.exists():
        print(f"Verilator build failed; see {model}/build.log", file=sys.stderr)
        return False
    stamp = model_stamp(options, model_inputs(model, sources))
    (model / "stamp.json").write_text(json.dumps(stamp, indent=1))
    print(f"built {model.name} in {time.monotonic() - start:.0f} s")
    return True


def run_verilator(args, sources, incdirs, build):
    """Suites of one design share one model under the models folder. It is
    built under an exclusive lock and run under a shared one, so make -j
    builds it once and never rebuilds it under a running suite."""
    jobs = int(os.environ.get("ALS_VERILATOR_JOBS", "4"))
    # Line and branch points of the design, and the cover properties of the
    # bound checkers as user points
    arguments = VERILATOR_ARGS + (["--coverage-line", "--coverage-user"] if args.coverage else [])
    options = {"top": args.top, "sources": sources, "incdirs": incdirs, "defines": args.define,
               "params": args.param, "arguments": arguments, "visible": args.visible}
    key = hashlib.sha256(json.dumps(options).encode()).hexdigest()[:12]
    models = Path(args.models or os.environ.get("ALS_VERILATOR_MODELS")
                  or build.parent / "verilator-models").resolve()
    model = models / f"{args.top}{'-coverage' if args.coverage else ''}-{key}"
    binary = model / args.top
    model.mkdir(parents=True, exist_ok=True)

    lock = open(models / f"{model.name}.lock", "w")
    fcntl.flock(lock, fcntl.LOCK_SH)
    if not model_is_current(model, options, binary):
        fcntl.flock(lock, fcntl.LOCK_UN)
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not model_is_current(model, options, binary):
            if not build_model(args, sources, incdirs, model, binary, options, jobs):
                return 1
        fcntl.flock(lock, fcntl.LOCK_SH)
    print(f"model {model}")
    if args.build_only:
        lock.close()
        return 0

    libpython = subprocess.check_output(["cocotb-config", "--libpython"], text=True).strip()
    env = cocotb_env(args, build)
    env["GPI_USERS"] = f"{libpython};{cocotb_tools.config.pygpi_entry_point()}"
    env["PATH"] = env.get("PATH", "") + os.pathsep + str(cocotb_tools.config.libs_dir)
    env["TOPLEVEL_LANG"] = "verilog"
    env.setdefault("COCOTB_TRUST_INERTIAL_WRITES", "1")
    cmd = [str(binary), f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"]
    if args.coverage:
        (build / "coverage.dat").unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{build / 'coverage.dat'}")
    with open(build / "sim.log", "w") as log:
        proc = subprocess.run(cmd, cwd=build, env=env, stdout=log, stderr=subprocess.STDOUT)
    lock.close()
    return proc.returncode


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
    if len(sys.argv) > 3 and sys.argv[1] == "--compile-cache":
        sys.exit(compile_cached(sys.argv[2], sys.argv[3:]))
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
    parser.add_argument("--testcase", default="", help="regular expression of the tests to run")
    parser.add_argument("--case", action="append", default=[],
                        help="run this test; every one named must run (repeatable)")
    parser.add_argument("--except-case", action="append", default=[],
                        help="run every test but this one (repeatable)")
    parser.add_argument("--build-only", action="store_true",
                        help="build the shared Verilator model and run nothing")
    parser.add_argument("--coverage", action="store_true",
                        default=os.environ.get("ALS_COVERAGE", "") not in ("", "0"),
                        help="Verilator line coverage (also ALS_COVERAGE=1)")
    parser.add_argument("--visible", choices=["all", "top"], default="all",
                        help="signals cocotb can reach on Verilator: all, or the top module's")
    parser.add_argument("--models", default="",
                        help="folder of shared Verilator models (also ALS_VERILATOR_MODELS)")
    parser.add_argument("--gates", action="store_true",
                        help="gate netlist with cell models: every register starts unknown")
    parser.add_argument("--known-fail", action="append", default=[],
                        help="test name listed in doc/known_issues.rst")
    args = parser.parse_args()

    sources, incdirs = [], [str(Path(d).resolve()) for d in args.incdir]
    for f in args.filelist:
        read_filelist(f, sources, incdirs)
    sources += [str(Path(s).resolve()) for s in args.source]
    build = Path(args.build).resolve()
    if args.build_only:
        if args.sim != "verilator":
            sys.exit("--build-only builds a Verilator model (--sim verilator)")
        sys.exit(run_verilator(args, sources, incdirs, build))
    build.mkdir(parents=True, exist_ok=True)
    results = build / "results.xml"
    if results.exists():
        results.unlink()

    if sum(map(bool, (args.testcase, args.case, args.except_case))) > 1:
        sys.exit("give only one of --testcase, --case and --except-case")
    if args.gates and args.sim != "poppy":
        sys.exit("gate netlists run on the default simulator only")
    if args.coverage and args.sim != "verilator":
        sys.exit("coverage is measured on Verilator only (--sim verilator)")
    run = run_poppy if args.sim == "poppy" else run_verilator
    rc = run(args, sources, incdirs, build)
    if args.coverage and rc == 0 and not (build / "coverage.dat").exists():
        print(f"no coverage data in {build}", file=sys.stderr)
        rc = 1
    counts = count_results(results, set(args.known_fail))
    passed = counts["tests"] - counts["failed"] - counts["skipped"] - counts["known"]
    ran = {case.get("name") for case in ET.parse(results).getroot().iter("testcase")} \
        if results.exists() else set()
    for name in args.case:
        if name not in ran:
            # A renamed or deleted test must leave its make target's list
            print(f"FAILED: {name} did not run")
            counts["failed"] += 1
    if rc != 0 and counts["tests"] and not counts["failed"]:
        # Every test passed but the simulator failed an assertion or stopped
        # with an error: the run counts as one failure
        print("FAILED: simulator error or failed assertion after the tests")
        counts["failed"] = 1
        passed = max(0, passed - 1)
    print(f"{args.module} on {args.sim}: {passed} passed, {counts['failed']} failed, "
          f"{counts['skipped']} skipped, {counts['known']} known failures")

    # Run record for the coverage report
    record = dict(counts, suite=os.environ.get("ALS_SUITE", ""), module=args.module,
                  sim=args.sim, exit=rc, coverage=(build / "coverage.dat").exists())
    (build / "run.json").write_text(json.dumps(record) + "\n")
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
