#!/usr/bin/env python3
"""Canceller SINR across a change of the array (element mask or calibration): the kept weights
until the first post after the restart, then the optimum for the new array within 256 updates"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402
import dln_adp_restart as restart  # noqa: E402

WINDOW = 8192
LOSS_LIMIT_DB = 3.0
RESTART_DELAY = 240


def main(folder, cfg, label="adp_mask"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = restart.Run(folder)
    meta = run.meta
    change = meta["change_time"]
    _, part_last = run.part_range()
    failures = 0

    for beam in range(run.n_user):
        weights = run.selected(run.weights(0), beam)

        # Measure the beam just before the change, under the weights it then uses
        start, length = restart.window_before(run, beam, change - adp.fbank.PROTO_LEN - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window before the change")
            failures += 1
            continue
        _, v_pre, sinr_pre = adp.judge_window(run, beam, start, length, weights, beam, f"{label}_pre",
                                              judge=False)
        if v_pre is None:
            failures += 1
            continue

        # Measure the kept weights on the changed array until the first post
        failures += restart.dip(run, beam, weights, change, v_pre, sinr_pre, label)

        # Compare with the optimum for the changed array after at most 256 updates
        post = meta[f"post_start_b{beam}"]
        start = adp.clean_windows(run, beam, post, WINDOW, part_last - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after its post at {post - 1024}")
            failures += 1
            continue
        updates = (post - 1024 - change - RESTART_DELAY) // adp.ROUND
        print(f"{label}: beam {beam} measured from {start}, weights posted {(post - 1024 - change) / adp.ROUND:.1f} "
              f"rounds after the change (at most {updates} updates)")
        adp.report(f"{label}_updates_b{beam}", updates)
        failed, *_ = adp.judge_window(run, beam, start, WINDOW, weights, beam, f"{label}_post",
                                      rls_from=(change + RESTART_DELAY, updates - 8),
                                      loss_limit=LOSS_LIMIT_DB)
        failures += failed

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_mask.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
