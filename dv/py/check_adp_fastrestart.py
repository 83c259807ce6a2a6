#!/usr/bin/env python3
"""Canceller outputs while restarts come faster than the stated spacing: zeros after resets and
auxiliary switches, the weights in use after mask restarts, until the first post after the last"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402
import dln_adp_restart as restart  # noqa: E402

WINDOW = 8192
MAIN_LIMIT_DB = -45.0

# Blocks from a switch's T on are made from its weights alone, and blocks from T - 240 on
# already hold frames of the next switch
TRANSITION = 15 * adp.HOP


def main(folder, cfg, label="adp_fastrestart"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = restart.Run(folder)
    meta = run.meta
    count = meta["restarts"]
    switches = [meta[f"switch_at_{i}"] for i in range(count)]
    masks = [meta[f"mask_at_{i}"] for i in range(count)]
    moving = meta["moving_beam"]
    failures = 0

    for beam in range(run.n_user):
        first = meta[f"first_restart_b{beam}"]
        first_post = meta.get(f"first_post_after_b{beam}")
        if first_post is None:
            print(f"{label}: beam {beam} never posted after the restarts")
            failures += 1
            continue
        end = (first_post - 2048) // adp.HOP * adp.HOP

        if meta[f"zeroed_b{beam}"]:
            # The main beam alone, under the user weights active in each stretch
            edges = [first] + ([s for s in switches if s > first] if beam == moving else []) + [end]
            worst_error = -300.0
            for i in range(len(edges) - 1):
                index = (i + 1) % 2 if beam == moving else 0
                start = -(-edges[i] // adp.HOP) * adp.HOP
                stop = (edges[i + 1] - (TRANSITION if i < len(edges) - 2 else 0)) // adp.HOP * adp.HOP
                error, worst, worst_tag = adp.compare_main(run, beam, start, stop, run.weights(index)[0])
                print(f"{label}: beam {beam} from {start} to {stop}: error {error:.2f} dB against the main "
                      f"beam, worst block {worst_tag} at {worst:.2f} dB")
                worst_error = max(worst_error, error)
                if error > MAIN_LIMIT_DB or worst > MAIN_LIMIT_DB + 10:
                    print(f"{label}: beam {beam} is not its main beam alone before its first post")
                    failures += 1
            adp.report(f"{label}_main_error_db_b{beam}", worst_error)
            continue

        # The weights in use when the mask restarts begin, kept until the first post. A window
        # that received no skip can still post just after the first mask, so the reference is
        # taken two rounds after it, and checked against the weights before it where the beam's
        # last post leaves room for a window there.
        weights = run.selected(run.weights(0), beam)
        start = -(-(masks[0] + 2 * adp.ROUND) // adp.HOP) * adp.HOP
        v_ref, fit_ref = adp.Window(run, beam, start, start + WINDOW, *weights).fit_weights()
        adp.report(f"{label}_fit_first_db_b{beam}", fit_ref)
        references = [("after the first mask", v_ref)]
        start, length = restart.window_before(run, beam, masks[0] - adp.fbank.PROTO_LEN - adp.HISTORY)
        if start is not None:
            v_pre, fit_pre = adp.Window(run, beam, start, start + length, *weights).fit_weights()
            adp.report(f"{label}_fit_pre_db_b{beam}", fit_pre)
            references.append(("before the restarts", v_pre))
        else:
            print(f"{label}: beam {beam} posted too close to the first mask for a window before it")
        v_kept, fit_db = adp.Window(run, beam, end - WINDOW, end, *weights).fit_weights()
        for when, v_old in references:
            change = restart.weight_change_db(v_kept, v_old)
            adp.report(f"{label}_kept_weight_change_db_b{beam}", change)
            print(f"{label}: beam {beam} weights before its first post {change:.2f} dB from those {when} "
                  f"(fit {fit_db:.2f} dB)")
            if change > restart.KEEP_LIMIT_DB:
                print(f"{label}: beam {beam} did not keep its weights through the mask restarts, "
                      f"limit {restart.KEEP_LIMIT_DB} dB")
                failures += 1

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_fastrestart.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
