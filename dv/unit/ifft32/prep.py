#!/usr/bin/env python3
"""Stimulus and bit-exact expected points for the inverse FFT unit test."""

import sys
from pathlib import Path

import numpy as np

N_POINT = 32
HOP = 16
SEED = 3232
FULL_POS = 32767
FULL_NEG = -32768

# Stage word and twiddle format of the synthesis bank
STAGE_W = 18
TWID_FRAC = 14
STAGE_MAX = (1 << (STAGE_W - 1)) - 1
STAGE_MIN = -(1 << (STAGE_W - 1))

# Frames without any clip must match the float transform at least this far below the signal
MIN_FLOAT_DB = 60.0

# Reset in mid-traffic: slot of the frame where it starts, and its length in cycles
RESET_SLOT = 6
RESET_CYCLES = 10
CUT_LENGTH = 9

# Inverse FFT latency in cycles. A frame whose points are still inside at a reset is not checked.
LATENCY = 26


def bitrev5(value):
    return int(f"{value:05b}"[::-1], 2)


# Twiddles exp(j 2 pi e / 32) for e = 0 to 15, parts rounded to nearest in Q2.14
TWID = [(int(np.round(np.cos(2 * np.pi * e / N_POINT) * (1 << TWID_FRAC))),
         int(np.round(np.sin(2 * np.pi * e / N_POINT) * (1 << TWID_FRAC)))) for e in range(16)]

# Natural subband index held at each arrival position (lane l of slot j is position 2 j + l)
POSITION_SUBBAND = [bitrev5(p) for p in range(N_POINT)]


class Stats:
    def __init__(self):
        self.product_high = np.zeros(6, dtype=np.int64)
        self.product_low = np.zeros(6, dtype=np.int64)
        self.sum_clip = np.zeros(6, dtype=np.int64)
        self.largest_product = np.zeros(6, dtype=np.int64)


def sat(value):
    return np.clip(value, STAGE_MIN, STAGE_MAX)


def ifft_model(frames, stats=None):
    """Bit-exact inverse FFT of frames[f, k] (natural order), points in natural order."""
    re = np.array(frames.real[:, POSITION_SUBBAND], dtype=np.int64)
    im = np.array(frames.imag[:, POSITION_SUBBAND], dtype=np.int64)
    clipped = np.zeros(len(frames), dtype=bool)
    for stage in range(1, 6):
        span = 1 << (stage - 1)
        next_re = re.copy()
        next_im = im.copy()
        for p in range(N_POINT):
            if p & span:
                continue
            cos, sin = TWID[(p % span) * HOP // span]
            a_re, a_im = re[:, p], im[:, p]
            b_re, b_im = re[:, p + span], im[:, p + span]

            # Round and clip the product on its own
            q_re = (b_re * cos - b_im * sin + (1 << (TWID_FRAC - 1))) >> TWID_FRAC
            q_im = (b_re * sin + b_im * cos + (1 << (TWID_FRAC - 1))) >> TWID_FRAC
            t_re, t_im = sat(q_re), sat(q_im)

            # Butterfly with saturating sums
            sums = (a_re + t_re, a_im + t_im, a_re - t_re, a_im - t_im)
            next_re[:, p], next_im[:, p] = sat(sums[0]), sat(sums[1])
            next_re[:, p + span], next_im[:, p + span] = sat(sums[2]), sat(sums[3])

            # Count clips per stage
            over = np.zeros(len(frames), dtype=bool)
            for q in (q_re, q_im):
                over |= (q > STAGE_MAX) | (q < STAGE_MIN)
            for value in sums:
                over |= (value > STAGE_MAX) | (value < STAGE_MIN)
            clipped |= over
            if stats is not None:
                for q in (q_re, q_im):
                    stats.product_high[stage] += np.count_nonzero(q > STAGE_MAX)
                    stats.product_low[stage] += np.count_nonzero(q < STAGE_MIN)
                    stats.largest_product[stage] = max(stats.largest_product[stage], int(q.max()))
                for value in sums:
                    stats.sum_clip[stage] += np.count_nonzero((value > STAGE_MAX) | (value < STAGE_MIN))
        re, im = next_re, next_im
    return re, im, clipped


def full_scale_tone(point, phase=0.0):
    k = np.arange(N_POINT)
    tone = 32767.0 * np.exp(-2j * np.pi * k * point / N_POINT + 1j * phase)
    return np.round(tone.real) + 1j * np.round(tone.imag)


def corner_frames():
    """Full-scale corner vectors in natural subband order."""
    k = np.arange(N_POINT)
    ones = np.ones(N_POINT)
    alternate = np.where(k % 2 == 0, FULL_POS, FULL_NEG)
    inverse = np.where(k % 2 == 0, FULL_NEG, FULL_POS)
    by_lane = np.array([FULL_POS if p % 2 == 0 else FULL_NEG for p in POSITION_SUBBAND])
    by_slot = np.array([FULL_POS if (p // 2) % 2 == 0 else FULL_NEG for p in POSITION_SUBBAND])
    frames = [
        FULL_POS * ones, FULL_NEG * ones, 1j * FULL_POS * ones, 1j * FULL_NEG * ones,
        (FULL_POS + 1j * FULL_POS) * ones, (FULL_POS + 1j * FULL_NEG) * ones,
        (FULL_NEG + 1j * FULL_POS) * ones, (FULL_NEG + 1j * FULL_NEG) * ones,
        alternate, 1j * alternate, alternate + 1j * inverse, alternate + 1j * alternate[::-1],
        by_lane, 1j * by_lane, by_slot, 1j * by_slot, by_lane + 1j * by_slot,
    ]
    for point in range(N_POINT):
        frames.append(full_scale_tone(point))
        frames.append(full_scale_tone(point, np.pi / 4))
    for subband in (0, 5, 16, 31):
        impulse = np.zeros(N_POINT, dtype=complex)
        impulse[subband] = FULL_NEG + 1j * FULL_NEG
        frames.append(impulse)
    return [np.asarray(frame, dtype=complex) for frame in frames]


def random_frames(rng):
    frames = []

    # Uniform over the whole 16-bit range
    for _ in range(200):
        frames.append(rng.integers(FULL_NEG, FULL_POS + 1, N_POINT)
                      + 1j * rng.integers(FULL_NEG, FULL_POS + 1, N_POINT))

    # Every part at one of the two limits
    for _ in range(100):
        frames.append(rng.choice([FULL_NEG, FULL_POS], N_POINT)
                      + 1j * rng.choice([FULL_NEG, FULL_POS], N_POINT))

    # Gaussian at -24 dBFS per part, which rarely clips
    sigma = 32768 * 10 ** (-24 / 20)
    for _ in range(150):
        value = sigma * (rng.standard_normal(N_POINT) + 1j * rng.standard_normal(N_POINT))
        frames.append(np.clip(np.round(value.real), FULL_NEG, FULL_POS)
                      + 1j * np.clip(np.round(value.imag), FULL_NEG, FULL_POS))
    return frames


def check_model(frames):
    """The model against the float transform on the frames that nothing clips."""
    re, im, clipped = ifft_model(frames)
    clean = ~clipped
    if np.count_nonzero(clean) < 100:
        sys.exit(f"prep: only {np.count_nonzero(clean)} frames without a clip for the float check")
    exact = np.fft.ifft(frames[clean], axis=1) * N_POINT
    error = (re[clean] + 1j * im[clean]) - exact
    ratio = 10 * np.log10(np.mean(np.abs(exact) ** 2) / np.mean(np.abs(error) ** 2))
    largest = max(np.abs(error.real).max(), np.abs(error.imag).max())
    print(f"prep: model against the float transform on {np.count_nonzero(clean)} unclipped frames: "
          f"error {ratio:.1f} dB below the signal, largest {largest:.2f} LSB")
    if ratio < MIN_FLOAT_DB:
        sys.exit(f"prep: FAILED, the model is less than {MIN_FLOAT_DB:.0f} dB from the float transform")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    # Corner frames first, then the random ones shuffled
    corners = corner_frames()
    others = random_frames(rng)
    order = rng.permutation(len(others))
    frames = np.array(corners + [others[i] for i in order])
    print(f"prep: {len(corners)} corner frames, {len(others)} random frames")
    for part in (frames.real, frames.imag):
        if part.min() < FULL_NEG or part.max() > FULL_POS or np.any(part != np.round(part)):
            sys.exit("prep: FAILED, a stimulus part is not a 16-bit integer")
    check_model(frames)

    stats = Stats()
    re, im, clipped = ifft_model(frames, stats)
    print(f"prep: {'stage':>5} {'products > max':>15} {'products < min':>15} "
          f"{'sums clipped':>13} {'largest product':>16}")
    for stage in range(1, 6):
        print(f"prep: {stage:>5} {stats.product_high[stage]:>15} {stats.product_low[stage]:>15} "
              f"{stats.sum_clip[stage]:>13} {stats.largest_product[stage]:>16}")
    print(f"prep: {np.count_nonzero(clipped)} of {len(frames)} frames clip somewhere")

    # Require products past the positive limit at every stage with a multiplier that can reach it
    for stage in range(3, 6):
        if stats.product_high[stage] == 0:
            sys.exit(f"prep: FAILED, no stage {stage} product passes the positive limit")

    # Cycle stream: whole frames, a cut-short frame, a reset in mid-frame, more whole frames
    cut_at = len(frames) // 3
    reset_at = 2 * len(frames) // 3
    cycles = []
    parity = 0
    for index in range(len(frames)):
        if index == cut_at:
            cut = rng.integers(FULL_NEG, FULL_POS + 1, N_POINT) * (1 + 1j)
            for slot in range(CUT_LENGTH):
                cycles.append(dict(rst=0, odd=parity, slot=slot, data=cut, frame=None))
            parity ^= 1
        if index == reset_at:
            for slot in range(HOP):
                rst = int(slot >= RESET_SLOT)
                cycles.append(dict(rst=rst, odd=parity, slot=slot, data=frames[index], frame=None))
            for _ in range(RESET_CYCLES - (HOP - RESET_SLOT)):
                cycles.append(dict(rst=1, odd=parity, slot=0, data=frames[index], frame=None))
            parity ^= 1
        for slot in range(HOP):
            cycles.append(dict(rst=0, odd=parity, slot=slot, data=frames[index], frame=index))
        parity ^= 1

    # Drop the frames that a reset meets before their last point is out
    resets = [number for number, cycle in enumerate(cycles) if cycle["rst"]]
    for number, cycle in enumerate(cycles):
        if cycle["frame"] is not None and cycle["slot"] == 0:
            last = number + HOP - 1 + LATENCY
            if any(number <= reset <= last for reset in resets):
                for offset in range(HOP):
                    cycles[number + offset]["frame"] = None

    # Stimulus: rst, odd, slot, then lanes 1 and 0 as {im, re} of 16 bits
    with open(out / "stim.hex", "w") as file:
        for cycle in cycles:
            word = (cycle["rst"] << 1) | cycle["odd"]
            word = (word << 4) | cycle["slot"]
            for lane in (1, 0):
                value = cycle["data"][POSITION_SUBBAND[2 * cycle["slot"] + lane]]
                word = (word << 16) | (int(value.imag) & 0xFFFF)
                word = (word << 16) | (int(value.real) & 0xFFFF)
            file.write(f"{word:018x}\n")

    # Expected output of each input cycle: a check flag, then points n + 16 and n as {im, re}
    checked = 0
    with open(out / "expect.hex", "w") as file:
        for cycle in cycles:
            word = int(cycle["frame"] is not None)
            for point in (cycle["slot"] + HOP, cycle["slot"]):
                if cycle["frame"] is None:
                    part_re, part_im = 0, 0
                else:
                    part_re = int(re[cycle["frame"], point])
                    part_im = int(im[cycle["frame"], point])
                word = (word << STAGE_W) | (part_im & ((1 << STAGE_W) - 1))
                word = (word << STAGE_W) | (part_re & ((1 << STAGE_W) - 1))
            checked += cycle["frame"] is not None
            file.write(f"{word:019x}\n")

    with open(out / "params.txt", "w") as file:
        file.write(f"{len(cycles)} {checked // HOP}\n")
    print(f"prep: {len(cycles)} cycles, {checked // HOP} of {len(frames)} frames to check, "
          f"cut-short frame before frame {cut_at}, reset before frame {reset_at}")
    print(f"prep: wrote stim.hex, expect.hex and params.txt to {out}")


if __name__ == "__main__":
    main()
