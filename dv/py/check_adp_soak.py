#!/usr/bin/env python3
"""Canceller outputs while one beam re-points every 50 us: the steady beams keep their SINR, the
re-pointed beam stays its main beam alone"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402
import dln_adp_restart as restart  # noqa: E402

WINDOW = 8192
MAIN_LIMIT_DB = -45.0
KEPT_LIMIT_DB = 1.0

# Blocks from a commit's T on are made from its weights alone, and blocks from T - 240 on
# already hold frames of the next commit
TRANSITION = 15 * adp.HOP


def main(folder, cfg, label="adp_soak"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = restart.Run(folder)
    meta = run.meta
    commits = [meta[f"commit_time_{i}"] for i in range(meta["commits"])]
    moving = meta["repoint_beam"]
    failures = 0

    for beam in range(run.n_user):
        if beam == moving:
            # Between commits the beam is its main beam alone under the set that is active
            worst_error = -300.0
            for i in range(len(commits) - 1):
                weights = run.weights((i + 1) % 2)
                first, last = commits[i], commits[i + 1] - TRANSITION
                error, worst, worst_tag = adp.compare_main(run, beam, first, last, weights[0])
                print(f"{label}: beam {beam} from {first} to {last}: error {error:.2f} dB against the main "
                      f"beam, worst block {worst_tag} at {worst:.2f} dB")
                worst_error = max(worst_error, error)
                if error > MAIN_LIMIT_DB or worst > MAIN_LIMIT_DB + 10:
                    print(f"{label}: beam {beam} is not its main beam alone while it restarts every 50 us")
                    failures += 1
            adp.report(f"{label}_main_error_db_b{beam}", worst_error)
            continue

        # The steady beams use the same weights in both sets
        weights = run.selected(run.weights(0), beam)
        losses = []
        for when, start, length in (
                ("pre", *restart.window_before(run, beam, commits[0] - adp.fbank.PROTO_LEN - adp.HISTORY)),
                ("during", adp.clean_windows(run, beam, meta[f"post_start_b{beam}"], WINDOW,
                                             commits[-1] - adp.HISTORY), WINDOW)):
            if start is None:
                print(f"{label}: beam {beam} has no clean window {when} the commits")
                failures += 1
                break
            _, _, sinr = adp.judge_window(run, beam, start, length, weights, beam, f"{label}_{when}",
                                          judge=False)
            if sinr is None:
                failures += 1
                break
            window = adp.Window(run, beam, start, start + length, *weights, source=beam)
            v_opt = window.wiener()
            losses.append(window.sinr(window.output_of(v_opt), window.signal(v_opt))[0] - sinr[0])
            print(f"{label}: beam {beam} {when} the commits from {start}: SINR {sinr[0]:.2f} dB, "
                  f"{losses[-1]:.2f} dB below the optimum")
        if len(losses) == 2:
            adp.report(f"{label}_loss_change_db_b{beam}", losses[1] - losses[0])
            if losses[1] - losses[0] > KEPT_LIMIT_DB:
                print(f"{label}: beam {beam} lost {losses[1] - losses[0]:.2f} dB against the optimum while "
                      f"the commits ran, limit {KEPT_LIMIT_DB} dB")
                failures += 1

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_soak.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
