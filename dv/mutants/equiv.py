#!/usr/bin/env python3
# =============================================================================
# equiv.py : prove a mutant equal to the design with eqy
# =============================================================================
"""The module of the changed line is read from the design and from the mutated
copy, and each register is opened into an input (its state) and an output (its
next state), so that the module is one function of its inputs and its state.
Both are loaded into one miter with shared inputs and identical cells are
merged. The outputs whose cells are still distinct, and the outputs that a
cell of the changed line reaches, are the cone of the change. Every other
output is driven by the same merged cell on both sides, so equal by structure.
EQY then proves the cone, on both sides cut to those outputs.
"""

import argparse
import csv
import json
import os
import re
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SOURCE = re.compile(r"([^|:]+):(\d+)\.\d+-(\d+)\.\d+")


def design_files(rtl_dir):
    files = []
    with open(os.path.join(rtl_dir, "ib_rxeq.f")) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line and not line.startswith(("-", "+")):
                files.append(os.path.join(rtl_dir, line))
    return files


def find_row(table, ident):
    with open(table) as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and row[0] == ident:
                return row
    sys.exit(f"equiv: no row {ident} in {table}")


def module_of(path):
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*module\s+(\w+)", line)
            if match:
                return match.group(1)
    sys.exit(f"equiv: no module in {path}")


def read_steps(files, top, defines):
    flags = " ".join(f"-D{d}" for d in defines)
    return [f"read_slang --ignore-assertions --ignore-timing {flags} --top {top} " + " ".join(files),
            f"prep -top {top}",
            "flatten",
            "dffunmap",
            "expose -evert-dff",
            "opt_clean"]


def pattern(name):
    return re.sub(r"([][*?\\])", r"\\\1", name)


def cut_steps(outputs):
    return ["select -set cone " + " ".join(f"o:{pattern(name)}" for name in sorted(outputs)),
            "delete -output o:* @cone %d",
            "opt_clean -purge"]


# -----------------------------------------------------------------------------
# Cone of the change
# -----------------------------------------------------------------------------
def cone(miter, source, line):
    """Outputs whose cells differ, and outputs that a cell of the line reaches."""
    ports = miter["ports"]
    names = [p[len("gold_"):] for p in ports if p.startswith("gold_")]
    differ = {n for n in names if ports["gold_" + n]["bits"] != ports["gate_" + n]["bits"]}

    readers = defaultdict(list)
    for name, cell in miter["cells"].items():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "input":
                for bit in bits:
                    readers[bit].append(name)
    output_of = {}
    for name in names:
        for side in ("gold_", "gate_"):
            for bit in ports[side + name]["bits"]:
                output_of.setdefault(bit, set()).add(name)

    on_line = set()
    for name, cell in miter["cells"].items():
        for path, first, last in SOURCE.findall(cell["attributes"].get("src", "")):
            if path.endswith(source) and int(first) == int(last) == line:
                on_line.add(name)

    reached = set()
    seen = set(on_line)
    work = list(on_line)
    while work:
        cell = miter["cells"][work.pop()]
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) != "output":
                continue
            for bit in bits:
                reached |= output_of.get(bit, set())
                for reader in readers[bit]:
                    if reader not in seen:
                        seen.add(reader)
                        work.append(reader)
    return differ, reached, len(on_line)


def main():
    parser = argparse.ArgumentParser(description="mutant equivalence by eqy")
    parser.add_argument("--table", required=True)
    parser.add_argument("--id", required=True)
    parser.add_argument("--mutant", required=True, help="mutated copy of rtl/")
    parser.add_argument("--out", required=True)
    parser.add_argument("--define", action="append", default=["IB_N=64"])
    parser.add_argument("--jobs", type=int, default=1, help="eqy jobs")
    args = parser.parse_args()

    row = find_row(args.table, args.id)
    path, line = row[3], int(row[4])
    top = module_of(os.path.join(ROOT, path))
    gold = design_files(os.path.join(ROOT, "rtl"))
    gate = design_files(os.path.abspath(args.mutant))
    source = "/" + os.path.relpath(path, "rtl")
    os.makedirs(args.out, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")

    # Both sides in one miter, identical cells merged
    script = os.path.join(args.out, "cone.ys")
    with open(script, "w") as handle:
        steps = (read_steps(gold, top, args.define) + [f"rename {top} gold", "design -stash gold"]
                 + read_steps(gate, top, args.define) + [f"rename {top} gate", "design -copy-from gold -as gold gold",
                                                          "miter -equiv -flatten -make_outputs gold gate miter",
                                                          "hierarchy -top miter",
                                                          "opt_merge -share_all",
                                                          "opt_clean",
                                                          "write_json cone.json"])
        handle.write("\n".join(steps) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", "cone.log", "cone.ys"], cwd=args.out, env=env,
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(f"equiv: {args.id} {top} not proved, the cone step failed (see cone.log)")
        sys.exit(1)
    with open(os.path.join(args.out, "cone.json")) as handle:
        miter = json.load(handle)["modules"]["miter"]
    differ, reached, on_line = cone(miter, source, line)
    outputs = differ | reached
    total = sum(1 for p in miter["ports"] if p.startswith("gold_"))
    with open(os.path.join(args.out, "cone.txt"), "w") as handle:
        handle.write(f"{args.id} {top} line {line}: {on_line} cells on the line, {len(outputs)} of {total} outputs "
                     f"in the cone ({len(differ)} differ, {len(reached)} reached from the line)\n")
        for name in sorted(outputs):
            handle.write(f"  {name}\n")
    if not outputs:
        print(f"equiv: {args.id} {top} not proved, no output in the cone of line {line}")
        sys.exit(1)

    # The cone alone on both sides
    config = os.path.join(args.out, f"{args.id}.eqy")
    with open(config, "w") as handle:
        handle.write("[gold]\n" + "\n".join(read_steps(gold, top, args.define) + cut_steps(outputs)) + "\n\n")
        handle.write("[gate]\n" + "\n".join(read_steps(gate, top, args.define) + cut_steps(outputs)) + "\n\n")
        handle.write("[strategy simple]\nuse sat\ndepth 2\n")

    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), f"{args.id}.eqy"], cwd=args.out, env=env,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(args.out, "eqy.log"), "w") as handle:
        handle.write(result.stdout)
    proved = result.returncode == 0 and "DONE (PASS" in result.stdout
    print(f"equiv: {args.id} {top} {'equivalent' if proved else 'not proved'} on {len(outputs)} of {total} outputs")
    sys.exit(0 if proved else 1)


if __name__ == "__main__":
    main()
