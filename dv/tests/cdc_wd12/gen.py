#!/usr/bin/env python3
# =============================================================================
# gen.py : host banks on channel data, N 64, WD 12, WT 9, WF 6
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402

if __name__ == "__main__":
    stim.host_bank_test(sys.argv[1], n=64, wd=12, wt=9, wf=6, seed=64 + 12 + 9 + 6)
