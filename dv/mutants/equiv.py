#!/usr/bin/env python3
# =============================================================================
# equiv.py : prove a mutant equal to the design on a miter
# =============================================================================
"""The design and the mutated copy are elaborated at every build that the
tests run (the define sets of their test.mk files). Each distinct elaboration
of the module of the changed line whose mutated copy differs is proved once,
with the defines of its build and the parameter values of its instances, and
a change that no build elaborates fails. Each proof reads the module from the design and from
the mutated copy, splits nets with several drivers, and opens every register
into an input (its state) and an output (its next state), so that the module
is one function of its inputs and its state. Both are loaded into one miter
with shared inputs, and identical cells are merged, so that the comparison
of an output driven by one merged cell folds to a constant. ABC then proves
by SAT sweeping that no input and no state makes any output or next state of
the two differ. The
outputs whose cells are still distinct after the merge, and those that a cell
of the changed line reaches, are listed as the cone of the change.
"""

import argparse
import csv
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SOURCE = re.compile(r"([^|:]+):(\d+)\.\d+-(\d+)\.\d+")
DESIGN_TOP = "ib_rxeq_top"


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


# -----------------------------------------------------------------------------
# Builds and parameter sets of the instances
# -----------------------------------------------------------------------------
def builds():
    """Define sets of the tests, each a build that the tests run."""
    found = set()
    for name in sorted(os.listdir(os.path.join(ROOT, "dv", "tests"))):
        path = os.path.join(ROOT, "dv", "tests", name, "test.mk")
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                match = re.match(r"\s*\w+_DEFINES\s*[:?]?=\s*(.*)", line)
                if match:
                    found.add(tuple(sorted(match.group(1).split())))
    if not found:
        sys.exit("equiv: no test defines a build")
    return sorted(found)


def instances(files, module, defines, out, env):
    """Each distinct elaboration of module at one build, keyed by its syntax
    tree, with its parameter values."""
    ast = os.path.join(out, "design.json")
    flags = [f"-D{define}" for define in defines]
    result = subprocess.run(["slang", "-q"] + flags + ["--top", DESIGN_TOP, "--ast-json", ast] + files,
                            env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        sys.exit(f"equiv: the design does not elaborate with {' '.join(defines)}:\n{result.stdout}")
    with open(ast) as handle:
        text = handle.read()
    os.remove(ast)

    decoder = json.JSONDecoder()
    found = {}
    head = re.compile(r'\{\s*"name": "' + re.escape(module) + r'",\s*"kind": "InstanceBody"')
    for match in head.finditer(text):
        body, _ = decoder.raw_decode(text, match.start())
        params = tuple((member["name"], member["value"]) for member in body.get("members", [])
                       if member.get("kind") == "Parameter" and member.get("isPort") and not member.get("isLocal"))
        # Addresses differ between runs, so they are left out of the key
        key = re.sub(r"\b\d{9,}\b", "", json.dumps(body, sort_keys=True))
        found[hashlib.sha256(key.encode()).hexdigest()] = params
    return found


# -----------------------------------------------------------------------------
# Yosys steps
# -----------------------------------------------------------------------------
def read_steps(files, top, defines, params):
    flags = " ".join(f"-D{define}" for define in defines) + " " + " ".join(f"-G {name}={value}" for name, value in params)
    # The passes of prep without its design checks, which take a third of the time
    return [f"read_slang --ignore-assertions --ignore-timing {flags} --top {top} " + " ".join(files),
            f"hierarchy -top {top}",
            "proc",
            "opt_expr -keepdc",
            "opt_clean",
            "opt -noff -keepdc",
            "wreduce -keepdc",
            "opt_clean",
            "memory_collect",
            "memory_map",
            "opt -noff -keepdc -fast",
            "flatten",
            "dffunmap",
            "splitnets -driver",
            "expose -evert-dff t:$*dff* %co1",
            "opt_clean"]


def miter_steps(gold, gate, top, defines, params):
    return (read_steps(gold, top, defines, params) + [f"rename {top} gold", "design -stash gold"]
            + read_steps(gate, top, defines, params) + [f"rename {top} gate", "design -copy-from gold -as gold gold",
                                                      "miter -equiv -flatten -make_outputs gold gate miter",
                                                      "hierarchy -top miter",
                                                      "opt_merge -share_all",
                                                      "opt_clean"])


def yosys(script, steps, cwd, env):
    with open(os.path.join(cwd, script), "w") as handle:
        handle.write("\n".join(steps) + "\n")
    log = script.replace(".ys", ".log")
    result = subprocess.run(["yosys", "-q", "-l", log, script], cwd=cwd, env=env,
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    return result.returncode == 0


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
    return differ, reached, len(on_line), len(names)


# -----------------------------------------------------------------------------
# One proof at one build and parameter set
# -----------------------------------------------------------------------------
def prove(top, gold, gate, source, line, defines, params, out, env):
    """Proof of one build and parameter set, with a line for the summary."""
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    label = " ".join(defines) + "".join(f", {name} = {value}" for name, value in params)

    # The miter fails on a register left closed, which would hide a difference.
    # Its trigger alone goes to ABC, whose SAT sweeping takes the shared logic
    # apart from the change.
    steps = miter_steps(gold, gate, top, defines, params) + [
        "write_json cone.json",
        "select -assert-none t:$mem* t:$*dff* t:$*dlatch* t:$ff",
        "select -set trigger o:trigger",
        "delete -output o:* @trigger %d",
        "opt_expr",
        "opt_clean -purge",
        "techmap",
        "opt -fast",
        "aigmap",
        "setundef -undriven -anyseq",
        "setundef -anyseq",
        "opt_clean",
        "write_aiger -zinit miter.aig"]
    built = yosys("miter.ys", steps, out, env)
    if not built or not os.path.exists(os.path.join(out, "cone.json")):
        return False, f"{label}: the miter was not built (miter.log)"
    result = subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; strash; iprove"], cwd=out, env=env,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(out, "prove.log"), "w") as handle:
        handle.write(result.stdout)
    proved = result.returncode == 0 and re.search(r"^UNSATISFIABLE\b", result.stdout, re.M) is not None
    os.remove(os.path.join(out, "miter.aig"))

    with open(os.path.join(out, "cone.json")) as handle:
        miter = json.load(handle)["modules"]["miter"]
    os.remove(os.path.join(out, "cone.json"))
    differ, reached, on_line, total = cone(miter, source, line)
    outputs = differ | reached
    with open(os.path.join(out, "cone.txt"), "w") as handle:
        for name in sorted(outputs):
            handle.write(f"{name}\n")
    return proved, (f"{label}: {on_line} cells on the line, {len(outputs)} of {total} outputs in the cone "
                    f"({len(differ)} differ, {len(reached)} reached from the line), "
                    f"{'proved' if proved else 'not proved'} by ABC (prove.log)")


def main():
    parser = argparse.ArgumentParser(description="mutant equivalence on a miter")
    parser.add_argument("--table", required=True)
    parser.add_argument("--id", required=True)
    parser.add_argument("--mutant", required=True, help="mutated copy of rtl/")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    row = find_row(args.table, args.id)
    path, line = row[3], int(row[4])
    top = module_of(os.path.join(ROOT, path))
    gold = design_files(os.path.join(ROOT, "rtl"))
    gate = design_files(os.path.abspath(args.mutant))
    source = "/" + os.path.relpath(path, "rtl")
    os.makedirs(args.out, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")

    # One proof for each distinct elaboration of the module over the builds of
    # the tests whose mutated copy elaborates differently. A change that no
    # build elaborates would make every proof empty, so it fails.
    cases = {}
    for defines in builds():
        design = instances(gold, top, defines, args.out, env)
        mutated = instances(gate, top, defines, args.out, env)
        if len(design) != len(mutated):
            sys.exit(f"equiv: {args.id} the mutated copy elaborates {top} differently often")
        for (key, params), (other, _) in zip(sorted(design.items(), key=lambda item: item[1]),
                                             sorted(mutated.items(), key=lambda item: item[1])):
            if key != other and (key, other) not in cases:
                cases[(key, other)] = (defines, params)
    lines = [f"{args.id} {top} line {line}"]
    proved = bool(cases)
    if not cases:
        lines.append("  no build elaborates the change")
    for index, (defines, params) in enumerate(cases.values()):
        ok, text = prove(top, gold, gate, source, line, defines, params, os.path.join(args.out, f"p{index}"), env)
        lines.append(f"  p{index}: {text}")
        proved = proved and ok
    with open(os.path.join(args.out, "cone.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"equiv: {args.id} {top} {'equivalent' if proved else 'not proved'} in {len(cases)} distinct "
          f"elaborations, see cone.txt")
    sys.exit(0 if proved else 1)


if __name__ == "__main__":
    main()
