#!/usr/bin/env python3
"""Canceller weights across a solver overflow: frozen from the fault until the reset, the main
beam alone after it, converged again later"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402
import dln_adp_restart as restart  # noqa: E402

FIT_WINDOW = 8192
WINDOW = 8192
MAIN_LIMIT_DB = -45.0
MAIN_SPAN = 32768
RLS_LIMIT_DB = 2.0


def main(folder, cfg, label="adp_fault"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = restart.Run(folder)
    meta = run.meta
    weights = run.weights(0)
    burst_end, reset = meta["burst_end"], meta["recover_time"]
    _, part_last = run.part_range()
    failures = 0

    for beam in range(run.n_user):
        again = meta[f"again_time_b{beam}"]
        fault = meta.get(f"fault_seen_b{beam}")
        if fault is None:
            print(f"{label}: beam {beam} never faulted")
            failures += 1
            continue

        # Fit the weights at both ends of the quiet rounds between the burst and the reset, with
        # the interferers back on. The beam faulted during the burst, so nothing may post here.
        first = (burst_end + 1024) // adp.HOP * adp.HOP
        last = (reset - 1024 - FIT_WINDOW) // adp.HOP * adp.HOP
        v_first, fit_first = adp.Window(run, beam, first, first + FIT_WINDOW, *weights).fit_weights()
        v_last, fit_last = adp.Window(run, beam, last, last + FIT_WINDOW, *weights).fit_weights()
        change = restart.weight_change_db(v_last, v_first)
        posted = run.post_times(beam, fault, again)
        adp.report(f"{label}_fit_first_db_b{beam}", fit_first)
        adp.report(f"{label}_fit_last_db_b{beam}", fit_last)
        adp.report(f"{label}_frozen_weight_change_db_b{beam}", change)
        print(f"{label}: beam {beam} faulted by {fault}, {len(posted)} posts from then to the reset, weights "
              f"moved by {change:.2f} dB from {first} to {last}")
        if posted or change > restart.KEEP_LIMIT_DB:
            print(f"{label}: beam {beam} weights did not freeze while it was faulted "
                  f"(limit {restart.KEEP_LIMIT_DB} dB)")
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
        sys.exit("usage: check_adp_fault.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
