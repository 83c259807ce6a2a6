#!/usr/bin/env python3
"""Adapt reset inside a post window: the beam is its main beam alone from the reset until a post
computed after it, and converges again from that post"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402

WINDOW = 8192
MAIN_LIMIT_DB = -45.0
ACTIVE_LIMIT_DB = -20.0
RLS_LIMIT_DB = 2.0


def main(folder, cfg, label="adp_reset_window"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = adp.Run(folder)
    meta = run.meta
    weights = run.weights(0)
    beam = meta["beam"]
    reset = meta["window_reset"]
    legit = meta["legit_post"]
    _, part_last = run.part_range()
    failures = 0

    # Check that the canceller does something before the reset that the reset can undo
    start = (meta["first_post"] + 1024) // adp.HOP * adp.HOP
    end = (reset - 512) // adp.HOP * adp.HOP
    error, _, _ = adp.compare_main(run, beam, start, end, weights[0])
    adp.report(f"{label}_before_db", error)
    if error < ACTIVE_LIMIT_DB:
        print(f"{label}: beam {beam} was already close to its main beam before the reset ({error:.2f} dB)")
        failures += 1

    # Compare with the main beam alone from the frame after the reset until the post after R_FLOOR came back
    start = -(-reset // adp.HOP) * adp.HOP
    end = (legit - 2048) // adp.HOP * adp.HOP if legit > 0 else start + 16 * adp.ROUND
    error, worst, worst_tag = adp.compare_main(run, beam, start, end, weights[0])
    adp.report(f"{label}_zeroed_db", error)
    adp.report(f"{label}_zeroed_worst_block_db", worst)
    print(f"{label}: beam {beam} from the reset at {reset} to {end} ({(end - start) / adp.ROUND:.1f} rounds): "
          f"error {error:.2f} dB against the main beam, worst block {worst_tag} at {worst:.2f} dB")
    if error > MAIN_LIMIT_DB or worst > MAIN_LIMIT_DB + 10:
        print(f"{label}: beam {beam} took weights other than zero before a post computed after its reset")
        failures += 1

    # Compare the beam after that post with a float RLS restarted at the reset
    if legit > 0:
        start = adp.clean_windows(run, beam, legit + 1024, WINDOW, part_last - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after its post")
            failures += 1
        else:
            updates = (legit - adp.ROUND * 8 - reset) // adp.ROUND
            failed, *_ = adp.judge_window(run, beam, start, WINDOW, weights, beam, label, rls_from=(reset, updates),
                                         reference="rls", loss_limit=RLS_LIMIT_DB)
            failures += failed
    else:
        failures += 1

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_reset_window.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
