#!/usr/bin/env python3
# Reconstruction accuracy of the synthesis bank beats, small build

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "py"))
import dln_build  # noqa: E402

if __name__ == "__main__":
    dln_build.load_script(HERE.parent / "sfb" / "check.py", "sfb_check").main()
