#!/usr/bin/env python3
"""Canceller SINR before an element is masked, just after it with the old weights, and after the
solver has tracked the change"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402

WINDOW = 8192
SHORTEST = 2048
RLS_LIMIT_DB = 2.0


def main(folder, cfg, label="adp_mask"):
    print(f"{label}: reading the {cfg} run in {folder}")
    run = adp.Run(folder)
    meta = run.meta
    weights = run.weights(0)
    mask = meta["mask_time"]
    _, part_last = run.part_range()
    failures = 0

    for beam in range(run.n_user):
        reset = meta[f"reset_time_b{beam}"]

        # Measure the converged beam before the mask
        start = adp.clean_windows(run, beam, meta[f"pre_start_b{beam}"], WINDOW,
                                  mask - adp.fbank.PROTO_LEN - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window before the mask")
            failures += 1
            continue
        updates = (meta[f"pre_start_b{beam}"] - 1024 - adp.ROUND * 8 - reset) // adp.ROUND
        failed, v_pre, sinr_pre = adp.judge_window(run, beam, start, WINDOW, weights, beam, f"{label}_pre",
                                                   rls_from=(reset, updates), reference="rls",
                                                   loss_limit=RLS_LIMIT_DB)
        failures += failed
        if v_pre is None:
            continue

        # Measure the old weights on the masked array, until the first post after the mask
        after = run.post_times(beam, mask)
        first = mask + adp.fbank.PROTO_LEN
        last = min((after[0] if after else first + WINDOW) - 2048, first + WINDOW) // adp.HOP * adp.HOP
        if last - first >= SHORTEST:
            dip = adp.Window(run, beam, first, last, *weights, source=beam)
            v_dip, _ = dip.fit_weights()
            sinr_dip = dip.sinr(dip.y_dut, dip.signal(v_dip))
            source = "measured"
        else:
            # Apply the old weights to the new data when the beam posted right after the mask
            first = mask + adp.fbank.PROTO_LEN
            dip = adp.Window(run, beam, first, first + WINDOW, *weights, source=beam)
            sinr_dip = dip.sinr(dip.output_of(v_pre), dip.signal(v_pre))
            source = "from the old weights"
        adp.report(f"{label}_dip_db_b{beam}", sinr_pre[0] - sinr_dip[0])
        adp.report(f"{label}_dip_inband_db_b{beam}", sinr_pre[1] - sinr_dip[1])
        print(f"{label}: beam {beam} SINR {sinr_pre[0]:.2f} dB before the mask, {sinr_dip[0]:.2f} dB "
              f"after it ({source})")

        # Compare the tracked beam with a float RLS that saw the same change
        start = adp.clean_windows(run, beam, meta[f"post_start_b{beam}"], WINDOW, part_last - adp.HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after the mask")
            failures += 1
            continue
        print(f"{label}: beam {beam} measured {(start - mask) / adp.ROUND:.1f} rounds after the mask")
        updates = (meta[f"post_start_b{beam}"] - 1024 - adp.ROUND * 8 - reset) // adp.ROUND
        failed, *_ = adp.judge_window(run, beam, start, WINDOW, weights, beam, f"{label}_post",
                                     rls_from=(reset, updates), reference="rls", loss_limit=RLS_LIMIT_DB)
        failures += failed

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_mask.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
