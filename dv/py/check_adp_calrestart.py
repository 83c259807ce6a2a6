#!/usr/bin/env python3
"""Canceller SINR across a calibration commit that turns every element's phase"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_adp_mask  # noqa: E402

if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_calrestart.py <run folder> <large|small>")
    sys.exit(0 if check_adp_mask.main(sys.argv[1], sys.argv[2], label="adp_calrestart") else 1)
