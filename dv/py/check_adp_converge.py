#!/usr/bin/env python3
"""Converged canceller output SINR against the Wiener optimum for the same auxiliary beams"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402
import dln_fbank as fbank  # noqa: E402

WINDOW = 8192


def main(folder, cfg, label="adp_converge"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = adp.Run(folder)
    meta = run.meta
    weights = run.weights(0)
    failures = 0 if fbank.self_test() else 1
    _, part_last = run.part_range()

    for beam in range(run.n_user):
        # Pick a window from the measurement time on that no post of this beam touches
        reset = meta[f"reset_time_b{beam}"]
        start = adp.clean_windows(run, beam, meta["measure_time"], WINDOW, part_last - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after {meta['measure_time']}")
            failures += 1
            continue
        posts = run.post_times(beam, reset, start)
        print(f"{label}: beam {beam} window {start} to {start + WINDOW}, {len(posts)} posts "
              f"since the reset, the last {(posts[-1] - reset) / adp.ROUND if posts else 0:.1f} rounds after it")
        failed, *_ = adp.judge_window(run, beam, start, WINDOW, weights, beam, label,
                                     rls_from=(reset, meta["updates"]))
        failures += failed

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_converge.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
