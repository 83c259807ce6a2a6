#!/usr/bin/env python3
"""Helpers for the restart tests: auxiliary selections, calibration changes and windows that no
post disturbs"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_adp as adp  # noqa: E402

WINDOW = 8192
SHORTEST = 2048
KEEP_LIMIT_DB = -25.0


class Run(adp.Run):
    """Run files with the calibration change and the auxiliary selection of each beam"""

    def __init__(self, folder):
        super().__init__(folder)
        self.cal = None
        path = self.folder / "adp_cal.txt"
        if "cal_time" in self.meta:
            words = [int(word, 16) for word in path.read_text().split()]
            self.cal = adp.unpack(words)[:self.n_elem] / 2.0**14

    def x_part(self, source, t0, t1):
        x = super().x_part(source, t0, t1)
        if self.cal is not None:
            first = min(max(self.meta["cal_time"] - t0, 0), x.shape[1])
            x[:, first:] *= self.cal[:, None]
        return x

    def aux_sel(self, beam):
        mask = self.meta.get(f"aux_sel_b{beam}", (1 << self.n_aux) - 1)
        return [a for a in range(self.n_aux) if (mask >> a) & 1]

    def selected(self, weights, beam):
        """User weights and the auxiliary weights that the beam selects"""
        user_w, aux_w = weights
        return user_w, aux_w[self.aux_sel(beam)]


def window_before(run, beam, end, length=WINDOW, margin_after=1024):
    """Latest window of a length that ends by end and starts after the beam's last post"""
    posts = [p for p in run.post_times(beam) if p < end]
    first = (posts[-1] + margin_after) if posts else run.element_first + adp.HISTORY
    start = (end - length) // adp.HOP * adp.HOP
    if start >= first:
        return start, length
    start = -(-first // adp.HOP) * adp.HOP
    length = (end - start) // adp.HOP * adp.HOP
    return (start, length) if length >= SHORTEST else (None, 0)


def weight_change_db(v_new, v_old):
    return adp.db(np.sum(np.abs(v_new - v_old) ** 2) / np.sum(np.abs(v_old) ** 2))


def dip(run, beam, weights, change, v_pre, sinr_pre, label, source=None, required=True):
    """SINR with the weights kept from before the change, from the change until the first post

    Returns the number of failures. The weights fitted to the output over the span must be
    the weights in use before the change. A beam that posts too soon after the change to be
    measured fails only when the measurement is required.
    """
    source = beam if source is None else source
    after = run.post_times(beam, change)
    first = change + adp.fbank.PROTO_LEN
    last = min((after[0] if after else first + WINDOW) - 2048, first + WINDOW) // adp.HOP * adp.HOP
    if last - first < SHORTEST:
        print(f"{label}: beam {beam} posted {(after[0] - change) / adp.ROUND:.1f} rounds after the change, "
              f"too soon to measure the kept weights")
        return 1 if required else 0
    window = adp.Window(run, beam, first, last, *weights, source=source)
    v_dip, fit_db = window.fit_weights()
    sinr_dip = window.sinr(window.y_dut, window.signal(v_dip))
    kept = weight_change_db(v_dip, v_pre)
    adp.report(f"{label}_dip_db_b{beam}", sinr_pre[0] - sinr_dip[0])
    adp.report(f"{label}_dip_inband_db_b{beam}", sinr_pre[1] - sinr_dip[1])
    adp.report(f"{label}_dip_fit_db_b{beam}", fit_db)
    adp.report(f"{label}_kept_weight_change_db_b{beam}", kept)
    print(f"{label}: beam {beam} SINR {sinr_pre[0]:.2f} dB before the change, {sinr_dip[0]:.2f} dB from "
          f"{first} to {last} with the kept weights")
    if kept > KEEP_LIMIT_DB:
        print(f"{label}: beam {beam} weights after the change differ from those before it by {kept:.2f} dB, "
              f"limit {KEEP_LIMIT_DB} dB (the weights in use must stay until the next post)")
        return 1
    return 0
