#!/usr/bin/env python3
"""Stimulus and float reference for the analysis bank unit test of the small build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "py"))
import dln_build  # noqa: E402


def main():
    n_elem = dln_build.small_build_parameter("N_ELEM", HERE / "files.f")
    model = dln_build.load_script(HERE.parent / "afb" / "prep.py", "afb_prep")
    model.write_stimulus(Path(sys.argv[1]), n_elem)


if __name__ == "__main__":
    main()
