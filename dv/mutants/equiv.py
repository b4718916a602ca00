#!/usr/bin/env python3
# =============================================================================
# equiv.py : prove a mutant equal to the design with eqy
# =============================================================================

import argparse
import csv
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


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


def read_step(files, top, defines):
    flags = " ".join(f"-D{d}" for d in defines)
    return (f"read_slang --ignore-assertions --ignore-timing {flags} --top {top} "
            + " ".join(files) + f"\nprep -top {top}\n")


def main():
    parser = argparse.ArgumentParser(description="mutant equivalence by eqy")
    parser.add_argument("--table", required=True)
    parser.add_argument("--id", required=True)
    parser.add_argument("--mutant", required=True, help="mutated copy of rtl/")
    parser.add_argument("--out", required=True)
    parser.add_argument("--define", action="append", default=["IB_N=64"])
    args = parser.parse_args()

    row = find_row(args.table, args.id)
    path = row[3]
    top = module_of(os.path.join(ROOT, path))
    gold = design_files(os.path.join(ROOT, "rtl"))
    gate = design_files(os.path.abspath(args.mutant))

    os.makedirs(args.out, exist_ok=True)
    config = os.path.join(args.out, f"{args.id}.eqy")
    with open(config, "w") as handle:
        handle.write("[gold]\n" + read_step(gold, top, args.define) + "\n")
        handle.write("[gate]\n" + read_step(gate, top, args.define) + "\n")
        handle.write("[strategy simple]\nuse sat\ndepth 2\n")

    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["eqy", "-j", str(os.cpu_count() or 2), "-f", f"{args.id}.eqy"], cwd=args.out, env=env,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(args.out, "eqy.log"), "w") as handle:
        handle.write(result.stdout)
    proved = result.returncode == 0 and "DONE (PASS" in result.stdout
    print(f"equiv: {args.id} {top} {'equivalent' if proved else 'not proved'}")
    sys.exit(0 if proved else 1)


if __name__ == "__main__":
    main()
