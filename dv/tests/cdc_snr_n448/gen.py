#!/usr/bin/env python3
# =============================================================================
# gen.py : CDC output SNR against double precision, 448 points
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402

if __name__ == "__main__":
    stim.snr_test(sys.argv[1], n=448, words={64: 200, 256: 100, 448: 60}[448], seed=448)
