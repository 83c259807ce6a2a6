#!/usr/bin/env python3
"""Canceller outputs across a switch of the auxiliary set: the main beam alone from the switch frame
until the first new post, then converging like an RLS restarted at the switch"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402

PRE_WINDOW = 8192
POST_WINDOW = 8192
MAIN_SPAN = 32768
MAIN_LIMIT_DB = -45.0
ACTIVE_LIMIT_DB = -20.0
RLS_LIMIT_DB = 2.0


def main(folder, cfg, label="adp_auxswitch"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = adp.Run(folder)
    meta = run.meta
    before, after = run.weights(0), run.weights(1)
    switch = meta["switch_time"]
    _, part_last = run.part_range()
    failures = 0

    for beam in range(run.n_user):
        # Report the first set's figures, in a window that ends before the switch blends in
        start = adp.clean_windows(run, beam, meta[f"pre_start_b{beam}"], PRE_WINDOW,
                                  switch - adp.fbank.PROTO_LEN - adp.HISTORY)
        if start is not None:
            adp.judge_window(run, beam, start, PRE_WINDOW, before, beam, f"{label}_pre", judge=False)

        # The weights before the switch must be worth removing, or the next check proves nothing
        first = -(-meta[f"pre_start_b{beam}"] // adp.HOP) * adp.HOP
        error, _, _ = adp.compare_main(run, beam, first, switch - 512, before[0])
        adp.report(f"{label}_before_db_b{beam}", error)
        if error < ACTIVE_LIMIT_DB:
            print(f"{label}: beam {beam} was close to its main beam before the switch ({error:.2f} dB)")
            failures += 1

        # Compare with the main beam alone from the switch frame until the first post after it
        first_post = meta.get(f"first_post_after_b{beam}", switch + MAIN_SPAN + 4096)
        end = min(first_post - 2048, switch + MAIN_SPAN) // adp.HOP * adp.HOP
        error, worst, worst_tag = adp.compare_main(run, beam, switch, end, after[0])
        adp.report(f"{label}_main_error_db_b{beam}", error)
        adp.report(f"{label}_main_worst_block_db_b{beam}", worst)
        print(f"{label}: beam {beam} from the switch at {switch} to {end}: error {error:.2f} dB "
              f"against the main beam, worst block {worst_tag} at {worst:.2f} dB")
        if error > MAIN_LIMIT_DB or worst > MAIN_LIMIT_DB + 10:
            print(f"{label}: beam {beam} is not the main beam alone after the switch "
                  f"(limit {MAIN_LIMIT_DB} dB, {MAIN_LIMIT_DB + 10} dB for a block)")
            failures += 1

        # Compare the second set's convergence with a float RLS restarted at the switch
        source = meta["new_source"] if beam == meta["repoint_beam"] else beam
        start = adp.clean_windows(run, beam, meta[f"post_start_b{beam}"], POST_WINDOW, part_last - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after the switch")
            failures += 1
            continue
        posts = run.post_times(beam, switch, start)
        print(f"{label}: beam {beam} measured from {(start - switch) / adp.ROUND:.1f} rounds after the switch, "
              f"{len(posts)} posts since")
        updates = (meta[f"post_start_b{beam}"] - 1024 - adp.ROUND * 8 - switch) // adp.ROUND
        failed, *_ = adp.judge_window(run, beam, start, POST_WINDOW, after, source, f"{label}_post",
                                      rls_from=(switch, updates), reference="rls", loss_limit=RLS_LIMIT_DB)
        failures += failed

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_auxswitch.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
