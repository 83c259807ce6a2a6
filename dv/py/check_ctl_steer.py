#!/usr/bin/env python3
"""Steered beams against the float model"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_fbank as fbank  # noqa: E402

SAMPLE_RATE = 460.8e6
ERROR_LIMIT_DB = -60.0
CW_GAIN_TOLERANCE_DB = 1.5
CW_REJECT_DB = 6.0


def complex_words(tokens):
    """Unpack {im, re} 32-bit hex words into complex values"""
    values = np.array([int(token, 16) for token in tokens], dtype=np.int64)
    real = ((values & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((values >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return real + 1j * imag


def read_meta(path):
    meta = {}
    for line in path.read_text().split("\n"):
        if line.strip():
            key, value = line.split()
            meta[key] = float(value) if "." in value else int(value)
    return meta


def tone_amplitude(samples, times, freq):
    """Amplitude of a complex tone by correlation over the given samples"""
    return abs(np.mean(samples * np.exp(-2j * np.pi * freq / SAMPLE_RATE * (times - times[0]))))


def main(run_dir, cfg):
    run = Path(run_dir)
    print(f"check_ctl_steer: reading results of the {cfg} build in {run}")
    meta = read_meta(run / "steer_meta.txt")
    n_elem, n_user = meta["n_elem"], meta["n_user"]
    sync_time, commit_time = meta["sync_time"], meta["commit_time"]

    # Read the element samples from the sync time on, and the weights as stored
    rows = [line.split() for line in (run / "steer_elements.txt").read_text().split("\n") if line.strip()]
    x = complex_words([token for row in rows for token in row]).reshape(len(rows), n_elem).T
    w = complex_words((run / "steer_weights.txt").read_text().split()).reshape(n_user, 32, 32)[:, :, :n_elem] / 2**14
    print(f"check_ctl_steer: {x.shape[1]} samples of {n_elem} elements, {n_user} beams")

    # Run the float chain with the stored weights
    h = fbank.load_proto()
    g_a, g_s = fbank.load_gains()
    X, m0 = fbank.analysis(x, sync_time, h, g_a)
    y, tau0 = fbank.synthesis(fbank.beamform(X, w), m0, h, g_s)
    print(f"check_ctl_steer: float outputs from time {tau0}, {y.shape[1]} samples")

    # Keep the delivered blocks made from the committed weights alone
    blocks = {b: [] for b in range(n_user)}
    for line in (run / "steer_blocks.txt").read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        beam, tag = int(fields[0]), int(fields[1])
        if tag < commit_time or tag < tau0 or tag + 16 > tau0 + y.shape[1]:
            continue
        blocks[beam].append((tag, complex_words(fields[5:21])))

    # The float model must rebuild noise before it can judge the beams
    failures = 0 if fbank.self_test() else 1
    for beam in range(n_user):
        if not blocks[beam]:
            print(f"check_ctl_steer: beam {beam} has no block to compare")
            failures += 1
            continue
        tags = np.array([tag for tag, _ in blocks[beam]])
        seen = np.concatenate([data for _, data in blocks[beam]])
        times = (tags[:, None] + np.arange(16)[None, :]).ravel()
        expected = y[beam, times - tau0]
        err = fbank.error_db(expected, seen)
        print(f"MEASURE steer_error_db_b{beam} {err:.2f}")
        if err > ERROR_LIMIT_DB:
            print(f"check_ctl_steer: beam {beam} error {err:.2f} dB over {len(tags)} blocks, limit {ERROR_LIMIT_DB} dB")
            failures += 1

        # Measure the tone, full in the beam on the CW and suppressed in the others
        level = tone_amplitude(seen, times, meta["cw_freq"])
        ratio_db = 20 * np.log10(max(level, 1e-9) / meta["cw_amplitude"])
        if beam == meta["cw_beam"]:
            print(f"MEASURE steer_cw_gain_db {ratio_db:.2f}")
            if abs(ratio_db) > CW_GAIN_TOLERANCE_DB:
                print(f"check_ctl_steer: CW beam gain {ratio_db:.2f} dB, expected 0 +- {CW_GAIN_TOLERANCE_DB} dB")
                failures += 1
        else:
            print(f"MEASURE steer_cw_reject_db_b{beam} {-ratio_db:.2f}")
            if -ratio_db < CW_REJECT_DB:
                print(f"check_ctl_steer: beam {beam} passes the CW interferer at {ratio_db:.2f} dB")
                failures += 1

    print("check_ctl_steer: " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_ctl_steer.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
