#!/usr/bin/env python3
"""Canceller weights across a solver overflow: frozen until the reset, main beam alone after it,
converged again later"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_adp_burst  # noqa: E402

if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_fault.py <run folder> <large|small>")
    sys.exit(0 if check_adp_burst.main(sys.argv[1], sys.argv[2], label="adp_fault") else 1)
