#!/usr/bin/env python3
"""Tapped calibration, beamformer and canceller words against the exact formulas"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_fbank as fbank  # noqa: E402

N_SUB = fbank.N_SUB
N_LANE = 2


def bitrev4(slot):
    """Reverse the four bits of a slot index"""
    slot = np.asarray(slot, dtype=np.int64)
    return ((slot & 1) << 3) | ((slot & 2) << 1) | ((slot & 4) >> 1) | ((slot & 8) >> 3)


def read_eras(path, n_user, max_elem, max_aux):
    """Weight tables in force: one array of eras per user beam, then the auxiliary set's eras"""
    words = np.fromfile(path, dtype="<u4").astype(np.int64)
    position = 0
    user = []
    for _ in range(n_user):
        count = int(words[position])
        size = count * N_SUB * max_elem
        user.append(words[position + 1:position + 1 + size].reshape(count, N_SUB, max_elem))
        position += 1 + size
    count = int(words[position])
    size = count * max_aux * N_SUB * max_elem
    aux = words[position + 1:position + 1 + size].reshape(count, max_aux, N_SUB, max_elem)
    if position + 1 + size != words.size:
        raise ValueError(f"{path.name} holds {words.size - position - 1 - size} words more than its eras")
    return user, aux


def compare(stage, expected, seen, reported):
    """Count the words that differ, show the first few, and check the count against the SV model's"""
    differ = np.flatnonzero(expected != seen)
    print(f"MEASURE exact_py_{stage}_compared {expected.size}")
    print(f"MEASURE exact_py_{stage}_mismatches {differ.size}")
    for index in differ[:4]:
        print(f"check_dp_exact: {stage} word {index}: expected {int(expected.flat[index]):08x}, "
              f"seen {int(seen.flat[index]):08x}")
    failures = int(differ.size > 0)
    if differ.size != reported:
        print(f"check_dp_exact: {stage}: {differ.size} words differ here, {reported} in the SV model")
        failures += 1
    return failures


def main(run_dir, cfg):
    run = Path(run_dir)
    print(f"check_dp_exact: reading the {cfg} build's taps in {run}")
    meta = list(map(int, (run / "exact_meta.txt").read_text().split()))
    n_elem, n_user, n_aux, max_elem, max_aux, bypass = meta[:6]
    reported = dict(zip(("ingress", "beamformer", "canceller"), meta[6:9]))
    failures = 0

    # Calibration multiply of every tapped element sample
    ingress = np.fromfile(run / "exact_ingress.bin", dtype="<u4").astype(np.int64).reshape(-1, 4)
    x, c, live, seen = ingress.T
    expected = np.where(live == 1, fbank.calibrate_exact(x, c), 0)
    print(f"check_dp_exact: {ingress.shape[0]} element samples, {np.count_nonzero(live == 0)} forced to zero")
    failures += compare("ingress", expected, seen, reported["ingress"])

    # Beam sums of every tapped slot with the tables the SV model had in force
    user, aux = read_eras(run / "exact_eras.bin", n_user, max_elem, max_aux)
    n_beam = n_user + n_aux
    width = 3 + n_user + 1 + 2 * n_elem + 2 * n_beam + 1 + 2 * n_user
    records = np.fromfile(run / "exact_comb.bin", dtype="<u4").astype(np.int64).reshape(-1, width)
    column = 2
    slot = records[:, column]
    column += 1
    user_era = records[:, column:column + n_user]
    column += n_user
    aux_era = records[:, column]
    column += 1
    subbands = records[:, column:column + 2 * n_elem].reshape(-1, n_elem, N_LANE)
    column += 2 * n_elem
    beams = records[:, column:column + 2 * n_beam].reshape(-1, n_beam, N_LANE)
    column += 2 * n_beam
    has_canc = records[:, column] == 1
    column += 1
    canc = records[:, column:column + 2 * n_user].reshape(-1, n_user, N_LANE)
    print(f"check_dp_exact: {records.shape[0]} beamformer slots, {len(aux)} auxiliary tables, "
          f"{sum(len(u) for u in user)} user tables")

    expected = np.zeros_like(beams)
    for lane in range(N_LANE):
        k = 16 * lane + bitrev4(slot)
        for b in range(n_beam):
            if b < n_user:
                w = user[b][user_era[:, b], k, :n_elem]
            else:
                w = aux[aux_era, b - n_user, k, :n_elem]
            expected[:, b, lane] = fbank.beamform_exact(subbands[:, :, lane], w)
    failures += compare("beamformer", expected, beams, reported["beamformer"])

    # Canceller of the beams in bypass, zero weights on the expected auxiliary beams
    rows = np.flatnonzero(has_canc)
    expected_canc = []
    seen_canc = []
    for u in range(n_user):
        if not bypass >> u & 1:
            continue
        for lane in range(N_LANE):
            zero = np.zeros((rows.size, n_aux), dtype=np.int64)
            expected_canc.append(fbank.cancel_exact(expected[rows, u, lane], expected[rows, n_user:, lane], zero))
            seen_canc.append(canc[rows, u, lane])
    failures += compare("canceller", np.concatenate(expected_canc), np.concatenate(seen_canc),
                        reported["canceller"])

    print("check_dp_exact: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_dp_exact.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
