#!/usr/bin/env python3
"""Stimulus and float reference for the analysis bank unit test."""

import re
import sys
from pathlib import Path

import numpy as np

N_ELEM = 32
N_SUB = 32
HOP = 16
TAPS = 256
G_A = 1.0
SEED = 20261
FULL = 32767

# Reset length in cycles. A frame is expected only if its last sample enters at
# least OUT_MARGIN cycles before the reset (latency budget of 56 plus room).
RESET_CYCLES = 3
OUT_MARGIN = 64

# Element roles, also read by the testbench
WIDEBAND, TONE, STRESS = 0, 1, 2


def load_prototype(root):
    text = (root / "rtl" / "dln_proto_pkg.sv").read_text()
    frac = int(re.search(r"PROTO_FRAC\s*=\s*(\d+)", text).group(1))
    coef = [int(sign + digits) for sign, digits in re.findall(r"(-?)\d+'sd(\d+)", text)]
    if len(coef) != TAPS:
        sys.exit(f"prep: expected {TAPS} coefficients, found {len(coef)}")
    return np.array(coef, dtype=float) / 2.0 ** frac


def to_int16(value):
    return np.clip(np.round(value), -32768, 32767).astype(np.int64)


def element_roles(n_elem):
    """Two stress elements last, tones before them, wideband noise on the rest."""
    tones = max(2, n_elem // 4 - 2)
    roles = np.full(n_elem, WIDEBAND)
    roles[n_elem - 2 - tones:n_elem - 2] = TONE
    roles[n_elem - 2:] = STRESS
    return roles


def timeline_samples(rng, h, length, phase, roles, number):
    """Samples x[e, t] of one timeline, phase = first sample time mod 32.

    With fewer tone elements than tones, each timeline (counted by number) moves on to the
    next tones, so that a few timelines play all of them."""
    t = np.arange(length)
    n_elem = len(roles)
    x = np.zeros((n_elem, length), dtype=complex)

    # Wideband complex Gaussian at -12 dBFS per part
    sigma = 32768 * 10 ** (-12 / 20)
    for e in np.flatnonzero(roles == WIDEBAND):
        x[e] = sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))

    # Tones on and between subband centres, up to near full scale
    tones = [(0.0, 30000), (5.0, 20000), (16.0, 12000), (23.0, 30000), (9.5, 25000),
             (30.27, 8000)]
    tone_elems = np.flatnonzero(roles == TONE)
    for index, e in enumerate(tone_elems):
        band, amplitude = tones[(index + number * len(tone_elems)) % len(tones)]
        offset = rng.uniform(0, 2 * np.pi)
        x[e] = amplitude * np.exp(1j * (2 * np.pi * band / N_SUB * t + offset))

    # Square wave at subband 4 drives the outputs into saturation
    cycle = t % 8
    x[n_elem - 2] = np.where(cycle < 4, FULL, -FULL) + \
        1j * np.where((cycle + 6) % 8 < 4, FULL, -FULL)

    # Full-scale pattern matched to the prototype for one frame, to reach the
    # word-width bounds; random full-scale values elsewhere
    x[n_elem - 1] = rng.choice([-32768, FULL], length) + 1j * rng.choice([-32768, FULL], length)
    end = (length // HOP // 2) * HOP + HOP - 1
    n = np.arange(TAPS)
    steer = np.exp(1j * 2 * np.pi * 3 * (phase + end - n) / N_SUB)
    worst = np.sign(h) * steer
    x[n_elem - 1, end - n] = FULL * (np.sign(worst.real) + 1j * np.sign(worst.imag))

    return to_int16(x.real) + 1j * to_int16(x.imag)


def reference(h, x, frame, phase):
    """X[e, k] of a frame (index in its timeline) from the interface formula.

    Samples before the timeline's first sample are zero."""
    last = HOP * frame + 15
    n = np.arange(TAPS)
    padded = np.concatenate([np.zeros((len(x), TAPS - HOP), dtype=complex), x], axis=1)
    window = padded[:, last - n + TAPS - HOP]
    k = np.arange(N_SUB)
    rotate = np.exp(-2j * np.pi * np.outer(k, phase + last - n) / N_SUB)
    return G_A * (window * h[None, :]) @ rotate.T


def write_stimulus(out, n_elem):
    out.mkdir(parents=True, exist_ok=True)
    root = Path(__file__).resolve().parents[3]
    h = load_prototype(root)
    rng = np.random.default_rng(SEED)
    roles = element_roles(n_elem)
    print(f"prep: {n_elem} elements, {np.sum(roles == WIDEBAND)} wideband, "
          f"{np.sum(roles == TONE)} tones, {np.sum(roles == STRESS)} stress")

    cycles = []
    expected = []

    def emit(valid, gen, tag, slots, data, reset=0):
        for slot in range(slots):
            cycles.append((reset, valid, gen, tag, slot, data[:, slot]))

    def junk():
        return to_int16(rng.uniform(-32768, 32767, (n_elem, HOP))) + \
            1j * to_int16(rng.uniform(-32768, 32767, (n_elem, HOP)))

    zeros = np.zeros((n_elem, HOP), dtype=complex)
    timelines = []

    def timeline(gen, sync_time, frames, cut=None, reset_at=None):
        """Valid frames from sync_time, then a cut fill frame or a reset."""
        x = timeline_samples(rng, h, frames * HOP, sync_time % N_SUB, roles, len(timelines))
        timelines.append(gen)
        checked = 0
        partial = 0
        for f in range(frames):
            tag = (sync_time + HOP * f) % 2 ** 64
            if reset_at is not None and f == reset_at:
                emit(1, gen, tag, 9, x[:, f * HOP:(f + 1) * HOP])
                for _ in range(RESET_CYCLES):
                    cycles.append((1, 0, 0, 0, 0, junk()[:, 0]))
                break
            emit(1, gen, tag, HOP, x[:, f * HOP:(f + 1) * HOP])
            expected.append((len(cycles) - 1, tag, f, reference(h, x, f, sync_time % N_SUB)))
            if f >= TAPS // HOP - 1:
                checked += 1
            else:
                partial += 1
        if cut is not None:
            emit(0, gen, (sync_time + HOP * frames) % 2 ** 64, cut, zeros)
        print(f"prep: generation {gen} from {sync_time:#x}, {partial} frames with a partial "
              f"window and {checked} with a full one")

    # Invalid frames before the first release, the last one cut short. The
    # ingress holds the tag at 0 until then, so only RAM 0 is written and the
    # first timeline meets the RAMs as they power up.
    for i in range(20):
        emit(0, 0, 0, HOP, junk())
    emit(0, 0, 0, 7, junk())

    # Two timelines, each ended by a sync with a fill frame that is cut short
    timeline(1, 0x0000000123456780, 60, cut=5)
    timeline(2, 0xFFFFFFFFFFFFFA10, 60, cut=11)

    # A timeline cut by a reset in mid-frame. Frames still in the pipeline at
    # the reset are lost, so only those that leave it well before are expected.
    timeline(3, 0x0000000000010000, 40, reset_at=30)
    reset_cycle = len(cycles) - RESET_CYCLES
    expected = [item for item in expected if item[0] + OUT_MARGIN < reset_cycle]

    # Restart from reset as the ingress does, then one more timeline
    emit(0, 0, 0, HOP, zeros)
    timeline(1, 0x0000000000000130, 40, cut=3)

    # Flush with invalid frames
    for i in range(4):
        emit(0, 1, 16 * i, HOP, zeros)

    with open(out / "afb_stim.txt", "w") as f:
        f.write(f"{len(cycles)} {n_elem}\n")
        for reset, valid, gen, tag, slot, data in cycles:
            words = " ".join(f"{(int(v.imag) & 0xFFFF) << 16 | (int(v.real) & 0xFFFF):08x}"
                             for v in data)
            f.write(f"{reset} {valid} {gen} {tag:016x} {slot} {words}\n")

    # Expected subbands in output order: slot, lane, element
    with open(out / "afb_expect.txt", "w") as f:
        f.write(f"{len(expected)}\n")
        for _, tag, index, X in expected:
            f.write(f"{tag:016x} {index}\n")
            for slot in range(HOP):
                for lane in range(2):
                    k = lane * 16 + int(f"{slot:04b}"[::-1], 2)
                    for e in range(n_elem):
                        f.write(f"{X[e, k].real:.5f} {X[e, k].imag:.5f}\n")

    with open(out / "afb_roles.txt", "w") as f:
        f.write(" ".join(str(r) for r in roles) + "\n")

    peak = max(np.max(np.abs(X.real)) for _, _, _, X in expected)
    print(f"prep: {len(cycles)} cycles, {len(expected)} frames to check, "
          f"largest expected part {peak:.0f}")


def main():
    write_stimulus(Path(sys.argv[1]), N_ELEM)


if __name__ == "__main__":
    main()
