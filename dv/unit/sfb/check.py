#!/usr/bin/env python3
# Reconstruction accuracy of the synthesis bank beats

import sys
from pathlib import Path

import numpy as np

HOP = 16
MIN_DB = 60.0
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767


def saturate(values):
    """Clip both parts to the output sample, which saturates."""
    return np.clip(values.real, SAMPLE_MIN, SAMPLE_MAX) + \
        1j * np.clip(values.imag, SAMPLE_MIN, SAMPLE_MAX)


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
        snr_model = 10 * np.log10(power / np.mean(np.abs(got - want_model) ** 2))
        snr_input = 10 * np.log10(power / np.mean(np.abs(got - want_input) ** 2))
        signal = str(expect[f"signal{beam}"])
        print(f"check: {beam:>4} {signal:>28} {len(got):>8} {clipped:>8} {snr_model:>12.1f} "
              f"{snr_input:>12.1f}")
        if len(got) < 1000 or snr_model < MIN_DB or snr_input < MIN_DB:
            failed = True
    if failed:
        print(f"check: FAILED (error must be at least {MIN_DB:.0f} dB below the signal)")
        sys.exit(1)
    print("check: passed")


if __name__ == "__main__":
    main()
