#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover point report of merged coverage
# =============================================================================

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

# Verilator point kinds that are arms of a decision
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
LABEL = re.compile(r"\b([A-Za-z_][A-Za-z0-9_]*)\s*:\s*cover\s+property\b")


def fields(key):
    """Key of a point as a dictionary: \\001 before each name, \\002 before each value."""
    out = {}
    for item in key.split("\001")[1:]:
        name, _, value = item.partition("\002")
        out[name] = value
    return out


def read_points(path, problems):
    points = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line == HEADER:
                continue
            match = POINT.match(line)
            if not match:
                problems.append(f"{path}:{number}: unparsed line: {line[:80]!r}")
                continue
            point = fields(match.group(1))
            if not {"f", "l", "t", "page"} <= point.keys():
                problems.append(f"{path}:{number}: point without file, line or type")
                continue
            point["count"] = int(match.group(2))
            points.append(point)
    if not points:
        problems.append(f"{path}: no coverage point")
    return points


def span_lines(text):
    """Lines of a point, written as "3,5-7"."""
    out = []
    for item in text.split(","):
        first, _, last = item.partition("-")
        out.extend(range(int(first), int(last or first) + 1))
    return out


def relative(name, root):
    """Source path relative to the repository, or None outside it."""
    path = Path(name)
    if not path.is_absolute():
        path = (root / path).resolve()
    try:
        return path.resolve().relative_to(root).as_posix()
    except ValueError:
        return None


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
# One a line: "FILE:LINE[-LINE] [KIND] REASON" or "FILE:* REASON" for a whole
# file. KIND is "line", "branch" or "all" (the default).
def read_exclusions(path, problems):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+|\*)(?:-(\d+))?\s+(?:(line|branch|all)\s+)?(.*)$", line)
            if not match or len(match.group(5).split()) < 3:
                problems.append(f"{path}:{number}: unparsed exclusion or no reason: {line[:80]!r}")
                continue
            whole = match.group(2) == "*"
            first = 0 if whole else int(match.group(2))
            last = 10**9 if whole else int(match.group(3) or first)
            rules.append(dict(file=match.group(1), first=first, last=last, kind=match.group(4) or "all",
                              reason=match.group(5), where=f"{path}:{number}", used=0, whole=whole))
    return rules


def excluded(rules, name, line, kind):
    for rule in rules:
        if rule["file"] == name and rule["first"] <= line <= rule["last"] and rule["kind"] in ("all", kind):
            rule["used"] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="coverage report with a pass limit")
    parser.add_argument("data", nargs="+", help="coverage data of every run")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--rtl", default="rtl", help="design folder, relative to the root")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover", nargs="*", default=[], help="sources of the cover properties")
    parser.add_argument("--sources", nargs="*", default=[], help="design sources that must be measured")
    parser.add_argument("--minimum", type=float, default=90.0, help="line and branch limit in %%")
    parser.add_argument("--out", required=True, help="folder of the text reports")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    present = []
    for name in args.data:
        if Path(name).is_file() and Path(name).stat().st_size > 0:
            present.append(name)
        else:
            problems.append(f"no coverage data: {name}")
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    if present:
        run = subprocess.run(["verilator_coverage", "--write", str(merged)] + present,
                             capture_output=True, text=True)
        if run.returncode != 0:
            problems.append(f"verilator_coverage exit {run.returncode}: {run.stderr.strip()[:200]}")
    points = read_points(merged, problems) if merged.is_file() else []
    rules = read_exclusions(args.exclusions, problems)

    # Lines and branch arms of the design, merged over instances and builds
    lines = defaultdict(int)
    branches = defaultdict(int)
    cover = defaultdict(int)
    skipped = defaultdict(int)
    for point in points:
        name = relative(point["f"], root)
        if name is None:
            continue
        if point["t"] == "user":
            cover[(name, point.get("o", ""))] += point["count"]
            continue
        if point["t"] not in ("line", "branch") or not name.startswith(args.rtl + "/"):
            continue
        covered = span_lines(point.get("S") or point["l"])
        if point["t"] == "branch" or point.get("o") in BRANCH_KINDS:
            arm = (name, int(point["l"]), point.get("n", ""), point["o"])
            if excluded(rules, name, int(point["l"]), "branch"):
                skipped["branch"] += 1
            else:
                branches[arm] += point["count"]
        for line in covered:
            if excluded(rules, name, line, "line"):
                skipped["line"] += 1
            else:
                lines[(name, line)] += point["count"]

    # Every design source must have been measured, or be excluded as a whole
    measured = {name for name, _ in lines} | {arm[0] for arm in branches}
    measured |= {rule["file"] for rule in rules if rule["used"]}
    for source in args.sources:
        name = relative(source, root)
        if name in measured:
            continue
        whole = [rule for rule in rules if rule["whole"] and rule["file"] == name]
        if whole:
            whole[0]["used"] += 1
        else:
            problems.append(f"{name}: no coverage point in any run")

    for rule in rules:
        if not rule["used"]:
            problems.append(f"{rule['where']}: exclusion matches no point ({rule['file']}:{rule['first']})")

    # Per file
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        per_file[name][1] += 1
        per_file[name][0] += count > 0
    for (name, *_), count in branches.items():
        per_file[name][3] += 1
        per_file[name][2] += count > 0
    with open(out / "files.txt", "w") as handle:
        handle.write(f"{'File':<44} {'Lines':>13} {'Branches':>13}\n")
        for name in sorted(per_file):
            lh, lt, bh, bt = per_file[name]
            handle.write(f"{name:<44} {lh:>6}/{lt:<6} {bh:>6}/{bt:<6}\n")
    with open(out / "missed.txt", "w") as handle:
        for (name, line), count in sorted(lines.items()):
            if not count:
                handle.write(f"{name}:{line} line\n")
        for (name, line, column, kind), count in sorted(branches.items()):
            if not count:
                handle.write(f"{name}:{line}:{column} branch {kind}\n")

    # Cover points: every label in the cover sources must be hit
    labels = []
    for source in args.cover:
        name = relative(source, root)
        # The formatter may put a label and its property on separate lines
        with open(source) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        labels.extend((name, label) for label in LABEL.findall(text))
    if args.cover and not labels:
        problems.append("no cover property found in " + " ".join(args.cover))
    missed_cover = []
    with open(out / "cover.txt", "w") as handle:
        for key in labels:
            if key not in cover:
                handle.write(f"{key[1]:<40} not built into any model\n")
                missed_cover.append(key[1])
            else:
                handle.write(f"{key[1]:<40} {cover[key]}\n")
                if cover[key] == 0:
                    missed_cover.append(key[1])

    line_hit = sum(count > 0 for count in lines.values())
    branch_hit = sum(count > 0 for count in branches.values())
    line_pct = 100.0 * line_hit / len(lines) if lines else 0.0
    branch_pct = 100.0 * branch_hit / len(branches) if branches else 0.0
    summary = [
        f"lines     {line_hit}/{len(lines)} {line_pct:.1f} % ({skipped['line']} line points excluded)",
        f"branches  {branch_hit}/{len(branches)} {branch_pct:.1f} % ({skipped['branch']} arms excluded)",
        f"cover     {len(labels) - len(missed_cover)}/{len(labels)} points hit",
    ]
    failed = list(problems)
    if line_pct < args.minimum:
        failed.append(f"line coverage {line_pct:.1f} % below {args.minimum:.0f} %")
    if branch_pct < args.minimum:
        failed.append(f"branch coverage {branch_pct:.1f} % below {args.minimum:.0f} %")
    if missed_cover:
        failed.append("cover points not hit: " + " ".join(missed_cover))
    with open(out / "summary.txt", "w") as handle:
        handle.write("\n".join(summary + failed) + "\n")
    print("\n".join(summary))
    for item in failed:
        print("coverage: " + item)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
