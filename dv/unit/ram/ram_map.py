#!/usr/bin/env python3
"""List every RAM wrapper of the design with the macros that the macro
build gives it, and check the count against the mapping of ram_model.py.
Elaborates rtl/als.f with slang, with ALS_ASAP7_MACROS defined."""

import json
import subprocess
import sys
import tempfile
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ram_model import macro_map  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
WRAPPERS = {"als_ram_sp": "sp", "als_ram_1r1w": "tp"}


def elaborate(out):
    cmd = ["slang", "--top", "als_top", "-I", "rtl/include", "-D", "ALS_ASAP7_MACROS",
           "--quiet", "--ast-json", str(out), "-F", "rtl/als.f", "-F", "rtl/macros/macros.f"]
    subprocess.run(cmd, cwd=ROOT, check=True)
    return json.loads(Path(out).read_text())


def instances(ast):
    """(path, module, parameters, instance body) for every instance; slang
    writes a body once and refers to it by address afterwards."""
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node.get("addr"))] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(ast)
    found = []

    def walk(node, path):
        if isinstance(node, dict):
            if node.get("kind") == "Instance":
                body = node.get("body")
                if not isinstance(body, dict):
                    body = bodies[str(body).split()[0]]
                here = f"{path}.{node.get('name')}" if path else node.get("name")
                params = {m["name"]: m.get("value") for m in body.get("members", [])
                          if m.get("kind") == "Parameter"}
                found.append((here, body.get("name"), params, body))
                walk(body.get("members", []), here)
                return
            if node.get("kind") == "GenerateBlockArray":
                for index, block in enumerate(node.get("members", [])):
                    walk(block, f"{path}.{node.get('name')}[{index}]")
                return
            if node.get("kind") == "GenerateBlock" and node.get("name"):
                path = f"{path}.{node['name']}"
            for value in node.values():
                walk(value, path)
        elif isinstance(node, list):
            for value in node:
                walk(value, path)

    walk(ast, "")
    return found


def main():
    with tempfile.TemporaryDirectory() as tmp:
        ast = elaborate(Path(tmp) / "ast.json")
    found = instances(ast)
    rows = Counter()
    errors = 0
    for path, module, params, _ in found:
        if module not in WRAPPERS:
            continue
        kind = WRAPPERS[module]
        depth, width = int(params["DEPTH"]), int(params["WIDTH"])
        under = Counter(m for p, m, _, _ in found
                        if p.startswith(path + ".") and m.startswith("fake"))
        mapped = macro_map(kind, depth, width)
        want = Counter({mapped[0]: mapped[1] * mapped[2]}) if mapped else Counter()
        if under != want:
            print(f"MISMATCH {path}: {dict(under)}, expected {dict(want)}")
            errors += 1
        rows[(module, depth, width, tuple(sorted(under.items())))] += 1
        text = ", ".join(f"{n} x {m}" for m, n in sorted(under.items())) or "flops"
        print(f"{path} {module} {depth} x {width}: {text}")

    total = Counter()
    print(f"{'wrapper':14} {'depth':>6} {'width':>6} {'count':>6}  macros per instance")
    for (module, depth, width, macros), count in sorted(rows.items()):
        text = ", ".join(f"{n} x {m}" for m, n in macros) or "flops"
        print(f"{module:14} {depth:6} {width:6} {count:6}  {text}")
        for m, n in macros:
            total[m] += n * count
    for m, n in sorted(total.items()):
        print(f"total {m}: {n}")
    print(f"total macros: {sum(total.values())}")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
