#!/usr/bin/env python3
"""Canceller output SINR with strong users against a float RLS and the Wiener optimum"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402

WINDOW = 8192

# The block is judged against a float RLS with the same forgetting factor, loading and update
# count, not against the optimum, which a user this strong keeps both of them far from. The
# RLS draws its own snapshot frames, so its misadjustment is a separate draw from the block's.
RLS_LIMIT = 3.0
GAIN_FLOOR = 6.0
FIT_LIMIT = -20.0


def judge_beam(run, beam, start, weights, label):
    """Report the SINR figures of one beam and return its failures"""
    meta = run.meta
    user_w, aux_w = weights
    window = adp.Window(run, beam, start, start + WINDOW, user_w, aux_w, source=beam)
    if window.present.mean() < 0.99:
        print(f"{label}: beam {beam} delivered only {100 * window.present.mean():.1f}% of the window")
        return 1

    # Fit the applied weights and form the references
    v_dut, fit_db = window.fit_weights()
    v_opt = window.wiener()
    v_rls = adp.rls_weights(run, beam, user_w, aux_w, meta[f"reset_time_b{beam}"], meta["updates"],
                            11 + beam)
    results = {
        "none": window.sinr(window.y_main, window.signal(0 * v_dut)),
        "opt": window.sinr(window.output_of(v_opt), window.signal(v_opt)),
        "rls": window.sinr(window.output_of(v_rls), window.signal(v_rls)),
        "dut": window.sinr(window.y_dut, window.signal(v_dut)),
    }

    # Report every figure and both losses
    for name, value in results.items():
        adp.report(f"{label}_sinr_{name}_db_b{beam}", value[0])
        adp.report(f"{label}_sinr_{name}_inband_db_b{beam}", value[1])
    adp.report(f"{label}_fit_db_b{beam}", fit_db)
    for reference in ("opt", "rls"):
        adp.report(f"{label}_loss_{reference}_db_b{beam}", results[reference][0] - results["dut"][0])
        adp.report(f"{label}_loss_{reference}_inband_db_b{beam}",
                   results[reference][1] - results["dut"][1])

    # Judge the beam against the float RLS
    failures = 0
    gain = results["opt"][1] - results["none"][1]
    if gain < GAIN_FLOOR:
        print(f"{label}: beam {beam} optimum gains only {gain:.2f} dB over no canceller, "
              f"limit {GAIN_FLOOR} dB")
        failures += 1
    if fit_db > FIT_LIMIT:
        print(f"{label}: beam {beam} output is not main - w^H aux with fixed weights "
              f"(fit error {fit_db:.2f} dB, limit {FIT_LIMIT} dB)")
        failures += 1
    for band, index in (("full band", 0), ("in band", 1)):
        loss = results["rls"][index] - results["dut"][index]
        if loss > RLS_LIMIT:
            print(f"{label}: beam {beam} SINR {band} is {loss:.2f} dB below the float RLS, "
                  f"limit {RLS_LIMIT} dB")
            failures += 1
    return failures


def main(folder, cfg, label="adp_strong_user"):
    def judge(run, beam, start, weights):
        print(f"{label}: beam {beam} window {start} to {start + WINDOW}")
        return judge_beam(run, beam, start, weights, label)

    return adp.check_measure_windows(folder, cfg, label, WINDOW, judge)


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_adp_strong_user.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
