#!/usr/bin/env python3
"""Canceller outputs across one commit that masks an element, re-points a beam and switches some
auxiliary beams"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_adp_repoint_aux  # noqa: E402

if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_combo.py <run folder> <large|small>")
    sys.exit(0 if check_adp_repoint_aux.main(sys.argv[1], sys.argv[2], label="adp_combo") else 1)
