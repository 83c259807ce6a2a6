#!/usr/bin/env python3
"""Canceller SINR after AUX_SEL is written without a reset, and after the reset that follows"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402
import dln_adp_restart as restart  # noqa: E402

WINDOW = 8192


def selection(run, key):
    mask = run.meta[key]
    return [a for a in range(run.n_aux) if (mask >> a) & 1]


def main(folder, cfg, label="adp_auxsel_hold"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = restart.Run(folder)
    meta = run.meta
    user_w, aux_w = run.weights(0)
    _, part_last = run.part_range()
    failures = 0

    for beam in range(run.n_user):
        first = run.aux_sel(beam)
        second = selection(run, f"new_sel_b{beam}")
        reset = meta[f"reset_time_b{beam}"]
        change = meta[f"change_time_b{beam}"]
        reset2 = meta[f"reset2_time_b{beam}"]
        print(f"{label}: beam {beam} selects {first}, then {second} at {change} without a reset, "
              f"reset onto it at {reset2}")
        if first == second:
            print(f"{label}: beam {beam} selection write changes nothing")
            failures += 1

        # The first selection still rules 256 updates after the write, and once the snapshots
        # from before the write have faded
        for key, name in (("hold_measure", "held"), ("hold_late", "late")):
            limit = meta["hold_late"] if key == "hold_measure" else reset2 - 2048
            start = adp.clean_windows(run, beam, meta[key], WINDOW, limit)
            if start is None:
                print(f"{label}: beam {beam} has no clean window from {meta[key]} to {limit}")
                failures += 1
                continue
            updates = (start - reset) // adp.ROUND
            print(f"{label}: beam {beam} {name} window {start} to {start + WINDOW}, "
                  f"{(start - change) / adp.ROUND:.1f} rounds after the write")
            failed, *_ = adp.judge_window(run, beam, start, WINDOW, (user_w, aux_w[first]), beam,
                                          f"{label}_{name}", rls_from=(reset, updates))
            failures += failed

        # The second selection converges after the reset
        start = adp.clean_windows(run, beam, meta["new_measure"], WINDOW, part_last - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after its second reset")
            failures += 1
            continue
        print(f"{label}: beam {beam} new window {start} to {start + WINDOW}, "
              f"{(start - reset2) / adp.ROUND:.1f} rounds after the reset")
        failed, *_ = adp.judge_window(run, beam, start, WINDOW, (user_w, aux_w[second]), beam,
                                      f"{label}_new", rls_from=(reset2, meta["updates"]))
        failures += failed

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_auxsel_hold.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
