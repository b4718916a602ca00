#!/usr/bin/env python3
# =============================================================================
# gen.py : stimulus of the gate-level chain test
# =============================================================================
"""Writes the stimulus of the top-level chain test and drops its cdc commands.

The CDC output words are taken inside the RTL and have no port in the netlist,
so only the port-level checks of the chain test are kept.
"""

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py OUT_DIR")
    out = Path(sys.argv[1])
    subprocess.run([sys.executable, str(ROOT / "dv/tests/top_common/gen.py"), "chain", str(out)],
                   check=True)
    script = out / "script.txt"
    lines = script.read_text().splitlines()
    kept = [line for line in lines if not line.startswith("cdc ")]
    if len(kept) == len(lines):
        sys.exit("gen.py: the chain script has no cdc command; check what it now contains")
    script.write_text("\n".join(kept) + "\n")


if __name__ == "__main__":
    main()
