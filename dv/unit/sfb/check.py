#!/usr/bin/env python3
# Reconstruction accuracy of the synthesis bank beats

import sys
from pathlib import Path

import numpy as np

HOP = 16
MIN_DB = 60.0
MIN_LEAD_BEATS = 16 * 15
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767


def saturate(values):
    """Clip both parts to the output sample, which saturates."""
    return np.clip(values.real, SAMPLE_MIN, SAMPLE_MAX) + \
        1j * np.clip(values.imag, SAMPLE_MIN, SAMPLE_MAX)


def snr_db(got, want, power):
    return 10 * np.log10(power / np.mean(np.abs(got - want) ** 2))


def main():
    run = Path(sys.argv[1])
    expect = np.load(run / "expect.npz")
    beats = np.loadtxt(run / "beats.txt", dtype=np.int64, ndmin=2)
    failed = False
    n_user = int(expect["n_user"])
    print(f"check: {n_user} beams, {len(beats)} beats")
    print(f"check: {'beam':>4} {'signal':>28} {'samples':>8} {'clipped':>8} {'vs model dB':>12} "
          f"{'vs input dB':>12}")
    for beam in range(n_user):
        tags = expect[f"tag{beam}"].astype(np.int64)
        lookup = {int(tag): row for row, tag in enumerate(tags)}
        model = expect[f"model{beam}"]
        source = expect[f"input{beam}"]
        lead = expect[f"lead{beam}"]
        mine = beats[beats[:, 0] == beam]
        got = mine[:, 2] + 1j * mine[:, 3]
        rows = []
        for time in mine[:, 1]:
            row = lookup.get(int(time) & ~(HOP - 1))
            if row is None:
                print(f"check: beam {beam} beat at time {time:#x} is not in a deliverable block")
                failed = True
                rows.append((0, 0))
            else:
                rows.append((row, int(time) & (HOP - 1)))
        rows = np.array(rows)
        want_model = saturate(model[rows[:, 0], rows[:, 1]])
        want_input = saturate(source[rows[:, 0], rows[:, 1]])
        clipped = np.sum(want_model != model[rows[:, 0], rows[:, 1]])
        power = np.mean(np.abs(want_input) ** 2)
        snr_model = snr_db(got, want_model, power)
        snr_input = snr_db(got, want_input, power)
        signal = str(expect[f"signal{beam}"])
        print(f"check: {beam:>4} {signal:>28} {len(got):>8} {clipped:>8} {snr_model:>12.1f} "
              f"{snr_input:>12.1f}")
        if len(got) < 1000 or snr_model < MIN_DB or snr_input < MIN_DB:
            failed = True

        # Repeat the comparison over the first 15 blocks of each run
        first = lead[rows[:, 0]]
        lead_power = np.mean(np.abs(want_input[first]) ** 2) if first.any() else 0.0
        lead_model = snr_db(got[first], want_model[first], lead_power) if first.any() else 0.0
        lead_input = snr_db(got[first], want_input[first], lead_power) if first.any() else 0.0
        print(f"check: {beam:>4} {'leading blocks':>28} {int(first.sum()):>8} {'':>8} "
              f"{lead_model:>12.1f} {lead_input:>12.1f}")
        if first.sum() < MIN_LEAD_BEATS or lead_model < MIN_DB or lead_input < MIN_DB:
            failed = True
    if failed:
        print(f"check: FAILED (error must be at least {MIN_DB:.0f} dB below the signal)")
        sys.exit(1)
    print("check: passed")


if __name__ == "__main__":
    main()
