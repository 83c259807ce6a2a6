#!/usr/bin/env python3
"""Canceller outputs across a re-point that changes only some auxiliary beams: the beams that do
not use them keep adapting with their SINR, the restarted beams follow the restart rules"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402
import dln_adp_restart as restart  # noqa: E402

WINDOW = 8192
MAIN_SPAN = 32768
MAIN_LIMIT_DB = -45.0
KEPT_LIMIT_DB = 1.0
RLS_LIMIT_DB = 2.0
RESTART_DELAY = 240


def main(folder, cfg, label="adp_repoint_aux"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = restart.Run(folder)
    meta = run.meta
    switch = meta["switch_time"]
    restart_at = switch + (RESTART_DELAY if "mask_time" in meta else 0)
    _, part_last = run.part_range()
    failures = 0

    for beam in range(run.n_user):
        before = run.selected(run.weights(0), beam)
        after = run.selected(run.weights(1), beam)
        restarted = meta[f"restarted_b{beam}"]
        keeps = meta[f"keeps_b{beam}"]
        zeroed = restarted and not keeps
        print(f"{label}: beam {beam} uses auxiliary beams {run.aux_sel(beam)}, "
              f"{'zeroed' if zeroed else 'kept' if keeps else 'not restarted'}")

        # Measure the beam just before the switch
        start, length = restart.window_before(run, beam, switch - adp.fbank.PROTO_LEN - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window before the switch")
            failures += 1
            continue

        # The beam has converged for only 48 or more updates here, so the window is only reported
        _, v_pre, sinr_pre = adp.judge_window(run, beam, start, length, before, beam, f"{label}_pre",
                                              judge=False)
        if v_pre is None:
            failures += 1
            continue
        window = adp.Window(run, beam, start, start + length, *before, source=beam)
        v_opt = window.wiener()
        loss_pre = window.sinr(window.output_of(v_opt), window.signal(v_opt))[0] - sinr_pre[0]

        # A zeroed beam is its main beam alone from the switch until its first post, and a
        # kept beam keeps its weights
        first_post = meta.get(f"first_post_after_b{beam}", switch + MAIN_SPAN + 4096)
        if zeroed:
            end = min(first_post - 2048, switch + MAIN_SPAN) // adp.HOP * adp.HOP
            error, worst, worst_tag = adp.compare_main(run, beam, switch, end, after[0])
            adp.report(f"{label}_main_error_db_b{beam}", error)
            adp.report(f"{label}_main_worst_block_db_b{beam}", worst)
            print(f"{label}: beam {beam} from the switch at {switch} to {end}: error {error:.2f} dB against "
                  f"the main beam, worst block {worst_tag} at {worst:.2f} dB")
            if error > MAIN_LIMIT_DB or worst > MAIN_LIMIT_DB + 10:
                print(f"{label}: beam {beam} is not its main beam alone after the switch")
                failures += 1
        elif keeps:
            failures += restart.dip(run, beam, after, switch, v_pre, sinr_pre, label)
        else:
            failures += restart.dip(run, beam, after, switch, v_pre, sinr_pre, f"{label}_steady",
                                    required=False)

        # Measure after the post that followed the switch
        source = meta["new_source"] if beam == meta["repoint_beam"] else beam
        post = meta[f"post_start_b{beam}"]
        start = adp.clean_windows(run, beam, post, WINDOW, part_last - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after its post at {post - 1024}")
            failures += 1
            continue
        print(f"{label}: beam {beam} measured from {start}, {(start - switch) / adp.ROUND:.1f} rounds after "
              f"the switch")
        if restarted:
            updates = (post - 1024 - adp.ROUND * 8 - restart_at) // adp.ROUND
            failed, *_ = adp.judge_window(run, beam, start, WINDOW, after, source, f"{label}_post",
                                          rls_from=(restart_at, updates), reference="rls",
                                          loss_limit=RLS_LIMIT_DB)
            failures += failed
            continue
        _, _, sinr_post = adp.judge_window(run, beam, start, WINDOW, after, source, f"{label}_post",
                                           judge=False)
        if sinr_post is None:
            failures += 1
            continue
        window = adp.Window(run, beam, start, start + WINDOW, *after, source=source)
        v_opt = window.wiener()
        loss_post = window.sinr(window.output_of(v_opt), window.signal(v_opt))[0] - sinr_post[0]
        adp.report(f"{label}_sinr_change_db_b{beam}", sinr_post[0] - sinr_pre[0])
        adp.report(f"{label}_loss_change_db_b{beam}", loss_post - loss_pre)
        print(f"{label}: beam {beam} SINR {sinr_pre[0]:.2f} dB before the switch and {sinr_post[0]:.2f} dB "
              f"after it, {loss_pre:.2f} and {loss_post:.2f} dB below the optimum")
        if loss_post - loss_pre > KEPT_LIMIT_DB:
            print(f"{label}: beam {beam} lost {loss_post - loss_pre:.2f} dB against the optimum across a "
                  f"switch that did not touch it, limit {KEPT_LIMIT_DB} dB")
            failures += 1

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_repoint_aux.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
