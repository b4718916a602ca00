#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants and apply them to a copy
# =============================================================================
"""Mutant table tool.

  draw.py draw --unit fe --count 3 --kind control --test fe_unit
      draws lines of rtl/fe/*.sv with shuf and appends rows to the table
  draw.py apply --id M001 --out build/mutants/M001
      copies rtl/ to OUT/rtl and applies the row there
  draw.py anchor
      moves every row to its line after the tree was edited or reformatted

Draws repeat: shuf reads a random source written from the seed, and lines
already in the table are never drawn again.
"""

import argparse
import hashlib
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
HEADER = (
    "# Deliberate one-line faults for mutation testing, never part of the design.\n"
    "# make mutants applies each row to a copy of rtl/ and runs the named test on it.\n"
)

# -----------------------------------------------------------------------------
# Fault operators, in a fixed order
# -----------------------------------------------------------------------------
# Each finds its first site in the code part of a line; the pattern has one
# group, which the replacement takes the place of.
OPERATORS = [
    ("eq_ne", r"(?<![=!<>])(==)(?!=)", "!="),
    ("ne_eq", r"(!=)(?!=)", "=="),
    ("lt_le", r"(?<![<\w'])\s(<)\s", "<="),
    ("gt_ge", r"(?<![>\-=])\s(>)\s", ">="),
    ("ge_gt", r"\s(>=)\s", ">"),
    ("add_sub", r"[\w)\]]\s*(\+)(?![+:=])\s*[\w(']", "-"),
    ("sub_add", r"[\w)\]]\s*(-)(?![-:=>])\s*[\w(']", "+"),
    ("and_or", r"(?<![&|])(&&)(?![&|])", "||"),
    ("or_and", r"(?<![&|])(\|\|)(?![&|])", "&&"),
    ("band_bor", r"[\w)\]]\s*(?<![&|])(&)(?![&|=])", "|"),
    ("bor_band", r"[\w)\]]\s*(?<![&|])(\|)(?![&|=])", "&"),
    ("drop_not", r"(~)(?![&|^])", ""),
    ("drop_lnot", r"(!)(?!=)", ""),
    ("bit_0_1", r"(1'b0)", "1'b1"),
    ("bit_1_0", r"(1'b1)", "1'b0"),
    ("fill_0_1", r"(?<![\w'])('0)", "'1"),
    ("fill_1_0", r"(?<![\w'])('1)", "'0"),
    ("const_plus", r"(?<![\w'.\[])(\d+)(?![\w'.:])", None),
]

# Conditions: if (...) becomes if (!(...))
IF_CONDITION = re.compile(r"\bif\s*\(")

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|valid|rst|reset|state|epoch|bank|count|busy|"
    r"lock|swap|done|start|enable|ready|commit|pending|slip|freeze"
)
SKIP_LINE = re.compile(
    r"^\s*(//|import|module|endmodule|input|output|inout|parameter|localparam|typedef|"
    r"package|logic|wire|reg|genvar|`|assert|assume|cover|property|endproperty|sequence|\$)|\$(error|fatal|display)|"
    r"\bassert\b"
)


def code_part(text):
    return text.split("//", 1)[0]


def invert_if(text):
    match = IF_CONDITION.search(code_part(text))
    if not match:
        return None
    depth = 0
    start = match.end() - 1
    for pos in range(start, len(text)):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                inner = text[start + 1:pos]
                return text[:start] + "(!(" + inner + "))" + text[pos + 1:]
    return None


def faults(text):
    """Every (operator, new text) applicable to a line."""
    code = code_part(text)
    out = []
    inverted = invert_if(text)
    if inverted:
        out.append(("invert_if", inverted))
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if not match:
            continue
        old = match.group(1)
        new = str(int(old) + 1) if replacement is None else replacement
        out.append((name, text[:match.start(1)] + new + text[match.end(1):]))
    return out


def is_control(text, in_sequential):
    return bool(CONTROL_WORDS.search(code_part(text))) or (
        in_sequential and re.search(r"\b(if|case)\b", text)
    )


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def added_lines(rev):
    """Lines of rtl/ added since a revision, white space aside, as file:line entries."""
    diff = subprocess.run(["git", "diff", "-U0", "-w", rev, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    out = set()
    rel = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            rel = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and rel:
            match = re.search(r"\+(\d+)(?:,(\d+))?", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            out.update(f"{rel}:{number}" for number in range(first, first + count))
    return out


def candidates(unit, kind, taken):
    out = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        lines = path.read_text().splitlines()
        # Generated constant tables are left alone
        if any("generated" in line.lower() for line in lines[:5]):
            continue
        for number, text, region in regions(lines):
            if region == "skip" or (rel, str(number)) in taken:
                continue
            if not faults(text.strip()):
                continue
            control = region == "reset" or is_control(text, region == "sequential")
            if kind == "any" or (kind == "control") == bool(control):
                out.append(f"{rel}:{number}")
    return out


def regions(lines):
    """Each line with its region: skip, reset, sequential or plain."""
    depth = 0
    sequential = False
    reset_depth = None
    checking = False
    translate_off = False
    for number, text in enumerate(lines, start=1):
        code = code_part(text)
        if re.search(r"`ifndef\s+SYNTHESIS|translate_off", text):
            translate_off = True
        if re.search(r"\b(assert|assume|cover|property|sequence)\b", code):
            checking = True
        if re.search(r"\balways_ff\b", code):
            sequential = True
        elif re.search(r"\b(always_comb|always_latch|assign|endmodule|function)\b", code):
            sequential = False
        starts_reset = re.search(r"\bif\s*\(\s*!\s*\w*rst\w*\s*\)", code) is not None
        before = depth
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))

        skip = (
            translate_off or checking or SKIP_LINE.search(text)
            or re.search(r"\bgenvar\b|\bbegin\s*:\s*\w+", code)
            or re.fullmatch(r"[\s\d,'hHdDbB_+-]*;?\s*", code)
            or not re.search(r"=|\bif\b|\bcase\b", code)
        )
        if skip:
            region = "skip"
        elif reset_depth is not None and not starts_reset:
            region = "reset"
        elif sequential:
            region = "sequential"
        else:
            region = "plain"
        yield number, text, region

        if starts_reset and sequential:
            reset_depth = before
        elif reset_depth is not None and (depth <= reset_depth or re.search(r"\belse\b", code)):
            reset_depth = None
        if checking and ";" in code:
            checking = False
        if translate_off and re.search(r"`endif|translate_on", text):
            translate_off = False


def random_source(seed, path):
    # Deterministic bytes for shuf, from a hash chain of the seed
    data = bytearray()
    block = f"ib-mutants-{seed}".encode()
    while len(data) < 1 << 16:
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(bytes(data))


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    pool = candidates(args.unit, args.kind, taken)
    if args.since:
        fresh_lines = added_lines(args.since)
        pool = [entry for entry in pool if entry in fresh_lines]
    if not pool:
        sys.exit(f"no candidate line of kind {args.kind} in rtl/{args.unit}")

    source = ROOT / "build" / "mutants" / f"random_source_{args.seed}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    random_source(args.seed, source)
    picked = subprocess.run(
        ["shuf", "-n", str(args.count), f"--random-source={source}"],
        input="\n".join(pool) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split()
    if len(picked) < args.count:
        print(f"only {len(picked)} candidate lines of kind {args.kind} left", file=sys.stderr)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for entry in picked:
        rel, number = entry.rsplit(":", 1)
        old = (ROOT / rel).read_text().splitlines()[int(number) - 1].strip()
        options = faults(old)
        choice = random.Random(f"{args.seed}:{entry}").randrange(len(options))
        operator, new = options[choice]
        kind = args.kind if args.kind != "any" else ("control" if is_control(old, True) else "datapath")
        new_rows.append([f"M{next_id:03d}", args.unit, kind, rel, number, operator, old, new, args.test])
        next_id += 1

    fresh = not table.exists()
    with open(table, "a") as f:
        if fresh:
            f.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            f.write("\t".join(row) + "\n")
            print("\t".join(row))


# -----------------------------------------------------------------------------
# Apply one row to a copy of rtl/
# -----------------------------------------------------------------------------
def apply(args):
    rows = {row["id"]: row for row in read_table(Path(args.table))}
    if args.id not in rows:
        sys.exit(f"{args.id}: no such row")
    row = rows[args.id]
    out = Path(args.out)
    if out.exists():
        shutil.rmtree(out)
    shutil.copytree(ROOT / "rtl", out / "rtl")
    target = out / row["file"]
    if not target.exists():
        sys.exit(f"{args.id}: file {row['file']} is gone")
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        sys.exit(f"{args.id}: line {number} of {row['file']} no longer reads as in the table")
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    print(f"{args.id}: {row['file']}:{number}: {row['old']} -> {row['new']}")


# -----------------------------------------------------------------------------
# Follow moved or reformatted lines
# -----------------------------------------------------------------------------
def squeeze(text):
    return re.sub(r"\s+", "", text)


def solid_offset(text, count):
    """Position in text after count characters that are not white space."""
    seen = 0
    for pos, char in enumerate(text):
        if seen == count:
            return pos
        if not char.isspace():
            seen += 1
    return len(text)


def moved_fault(old, new, line):
    """The row's edit of old, made again on line, which differs from old in
    white space only."""
    start = 0
    while start < min(len(old), len(new)) and old[start] == new[start]:
        start += 1
    end = 0
    while (end < min(len(old), len(new)) - start
           and old[len(old) - 1 - end] == new[len(new) - 1 - end]):
        end += 1
    removed = old[start:len(old) - end]
    inserted = new[start:len(new) - end]
    at = solid_offset(line, len(squeeze(old[:start])))
    # The removed text keeps its own spacing only where it had some
    stop = solid_offset(line, len(squeeze(old[:start])) + len(squeeze(removed)))
    if squeeze(line[at:stop]) != squeeze(removed):
        return None
    while at < stop and line[at].isspace() and not removed[:1].isspace():
        at += 1
    if not removed.strip():
        stop = at
    return line[:at] + inserted + line[stop:]


def anchor(args):
    table = Path(args.table)
    text = table.read_text().splitlines(keepends=True)
    moved = kept = 0
    lost = []
    out = []
    for raw in text:
        if not raw.strip() or raw.startswith("#") or raw.startswith("id\t"):
            out.append(raw)
            continue
        fields = raw.rstrip("\n").split("\t")
        row = dict(zip(COLUMNS, fields))
        path = ROOT / row["file"]
        if not path.exists():
            lost.append(f"{row['id']}: file {row['file']} is gone")
            out.append(raw)
            continue
        lines = [line.strip() for line in path.read_text().splitlines()]
        number = int(row["line"])
        want = squeeze(row["old"])
        span = range(max(1, number - args.window), min(len(lines), number + args.window) + 1)
        near = [n for n in span if squeeze(lines[n - 1]) == want]
        # A statement wrapped anew can take a token of its next line onto this one
        if not near:
            near = [n for n in span if squeeze(lines[n - 1]).startswith(want)]
        if not near:
            lost.append(f"{row['id']}: {row['file']}:{number} no line within {args.window} lines "
                        f"reads as the old text")
            out.append(raw)
            continue
        best = min(near, key=lambda n: (abs(n - number), n))
        if sum(1 for n in near if abs(n - number) == abs(best - number)) > 1:
            lost.append(f"{row['id']}: {row['file']}:{number} two lines at the same distance read "
                        f"as the old text")
            out.append(raw)
            continue
        line = lines[best - 1]
        new = row["new"] if line == row["old"] else moved_fault(row["old"], row["new"], line)
        if new is None:
            lost.append(f"{row['id']}: {row['file']}:{best} the fault does not fit the new spacing")
            out.append(raw)
            continue
        if best == number and line == row["old"]:
            kept += 1
        else:
            moved += 1
            print(f"{row['id']}: {row['file']}:{number} -> {best}")
        row.update(line=str(best), old=line, new=new)
        out.append("\t".join(row[c] for c in COLUMNS[:len(fields)]) + "\n")

    table.write_text("".join(out))
    print(f"anchor: {moved} rows moved, {kept} in place, {len(lost)} not found")
    for message in lost:
        print(f"anchor: {message}", file=sys.stderr)
    sys.exit(1 if lost else 0)


def main():
    parser = argparse.ArgumentParser(description="mutant table tool")
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", default=str(TABLE))
    p_draw.add_argument("--unit", required=True, help="folder under rtl/")
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--kind", choices=["control", "datapath", "any"], default="any")
    p_draw.add_argument("--test", required=True, help="catching test")
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("--since", help="draw only lines added since this revision")
    p_apply = sub.add_parser("apply")
    p_apply.add_argument("--table", default=str(TABLE))
    p_apply.add_argument("--id", required=True)
    p_apply.add_argument("--out", required=True)
    p_anchor = sub.add_parser("anchor")
    p_anchor.add_argument("--table", default=str(TABLE))
    p_anchor.add_argument("--window", type=int, default=40, help="lines searched on each side")
    args = parser.parse_args()
    {"draw": draw, "apply": apply, "anchor": anchor}[args.command](args)


if __name__ == "__main__":
    main()
