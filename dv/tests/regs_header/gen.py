#!/usr/bin/env python3
# =============================================================================
# gen.py : register header to a table for the testbench
# =============================================================================
"""Parse the software register header and write header.txt.

Every #define of the header must fall in one of the forms below, or the run
fails, so that a line the parser does not understand is never skipped.

    IB_<REG>                 address
    IB_<REG>_RESET           reset value, possibly a macro of build parameters
    IB_<REG>_<FIELD>_SHIFT   field position
    IB_<REG>_<FIELD>_MASK    field mask in place, access type in a comment
    other names              constants listed in CONSTANTS

Output lines:

    REG   name address reset
    FIELD reg field shift mask access
    CONST name value
"""

import argparse
import re
import sys
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "ib_rxeq_regs.h"

# Names that are neither registers nor fields
CONSTANTS = {
    "IB_RXEQ_REGS_H", "IB_IRQ_COUNT", "IB_IRQ_ALL_MASK", "IB_SAT_BASE", "IB_SAT",
    "IB_SAT_COUNT", "IB_SAT_RESET",
    "IB_SAT_FE", "IB_SAT_FFT", "IB_SAT_CMUL", "IB_SAT_IFFT", "IB_SAT_IFO", "IB_SAT_TR",
    "IB_SAT_EQ", "IB_SAT_CFO", "IB_SAT_CPR", "IB_SAT_DEMAP",
    "IB_ACQ_STATE_IDLE", "IB_ACQ_STATE_SETTLE", "IB_ACQ_STATE_SCAN", "IB_ACQ_STATE_GEN",
    "IB_ACQ_STATE_BANK", "IB_ACQ_STATE_TRACK", "IB_ACQ_STATE_LOCKED",
}

# Field groups shared by several registers: prefix, registers and their access
SHARED_FIELDS = {
    "IRQ": {"IRQ_STATUS": "W1C", "IRQ_ENABLE": "RW"},
    "FE_STATE": dict.fromkeys(["FE_DC_X", "FE_DC_Y", "FE_IQ", "FE_AGC_X", "FE_AGC_Y"], "RO"),
    "SNR": dict.fromkeys(["SNR_X", "SNR_Y"], "RO"),
}

DEFINE = re.compile(r"^#define\s+(\w+)(\([^)]*\))?\s*(.*?)\s*$")
ACCESS = re.compile(r"/\*\s*(RW|RO|W1C|W1)\s*\*/\s*$")


def c_expr(text, args, values):
    """Evaluate a C constant expression of unsigned literals and arguments."""
    text = re.sub(r"/\*.*?\*/", "", text)
    text = text.replace("(unsigned)", "")
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)
    env = dict(zip(args, values))
    if not re.fullmatch(r"[\w\s()+\-*/<>|&]*", text):
        raise ValueError(f"expression not understood: {text}")
    # Unsigned C division of the non-negative terms used here is the floor
    text = text.replace("/", "//")
    return int(eval(text, {"__builtins__": {}}, env)) & 0xFFFFFFFF


def parse(path, params):
    lines = path.read_text().replace("\\\n", " ").splitlines()
    regs, fields, consts = {}, [], {}
    shifts, masks = {}, {}
    for number, line in enumerate(lines, 1):
        if not line.startswith("#define"):
            continue
        match = DEFINE.match(line)
        if not match:
            sys.exit(f"{path.name}:{number}: define not understood: {line}")
        name, arglist, body = match.groups()
        args = [a.strip() for a in arglist[1:-1].split(",")] if arglist else []
        if name in CONSTANTS:
            consts[name] = body
        elif name.endswith("_SHIFT"):
            shifts[name[3:-6]] = int(body)
            # Interrupt bits are one bit wide and have no mask of their own
            if name.startswith("IB_IRQ_"):
                masks[name[3:-6]] = (1 << int(body), "W1C")
        elif name.endswith("_MASK"):
            access = ACCESS.search(body)
            if not access:
                sys.exit(f"{path.name}:{number}: mask without access type: {line}")
            masks[name[3:-5]] = (c_expr(body, [], []), access.group(1))
        elif name.endswith("_RESET"):
            reg = name[3:-6]
            regs.setdefault(reg, {})["reset"] = c_expr(body, args, [params[a] for a in args])
        elif not args and re.fullmatch(r"0x[0-9A-Fa-f]+u", body):
            regs.setdefault(name[3:], {})["addr"] = int(body[:-1], 16)
        else:
            sys.exit(f"{path.name}:{number}: define not understood: {line}")

    for reg, entry in regs.items():
        if "addr" not in entry or "reset" not in entry:
            sys.exit(f"register {reg} lacks an address or a reset value")

    if set(shifts) != set(masks):
        sys.exit(f"fields with a shift but no mask or the reverse: {sorted(set(shifts) ^ set(masks))}")
    for key in sorted(shifts):
        mask, access = masks[key]
        reg = max((r for r in regs if key.startswith(r + "_")), key=len, default=None)
        if reg is not None:
            owners = [(reg, key[len(reg) + 1:], access)]
        else:
            prefix = next((p for p in SHARED_FIELDS if key.startswith(p + "_")), None)
            if prefix is None:
                sys.exit(f"field {key} belongs to no register")
            owners = [(r, key[len(prefix) + 1:], SHARED_FIELDS[prefix].get(r, access))
                      for r in SHARED_FIELDS[prefix]]
        if mask == 0 or (mask >> shifts[key]) & 1 == 0:
            sys.exit(f"field {key}: mask 0x{mask:08x} does not start at bit {shifts[key]}")
        for owner, field, kind in owners:
            fields.append((owner, field, shifts[key], mask, kind))

    used = {}
    for owner, field, shift, mask, kind in fields:
        if used.get(owner, 0) & mask:
            sys.exit(f"field {owner}.{field} overlaps another field of {owner}")
        used[owner] = used.get(owner, 0) | mask
    return regs, fields, consts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("--taps", type=int, required=True)
    parser.add_argument("--wd", type=int, required=True)
    parser.add_argument("--wt", type=int, required=True)
    parser.add_argument("--wf", type=int, required=True)
    parser.add_argument("--we", type=int, required=True)
    parser.add_argument("out")
    opts = parser.parse_args()
    params = {"n": opts.n, "taps": opts.taps, "wd": opts.wd, "wt": opts.wt, "wf": opts.wf, "we": opts.we}

    regs, fields, consts = parse(HEADER, params)

    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "header.txt", "w") as f:
        for name, value in params.items():
            f.write(f"PARAM {name.upper()} {value}\n")
        for reg, entry in sorted(regs.items(), key=lambda item: item[1]["addr"]):
            f.write(f"REG {reg} {entry['addr']:x} {entry['reset']:08x}\n")
        for reg, field, shift, mask, access in fields:
            f.write(f"FIELD {reg} {field} {shift} {mask:08x} {access}\n")
        for name, value in sorted(consts.items()):
            if name in ("IB_RXEQ_REGS_H", "IB_SAT"):
                continue
            f.write(f"CONST {name[3:]} {c_expr(value, [], []):x}\n")
    print(f"{len(regs)} registers, {len(fields)} fields, {len(consts)} constants")


if __name__ == "__main__":
    main()
