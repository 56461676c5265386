#!/usr/bin/env python3
"""Merge the Verilator coverage of every run of make coverage, apply the
exclusion list, check lines and branches against the target and check
that every cover point was hit, or is listed as unreachable or as a known
miss."""

import argparse
import fnmatch
import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]


def read_exclusions(path):
    """Lines of the form PATTERN | ANCHOR | REASON. PATTERN is a file glob,
    a file with a line range (FILE:FIRST-LAST) or "suite NAME"; ANCHOR is
    text that the first line of a range must hold. Every entry needs a
    reason, and a range whose anchor moved fails the report."""
    entries, errors = [], []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not fields[2]:
            errors.append(f"{path}:{number}: needs PATTERN | ANCHOR | REASON")
            continue
        pattern, anchor, reason = fields
        entry = {"pattern": pattern, "anchor": anchor, "reason": reason, "used": False,
                 "where": f"{path}:{number}"}
        if pattern.startswith("suite "):
            entry["suite"] = pattern.split(None, 1)[1]
        elif ":" in pattern:
            name, _, span = pattern.partition(":")
            first, _, last = span.partition("-")
            entry["file"], entry["first"], entry["last"] = name, int(first), int(last or first)
            source = ROOT / name
            if not source.exists():
                errors.append(f"{entry['where']}: {name} does not exist")
                continue
            lines = source.read_text().splitlines()
            if entry["first"] > len(lines) or anchor not in lines[entry["first"] - 1]:
                errors.append(f"{entry['where']}: line {entry['first']} of {name} no longer "
                              f"holds '{anchor}'; update the range")
                continue
        else:
            entry["glob"] = pattern
        entries.append(entry)
    return entries, errors


def excluded(entries, name, line):
    for entry in entries:
        if entry.get("glob") and fnmatch.fnmatch(name, entry["glob"]):
            entry["used"] = True
            return True
        if entry.get("file") == name and entry["first"] <= line <= entry["last"]:
            entry["used"] = True
            return True
    return False


def normalize(source, target):
    """Drop the instance path and the module from every point, so that a
    line built into several models (a unit bench and the top) or included
    into several modules is one point."""
    out = []
    for line in source.read_text(errors="replace").splitlines():
        if line.startswith("C '"):
            key, _, count = line[3:].rpartition("' ")
            fields = [field for field in key.split("\x01")
                      if not field.startswith(("h\x02", "page\x02"))]
            line = "C '" + "\x01".join(fields) + "' " + count
        out.append(line)
    target.write_text("\n".join(out) + "\n")


def read_info(path):
    """Per source file: line hits and branch hits, from lcov DA and BRDA
    records. BRF and BRH are counted here, from the BRDA records."""
    files, name = {}, None
    for line in path.read_text().splitlines():
        tag, _, value = line.partition(":")
        if tag == "SF":
            name = value
            files.setdefault(name, {"lines": {}, "branches": []})
        elif tag == "DA":
            number, count = value.split(",")[:2]
            files[name]["lines"][int(number)] = int(count)
        elif tag == "BRDA":
            number, block, branch, taken = value.split(",")
            hits = 0 if taken == "-" else int(taken)
            files[name]["branches"].append((int(number), block, branch, hits))
    return files


def write_info(path, files):
    with open(path, "w") as info:
        info.write("TN:verilator_coverage\n")
        for name in sorted(files):
            data = files[name]
            info.write(f"SF:{ROOT / name}\n")
            for number, count in sorted(data["lines"].items()):
                info.write(f"DA:{number},{count}\n")
            for number, block, branch, hits in data["branches"]:
                info.write(f"BRDA:{number},{block},{branch},{hits}\n")
            info.write(f"LF:{len(data['lines'])}\n")
            info.write(f"LH:{sum(1 for c in data['lines'].values() if c)}\n")
            info.write(f"BRF:{len(data['branches'])}\n")
            info.write(f"BRH:{sum(1 for b in data['branches'] if b[3])}\n")
            info.write("end_of_record\n")


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def read_unreachable(path):
    """Lines of the form NAME | REASON: cover points that no test can hit."""
    entries, errors = {}, []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = (field.strip() for field in line.partition("|"))
        if not name or not reason:
            errors.append(f"{path}:{number}: needs NAME | REASON")
        elif name in entries:
            errors.append(f"{path}:{number}: {name} is listed twice")
        else:
            entries[name] = reason
    return entries, errors


def read_cover_points(path):
    """User points of the merged data (cover properties), summed by name
    over every instance and model. An unnamed property is named by its
    file and line."""
    points, errors = {}, []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = dict(field.split("\x02", 1) for field in key.split("\x01") if "\x02" in field)
        if fields.get("t") != "user":
            continue
        source = Path(fields.get("f", "")).resolve()
        where = (f"{source.relative_to(ROOT)}" if source.is_relative_to(ROOT) else str(source)) + \
            f":{fields.get('l', '?')}"
        name = fields.get("o", "")
        if name in ("", "cover"):
            name = where
        point = points.setdefault(name, {"hits": 0, "where": set()})
        point["hits"] += int(count)
        point["where"].add(where)
    # A checker edited while the runs went on moves a point's line, which
    # is the same point; one name in two files is not
    for name, point in points.items():
        if len({where.rpartition(":")[0] for where in point["where"]}) > 1:
            errors.append(f"cover point {name} is declared at {', '.join(sorted(point['where']))}")
    return points, errors


def declared_cover_points(folder):
    """Named cover properties in the checker sources, which every report
    must find in the data."""
    names = {}
    for source in sorted(folder.resolve().glob("*.sv")):
        text = source.read_text()
        for match in re.finditer(r"^\s*(cover_\w+)\s*:\s*(?:\n\s*)?cover\s+property", text, re.M):
            names[match.group(1)] = str(source.relative_to(ROOT))
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="folder of the coverage runs")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True, help="percent")
    parser.add_argument("--suites", required=True, help="make targets of make test")
    parser.add_argument("--unreachable", required=True,
                        help="cover points listed as unreachable, with reasons")
    parser.add_argument("--known-misses", required=True,
                        help="reachable cover points that no test hits yet, each in the known issues")
    parser.add_argument("--checkers", required=True, help="folder of the bound checkers")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    entries, errors = read_exclusions(Path(args.exclude))
    problems += errors

    # Every suite ran tests and left coverage data
    runs = {}
    for record_path in sorted(Path(args.runs).rglob("run.json")):
        record = json.loads(record_path.read_text())
        record["folder"] = record_path.parent
        runs.setdefault(record["suite"], []).append(record)
    exempt = {e["suite"]: e for e in entries if "suite" in e}
    failing = []
    for suite in args.suites.split():
        if suite in exempt:
            exempt[suite]["used"] = True
            continue
        if suite not in runs:
            problems.append(f"{suite}: no run record (build failure or no simulation)")
            continue
        for record in runs[suite]:
            where = record["folder"]
            if record["tests"] == 0:
                problems.append(f"{suite}: ran no test ({where})")
            if not record["coverage"]:
                problems.append(f"{suite}: left no coverage data ({where})")
            if record["failed"] or record["exit"]:
                failing.append(f"{suite} ({where.name}): {record['failed']} failed, "
                               f"simulator exit {record['exit']}")

    # Merge
    data = sorted(Path(args.runs).rglob("coverage.dat"))
    if not data:
        problems.append("no coverage data at all")
        for problem in problems:
            print(f"coverage: {problem}", file=sys.stderr)
        sys.exit(1)
    normal = out / "normalized"
    normal.mkdir(exist_ok=True)
    inputs = []
    for index, path in enumerate(data):
        target = normal / f"{index:03d}.dat"
        normalize(path, target)
        inputs.append(str(target))
    subprocess.run(["verilator_coverage", "--write", str(out / "merged.dat")] + inputs,
                   check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"),
                    str(out / "merged.dat")], check=True)

    # Exclusions; files outside the checkout (Verilator's own) are dropped
    files = {}
    for name, per_file in read_info(out / "merged.info").items():
        path = Path(name).resolve()
        if not path.is_relative_to(ROOT):
            continue
        relative = str(path.relative_to(ROOT))
        if any(e.get("glob") and fnmatch.fnmatch(relative, e["glob"]) for e in entries):
            excluded(entries, relative, 0)
            continue
        kept = {"lines": {}, "branches": []}
        for number, count in per_file["lines"].items():
            if not excluded(entries, relative, number):
                kept["lines"][number] = count
        kept["branches"] = [b for b in per_file["branches"]
                            if not excluded(entries, relative, b[0])]
        if kept["lines"] or kept["branches"]:
            files[relative] = kept
    for entry in entries:
        if not entry["used"]:
            problems.append(f"{entry['where']}: exclusion '{entry['pattern']}' matches nothing")
    write_info(out / "coverage.info", files)

    # Cover points: every one hit, or listed as unreachable or as a known
    # miss with a reason
    unreachable, errors = read_unreachable(Path(args.unreachable))
    problems += errors
    known_misses, errors = read_unreachable(Path(args.known_misses))
    problems += errors
    for name in sorted(set(unreachable) & set(known_misses)):
        problems.append(f"cover point {name} is listed both as unreachable and as a known miss")
    points, errors = read_cover_points(out / "merged.dat")
    problems += errors
    if not points:
        problems.append("no cover point was found in the coverage data")
    for name, source in declared_cover_points(Path(args.checkers)).items():
        if name not in points:
            problems.append(f"cover point {name} ({source}) is in no coverage data")
    missed = []
    cover_text = [f"{'cover point':<62} {'hits':>10}  status"]
    for name in sorted(points):
        hits = points[name]["hits"]
        if name in unreachable:
            status = f"unreachable: {unreachable[name]}" if not hits else \
                "FAIL: hit, but listed as unreachable"
            if hits:
                problems.append(f"cover point {name} was hit but is listed as unreachable")
        elif name in known_misses:
            status = f"known miss: {known_misses[name]}" if not hits else \
                "FAIL: hit, but listed as a known miss"
            if hits:
                problems.append(f"cover point {name} was hit but is listed as a known miss")
        elif hits:
            status = "hit"
        else:
            status = "MISSED"
            missed.append(name)
        cover_text.append(f"{name:<62} {hits:>10}  {status}")
    for name in sorted(set(unreachable) - set(points)):
        problems.append(f"{args.unreachable}: {name} matches no cover property")
    for name in sorted(set(known_misses) - set(points)):
        problems.append(f"{args.known_misses}: {name} matches no cover property")
    if missed:
        problems.append(f"{len(missed)} cover points never hit: {', '.join(missed)}")
    (out / "cover.txt").write_text("\n".join(cover_text) + "\n")

    # Summary
    rows = []
    for name in sorted(files):
        lines, branches = files[name]["lines"], files[name]["branches"]
        rows.append((name, sum(1 for c in lines.values() if c), len(lines),
                     sum(1 for b in branches if b[3]), len(branches)))
    line_hit = sum(r[1] for r in rows)
    line_found = sum(r[2] for r in rows)
    branch_hit = sum(r[3] for r in rows)
    branch_found = sum(r[4] for r in rows)
    text = [f"runs: {len(data)} coverage files from {sum(len(v) for v in runs.values())} runs",
            f"lines: {line_hit} of {line_found} ({percent(line_hit, line_found):.1f}%), "
            f"target {args.target:g}%",
            f"branches: {branch_hit} of {branch_found} "
            f"({percent(branch_hit, branch_found):.1f}%), target {args.target:g}%",
            f"cover points: {sum(1 for p in points.values() if p['hits'])} of {len(points)} hit, "
            f"{sum(1 for n in points if n in unreachable)} listed as unreachable, "
            f"{sum(1 for n in points if n in known_misses)} known misses, "
            f"{len(missed)} missed (every point in cover.txt)", ""]
    text.append(f"{'file':<44} {'lines':>16} {'branches':>16} {'missed lines':>12}")
    for name, lh, lf, bh, bf in rows:
        text.append(f"{name:<44} {lh:>5}/{lf:<5} {percent(lh, lf):5.1f}% "
                    f"{bh:>5}/{bf:<5} {percent(bh, bf):5.1f}% {lf - lh:>12}")
    text += ["", "most missed lines:"]
    for name, lh, lf, bh, bf in sorted(rows, key=lambda r: r[1] - r[2])[:10]:
        text.append(f"  {name}: {lf - lh} lines, {bf - bh} branches")
    listed = [name for name in sorted(points) if name in known_misses and not points[name]["hits"]]
    if listed:
        text += ["", "known misses, never hit and listed in the known issues:"]
        text += [f"  {name}: {known_misses[name]}" for name in listed]
    if missed:
        text += ["", "cover points never hit:"] + [f"  {name}" for name in missed]
    if failing:
        text += ["", "runs with failing tests (their coverage is counted, the report fails):"]
        text += [f"  {f}" for f in failing]
    exemptions = [e for e in entries if "suite" in e]
    if exemptions:
        text += ["", "suites without coverage data, as listed:"]
        text += [f"  {e['suite']}: {e['reason']}" for e in exemptions]

    if failing:
        problems.append(f"{len(failing)} runs with failing tests")
    if not line_found or not branch_found:
        problems.append("no line or no branch was counted")
    if percent(line_hit, line_found) < args.target:
        problems.append(f"line coverage {percent(line_hit, line_found):.1f}% is below "
                        f"{args.target:g}%")
    if percent(branch_hit, branch_found) < args.target:
        problems.append(f"branch coverage {percent(branch_hit, branch_found):.1f}% is below "
                        f"{args.target:g}%")
    text += [""] + [f"FAIL: {p}" for p in problems] + (["PASS"] if not problems else [])
    (out / "summary.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
