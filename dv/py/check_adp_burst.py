#!/usr/bin/env python3
"""Canceller weights across a saturating burst: frozen until the reset, main beam alone after it,
converged again later"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402

FIT_WINDOW = 8192
WINDOW = 8192
FREEZE_LIMIT_DB = -25.0
MAIN_LIMIT_DB = -45.0
MAIN_SPAN = 32768
RLS_LIMIT_DB = 2.0


def fitted(run, beam, start, length, weights):
    window = adp.Window(run, beam, start, start + length, *weights)
    return window.fit_weights()


def main(folder, cfg, label="adp_burst"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = adp.Run(folder)
    meta = run.meta
    weights = run.weights(0)
    burst_start, burst_end, recover = meta["burst_start"], meta["burst_end"], meta["recover_time"]
    _, part_last = run.part_range()
    failures = 0

    for beam in range(run.n_user):
        again = meta[f"again_time_b{beam}"]

        # Fit the weights just before the burst and in the quiet rounds after it
        before = [p for p in run.post_times(beam, before=burst_start - 2048)]
        first = ((before[-1] if before else meta[f"reset_time_b{beam}"]) + 1024) // adp.HOP * adp.HOP
        first = max(first, burst_start - adp.fbank.PROTO_LEN - 2 * FIT_WINDOW)
        last = burst_start - adp.fbank.PROTO_LEN - adp.HOP
        length = min(FIT_WINDOW, last - first) // adp.HOP * adp.HOP
        quiet = burst_end + 1024
        quiet_length = min(FIT_WINDOW, (again - 1024 - quiet) // adp.HOP * adp.HOP)
        posted = run.post_times(beam, burst_start - 2048, again)
        print(f"{label}: beam {beam} faulted {meta[f'burst_faulted_b{beam}']}, "
              f"{len(posted)} posts between the burst and the reset")
        if length >= 2048 and quiet_length >= 2048:
            v_before, fit_before = fitted(run, beam, first, length, weights)
            v_after, fit_after = fitted(run, beam, quiet, quiet_length, weights)
            change = adp.db(np.sum(np.abs(v_after - v_before) ** 2) / np.sum(np.abs(v_before) ** 2))
            adp.report(f"{label}_fit_before_db_b{beam}", fit_before)
            adp.report(f"{label}_fit_after_db_b{beam}", fit_after)
            adp.report(f"{label}_weight_change_db_b{beam}", change)
            if not posted and change > FREEZE_LIMIT_DB:
                print(f"{label}: beam {beam} weights moved by {change:.2f} dB across the burst without a post, "
                      f"limit {FREEZE_LIMIT_DB} dB")
                failures += 1
        else:
            print(f"{label}: beam {beam} has no room to fit the weights around the burst")
            failures += 1

        # Compare with the main beam alone from the reset until the first post after it
        after = run.post_times(beam, again)
        end = min((after[0] if after else again + MAIN_SPAN + 4096) - 2048, again + MAIN_SPAN) // adp.HOP * adp.HOP
        start = -(-again // adp.HOP) * adp.HOP
        error, worst, worst_tag = adp.compare_main(run, beam, start, end, weights[0])
        adp.report(f"{label}_main_error_db_b{beam}", error)
        print(f"{label}: beam {beam} from the reset at {again} to {end}: error {error:.2f} dB against the "
              f"main beam, worst block {worst_tag} at {worst:.2f} dB")
        if error > MAIN_LIMIT_DB or worst > MAIN_LIMIT_DB + 10:
            print(f"{label}: beam {beam} is not the main beam alone after the reset")
            failures += 1

        # Compare the recovered beam with a float RLS restarted at the reset
        start = adp.clean_windows(run, beam, meta[f"post_start_b{beam}"], WINDOW, part_last - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after the recovery")
            failures += 1
            continue
        updates = (meta[f"post_start_b{beam}"] - 1024 - adp.ROUND * 8 - again) // adp.ROUND
        failed, *_ = adp.judge_window(run, beam, start, WINDOW, weights, beam, f"{label}_recovered",
                                     rls_from=(again, updates), reference="rls", loss_limit=RLS_LIMIT_DB)
        failures += failed

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_burst.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
