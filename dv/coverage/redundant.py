#!/usr/bin/env python3
# =============================================================================
# redundant.py : Verilator runs whose coverage the other runs already give
# =============================================================================

import argparse
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import report  # noqa: E402


def read_runs(paths, root, rtl):
    """Hit points and measured files of every test, over its seeds."""
    hits = defaultdict(set)
    files = defaultdict(set)
    problems = []
    for path in paths:
        test = Path(path).parent.parent.name
        hit = hits[test]
        for point in report.read_points(path, problems):
            name = report.relative(point["f"], root)
            if name is None:
                continue
            if point["t"] == "user":
                key = ("cover", name, point.get("o", ""))
            elif point["t"] in ("line", "branch") and name.startswith(rtl + "/"):
                key = (point["t"], name, point["l"], point.get("n", ""), point.get("o", ""))
            else:
                continue
            files[test].add(name)
            if point["count"] > 0:
                hit.add(key)
    return hits, files, problems


def main():
    parser = argparse.ArgumentParser(description="Verilator runs that add no coverage")
    parser.add_argument("data", nargs="+", help="TESTS/NAME/verilator/coverage_seedS.dat of every run")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--rtl", default="rtl", help="design folder, relative to the root")
    parser.add_argument("--candidates", nargs="*", default=None,
                        help="tests that may be taken out, most costly first (default: every test)")
    args = parser.parse_args()

    hits, files, problems = read_runs(args.data, Path(args.root).resolve(), args.rtl)
    for problem in problems:
        print("redundant: " + problem)
    if problems:
        return 1

    # Take out each candidate in turn whose points and files the rest still give
    kept = set(hits)
    candidates = args.candidates if args.candidates is not None else sorted(hits)
    for test in candidates:
        if test not in kept:
            continue
        rest = kept - {test}
        points = set().union(*(hits[other] for other in rest))
        measured = set().union(*(files[other] for other in rest))
        if hits[test] <= points and files[test] <= measured:
            kept = rest
            print(f"{test:<24} adds nothing: {len(hits[test])} points hit, all hit by the other runs")
        else:
            own = hits[test] - points
            print(f"{test:<24} kept: {len(own)} points hit by no other run")
    return 0


if __name__ == "__main__":
    sys.exit(main())
