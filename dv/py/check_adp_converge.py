#!/usr/bin/env python3
"""Converged canceller output SINR against the Wiener optimum for the same auxiliary beams"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402

WINDOW = 8192


def main(folder, cfg, label="adp_converge"):
    def judge(run, beam, start, weights):
        reset = run.meta[f"reset_time_b{beam}"]
        posts = run.post_times(beam, reset, start)
        print(f"{label}: beam {beam} window {start} to {start + WINDOW}, {len(posts)} posts "
              f"since the reset, the last {(posts[-1] - reset) / adp.ROUND if posts else 0:.1f} rounds after it")
        failed, *_ = adp.judge_window(run, beam, start, WINDOW, weights, beam, label,
                                     rls_from=(reset, run.meta["updates"]))
        return failed

    return adp.check_measure_windows(folder, cfg, label, WINDOW, judge)


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_converge.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
