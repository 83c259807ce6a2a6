#!/usr/bin/env python3
# Stimulus and expected values for the synthesis bank testbench of the small build

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "py"))
import dln_build  # noqa: E402


def main():
    n_user = dln_build.small_build_parameter("N_USER", HERE / "files.f")
    model = dln_build.load_script(HERE.parent / "sfb" / "prep.py", "sfb_prep")
    model.write_stimulus(Path(sys.argv[1]), n_user)


if __name__ == "__main__":
    main()
