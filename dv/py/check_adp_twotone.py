#!/usr/bin/env python3
"""Converged canceller output SINR with two CW interferers 1.8 MHz apart in subband 0"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_adp_converge  # noqa: E402

if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_twotone.py <run folder> <large|small>")
    sys.exit(0 if check_adp_converge.main(sys.argv[1], sys.argv[2], label="adp_twotone") else 1)
