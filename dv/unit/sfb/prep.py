#!/usr/bin/env python3
# Stimulus and expected values for the synthesis bank testbench

import re
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]

# Filter bank constants (interface specification, Filter bank constants)
G_A = 1.0
G_S = 16.0 / G_A

# Beams of the build being written (write_stimulus sets it)
N_USER = 4
HOP = 16
N_SUB = 32
TAPS = 256
FULL_SCALE = 32768.0
W = np.exp(2j * np.pi / N_SUB)

# Cycles from a block's classification to its outcome, the cycle that writes its first sample
# (Filter banks, Block delivery)
OUTCOME_DELAY = 14

# Sink modes: always ready, ready 7 cycles in 8, stalled, ready every other cycle
READY, RANDOM, STALL, HALF = 0, 1, 2, 3

# Beam signals in order, moved on by one set of beams per timeline when the build has
# fewer beams than signals
SIGNALS = ("noise", "tones", "noise", "edge")
SIGNAL_NAMES = {"noise": "noise -12 dBFS", "tones": "three tones", "edge": "edge tone"}
STIM_BITS = 1 + 2 + 1 + 4 + 64 + 4


def parse_int(text):
    text = text.strip().replace("_", "")
    sign = -1 if text.startswith("-") else 1
    text = text.lstrip("+-")
    if "'" in text:
        base_char = text.split("'")[1].lstrip("sS")[0].lower()
        digits = text.split("'")[1].lstrip("sS")[1:]
        return sign * int(digits, {"d": 10, "h": 16, "b": 2, "o": 8}[base_char])
    return sign * int(text)


def load_proto():
    path = ROOT / "rtl" / "dln_proto_pkg.sv"
    text = re.sub(r"//[^\n]*", "", path.read_text())
    frac = int(re.search(r"PROTO_FRAC\s*=\s*(\d+)", text).group(1))
    body = text[text.index("PROTO_COEF"):]
    body = body[body.index("'{") + 2:body.index("}")]
    coef = np.array([parse_int(v) for v in body.split(",") if v.strip()], dtype=float)
    assert len(coef) == TAPS, f"prototype has {len(coef)} taps"
    print(f"prep: prototype from {path.name}, {TAPS} taps, PROTO_FRAC {frac}, "
          f"sum {coef.sum() / 2**frac:.6f}")
    return coef / 2**frac


def bitrev4(value):
    return int(f"{value:04b}"[::-1], 2)


class Scenario:
    """Frame sequence in arrival order, as the canceller would deliver it."""

    def __init__(self, rng):
        self.rng = rng
        self.frames = []
        self.gen = 0
        self.tag = 0
        self.mode_at = {}
        self.reset = None
        self.epoch = [0] * N_USER
        self.epoch_at = {}

    def add(self, length, valid, samples=None):
        if samples is None:
            samples = np.zeros((N_USER, length), dtype=complex)
        self.frames.append(dict(length=length, valid=valid, gen=self.gen, tag=self.tag,
                                samples=samples, timeline=None))
        self.tag += HOP

    def invalid(self, count):
        for _ in range(count):
            self.add(HOP, False)

    def cut(self, length):
        self.add(length, False)

    def timeline(self, count, tag, signals, cut=None):
        self.gen = (self.gen + 1) % 16
        self.tag = tag
        first = len(self.frames)
        for i in range(count):
            length = cut[1] if cut and cut[0] == i else HOP
            self.add(length, True, signals[:, i * HOP:i * HOP + length])
        return first

    def mode(self, frame, mode):
        self.mode_at[frame] = mode

    def set_epoch(self, frame, beam, epoch):
        """Commit that switches the beam at frame, even to the epoch number it carries."""
        self.epoch_at.setdefault(frame, {})[beam] = epoch


def beam_signals(number):
    """Signal of each beam in timeline number."""
    return [SIGNALS[(beam + number * N_USER) % len(SIGNALS)] for beam in range(N_USER)]


def make_signals(rng, count, number):
    n = count * HOP
    t = np.arange(n)
    sigma = FULL_SCALE * 10 ** (-12 / 20)
    x = np.zeros((N_USER, n), dtype=complex)
    kinds = beam_signals(number)
    # Wideband noise at -12 dBFS per part
    for beam in [b for b in range(N_USER) if kinds[b] == "noise"]:
        x[beam] = sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    # Three tones, one at a subband centre
    for beam in [b for b in range(N_USER) if kinds[b] == "tones"]:
        for freq, amp in ((3.0 / 32, 0.25), (-7.37 / 32, 0.2), (12.81 / 32, 0.2)):
            x[beam] += amp * FULL_SCALE * np.exp(2j * np.pi * freq * t +
                                                 1j * rng.uniform(0, 2 * np.pi))
    # A tone on a subband edge over low noise
    for beam in [b for b in range(N_USER) if kinds[b] == "edge"]:
        x[beam] = 0.5 * FULL_SCALE * np.exp(2j * np.pi * (5.5 / 32) * t)
        x[beam] += sigma * 0.01 * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    return x


def build(rng):
    sc = Scenario(rng)
    tl_len = (400, 300, 120, 80)
    signals = [make_signals(rng, n, number) for number, n in enumerate(tl_len)]

    # Before the first release: invalid frames and a cut-short frame
    sc.invalid(3)
    sc.cut(7)

    # Timeline 1: its tags cross 2^32, modem ready, then random stalls and a long stall
    first = sc.timeline(tl_len[0], (1 << 32) - 150 * HOP, signals[0])
    sc.mode(0, READY)
    sc.mode(first + 180, RANDOM)
    sc.mode(first + 260, HALF)
    sc.mode(first + 290, STALL)
    sc.mode(first + 322, READY)
    for beam in range(N_USER):
        sc.set_epoch(first + 60 + 12 * beam, beam, 1 + beam)
        sc.set_epoch(first + 110 + 8 * beam, beam, 1 + beam)
        sc.set_epoch(first + 250, beam, 20 + beam)
    timelines = [(first, signals[0])]

    # Re-sync with a long realignment: every old block completes
    sc.invalid(20)
    sc.cut(5)
    first = sc.timeline(tl_len[1], 0x0123_4567_89AB_0000, signals[1])
    sc.mode(first + 100, RANDOM)
    sc.mode(first + 150, STALL)
    for beam in range(N_USER):
        sc.set_epoch(first + 40 + beam, beam, 40 + beam)
    timelines.append((first, signals[1]))
    reset_frame = first + 156
    sc.mode(reset_frame + 1, READY)

    # Re-sync with a short realignment: the last old blocks are dropped
    sc.invalid(5)
    sc.cut(3)
    first = sc.timeline(tl_len[2], 0x0000_0000_0010_0000, signals[2])
    sc.mode(first + 60, RANDOM)
    for beam in range(N_USER):
        sc.set_epoch(first + 30, beam, 77)
    timelines.append((first, signals[2]))

    # Re-sync whose cut-short frame is the 15th frame after the last valid one, then a
    # valid frame cut short, which the ingress never sends, to show that it breaks the timeline
    sc.invalid(14)
    sc.cut(10)
    first = sc.timeline(tl_len[3], 0x7FFF_FFFF_FFFF_0000, signals[3], cut=(40, 9))
    sc.mode(first, READY)
    timelines.append((first, signals[3]))

    # Drain
    sc.invalid(20)

    # Per-cycle stream
    cycles = []
    mode = READY
    epoch = [0] * N_USER
    for index, frame in enumerate(sc.frames):
        mode = sc.mode_at.get(index, mode)
        for beam, value in sc.epoch_at.get(index, {}).items():
            epoch[beam] = value
        frame["epoch"] = list(epoch)
        frame["switch"] = [beam in sc.epoch_at.get(index, {}) for beam in range(N_USER)]
        frame["start"] = len(cycles)
        for slot in range(frame["length"]):
            cycles.append(dict(frame=index, slot=slot, mode=mode, rst=False))

    # Reset in mid-traffic at slot 10, released on the first cycle of the next frame
    start = sc.frames[reset_frame]["start"]
    for cycle in range(start + 10, sc.frames[reset_frame + 1]["start"]):
        cycles[cycle]["rst"] = True
    reset_cycles = (start + 10, sc.frames[reset_frame + 1]["start"])

    # First frame of the run each frame belongs to, a timeline or its part after the reset
    for number, (first, _) in enumerate(timelines):
        for i in range(tl_len[number]):
            sc.frames[first + i]["timeline"] = number
            sc.frames[first + i]["offset"] = i * HOP
            after_reset = first <= reset_frame < first + i
            sc.frames[first + i]["run_first"] = reset_frame + 1 if after_reset else first
    return sc, cycles, timelines, reset_cycles


def analysis(sc, h):
    """Subband samples from the float analysis formula, on the stream in arrival order.

    The samples before a frame cut short read as zero, as the analysis bank reads the samples
    before the SYNC_TIME of a timeline (Filter banks).
    """
    k = np.arange(N_SUB)[:, None]
    n = np.arange(TAPS)[None, :]
    kernel = h[None, :] * W ** (k * n)
    past = np.zeros((N_USER, TAPS), dtype=complex)
    cut_before = False
    for frame in sc.frames:
        if cut_before:
            past = np.zeros((N_USER, TAPS), dtype=complex)
        past = np.concatenate([past, frame["samples"]], axis=1)[:, -TAPS:]
        end = HOP - 1 + TAPS - frame["length"]
        window = np.concatenate([past, np.zeros((N_USER, HOP), dtype=complex)], axis=1)
        window = window[:, end - np.arange(TAPS)]
        t_m = frame["tag"] + HOP - 1
        rot = W ** (-(np.arange(N_SUB) * (t_m % N_SUB)))
        x = G_A * rot[None, :] * (window @ kernel.T)
        y = np.round(x.real).clip(-32768, 32767) + 1j * np.round(x.imag).clip(-32768, 32767)
        frame["subbands"] = y
        cut_before = frame["length"] < HOP


def classify(sc, cycles):
    """Delivery decisions: one history entry per frame end, the block frame 15 entries back."""
    blank = dict(complete=False, valid=False, gen=0, frame=None)
    hist = [blank] * 16
    frame_open = False
    decisions = []
    pending = None
    for number, cycle in enumerate(cycles):
        if cycle["rst"]:
            hist = [blank] * 16
            frame_open = False
            pending = None
            continue
        if pending is not None:
            decisions.append((number, pending))
            pending = None
        frame = sc.frames[cycle["frame"]]
        slot = cycle["slot"]
        if slot == HOP - 1 or (slot == 0 and frame_open):
            entry = dict(complete=(slot == HOP - 1 and frame_open), valid=frame["valid"],
                         gen=frame["gen"], frame=cycle["frame"])
            hist = [entry] + hist[:-1]
            pending = list(hist)
        if slot == 0:
            frame_open = True
        elif slot == HOP - 1:
            frame_open = False

    # Carry each classification to its outcome, and lose the ones that a reset overtakes
    reset_at = [number for number, cycle in enumerate(cycles) if cycle["rst"]]
    decisions = [(number + OUTCOME_DELAY, window) for number, window in decisions
                 if not any(number < r <= number + OUTCOME_DELAY for r in reset_at)]

    # Switches by beam, timeline and tag
    switches = {}
    for frame in sc.frames:
        for beam in range(N_USER):
            if frame["switch"][beam]:
                switches.setdefault((beam, frame["timeline"]), []).append(
                    (frame["tag"], frame["epoch"][beam]))

    # Frames F + 16 to F + 240 decide the block, and its own frames F to F + 240 only
    blocks = []
    for decide_cycle, window in decisions:
        block = window[15]
        if not (block["valid"] and block["complete"]):
            continue
        later_ok = all(e["complete"] and e["gen"] == block["gen"] for e in window[:15])
        cls = 3 if later_ok else 2
        frame = sc.frames[block["frame"]]
        tag = frame["tag"]
        epochs = [frame["epoch"][b] for b in range(N_USER)]

        # TRANS for a switch at frame T with T - 240 <= F < T
        trans = []
        keep = []
        for b in range(N_USER):
            hits = [(t, e) for t, e in switches.get((b, frame["timeline"]), [])
                    if tag < t <= tag + 240]
            trans.append(int(bool(hits)))
            keep.append(int(bool(hits) and all(e == epochs[b] for _, e in hits)))

        # Position among the first 15 blocks of the run
        lead = -1
        if frame["timeline"] is not None:
            position = block["frame"] - frame["run_first"]
            lead = position if 0 <= position < 15 else -1
        frames = [e["frame"] for e in window[:16]]
        blocks.append(dict(cls=cls, frame=block["frame"], frames=frames, decide=decide_cycle,
                           epoch=epochs, trans=trans, keep=keep, lead=lead))
    return blocks


def synthesis(sc, block, h):
    """Float synthesis formula for the 16 samples of one block."""
    tag = sc.frames[block["frame"]]["tag"]
    tau = tag + np.arange(HOP)
    y = np.zeros((N_USER, HOP), dtype=complex)
    for index in block["frames"]:
        frame = sc.frames[index]
        t_m = frame["tag"] + HOP - 1
        taps = tau + TAPS - 1 - t_m
        assert np.all((taps >= 0) & (taps < TAPS))
        mod = W ** (np.arange(N_SUB)[:, None] * (tau[None, :] % N_SUB))
        y += h[taps][None, :] * (frame["subbands"] @ mod)
    return G_S * y


def write_stimulus(out, n_user):
    global N_USER
    N_USER = n_user
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(2024)
    h = load_proto()
    sc, cycles, timelines, reset_cycles = build(rng)
    print(f"prep: {N_USER} beams, {len(sc.frames)} frames, {len(cycles)} cycles, "
          f"reset at cycles {reset_cycles}")
    analysis(sc, h)
    blocks = classify(sc, cycles)

    # Stimulus, one line per cycle
    digits = -(-(STIM_BITS + N_USER * (8 + 1 + 2 * 32)) // 4)
    with open(out / "stim.hex", "w") as f:
        for cycle in cycles:
            frame = sc.frames[cycle["frame"]]
            slot = cycle["slot"]
            word = int(cycle["rst"])
            word = (word << 2) | cycle["mode"]
            word = (word << 1) | int(frame["valid"])
            word = (word << 4) | frame["gen"]
            word = (word << 64) | frame["tag"]
            word = (word << 4) | slot
            for beam in reversed(range(N_USER)):
                word = (word << 8) | frame["epoch"][beam]
            for beam in reversed(range(N_USER)):
                word = (word << 1) | int(frame["switch"][beam])
            for beam in reversed(range(N_USER)):
                for lane in (1, 0):
                    value = frame["subbands"][beam, lane * 16 + bitrev4(slot)]
                    word = (word << 16) | (int(value.imag) & 0xFFFF)
                    word = (word << 16) | (int(value.real) & 0xFFFF)
            f.write(f"{word:0{digits}x}\n")

    # First cycle of the run of ready cycles that holds each cycle
    ready_run = np.zeros(len(cycles) + 64, dtype=int)
    run = 0
    for number in range(len(ready_run)):
        ready = number >= len(cycles) or (cycles[number]["mode"] == READY and not cycles[number]["rst"])
        if not ready:
            run = number + 1
        ready_run[number] = run

    # Countable blocks in decision order, with their index among countable blocks
    countable = 0
    expect = {b: [] for b in range(N_USER)}
    with open(out / "blocks.txt", "w") as f:
        for block in blocks:
            frame = sc.frames[block["frame"]]
            newest = sc.frames[block["frames"][0]]
            segment = 2 * frame["gen"] + int(block["decide"] >= reset_cycles[0])
            seg_start = sc.frames[timelines[frame["timeline"]][0]]["start"]
            if block["decide"] >= reset_cycles[0]:
                seg_start = max(seg_start, reset_cycles[1])
            latency_ok = int(ready_run[newest["start"] + 48] <= seg_start)
            fields = [f"{frame['tag']:016x}", block["cls"], segment, countable, block["decide"],
                      newest["start"], latency_ok, block["lead"]]
            for beam in range(N_USER):
                fields += [block["epoch"][beam], block["trans"][beam], block["keep"][beam]]
            f.write(" ".join(str(v) for v in fields) + "\n")
            countable += 1
            if block["cls"] == 3:
                y = synthesis(sc, block, h)
                first, signal = timelines[frame["timeline"]]
                x = signal[:, frame["offset"]:frame["offset"] + HOP]
                for beam in range(N_USER):
                    expect[beam].append((frame["tag"], y[beam], x[beam], block["lead"] >= 0))

    # Expected samples for the data check
    arrays = {}
    for beam in range(N_USER):
        arrays[f"tag{beam}"] = np.array([e[0] for e in expect[beam]], dtype=np.uint64)
        arrays[f"model{beam}"] = np.array([e[1] for e in expect[beam]])
        arrays[f"input{beam}"] = np.array([e[2] for e in expect[beam]])
        arrays[f"lead{beam}"] = np.array([e[3] for e in expect[beam]], dtype=bool)
        kinds = {beam_signals(number)[beam] for number in range(len(timelines))}
        names = sorted(SIGNAL_NAMES[kind] for kind in kinds)
        arrays[f"signal{beam}"] = np.array(", ".join(names))
    arrays["n_user"] = np.array(N_USER)
    np.savez(out / "expect.npz", **arrays)

    stall = [c for c, cycle in enumerate(cycles) if cycle["mode"] == STALL]
    first_random = next(c for c, cycle in enumerate(cycles) if cycle["mode"] != READY)
    with open(out / "params.txt", "w") as f:
        f.write(f"{len(cycles)} {countable} {reset_cycles[0]} {reset_cycles[1]} "
                f"{stall[0]} {first_random} {N_USER}\n")
    counts = np.bincount([b["cls"] for b in blocks], minlength=4)
    lead = sum(1 for b in blocks if b["cls"] == 3 and b["lead"] >= 0)
    keep = sum(1 for b in blocks if b["cls"] == 3 and b["keep"][0])
    print(f"prep: blocks ending a timeline {counts[2]}, deliverable {counts[3]}, "
          f"{lead} of them leading a run, {keep} with TRANS on beam 0 from a switch that "
          f"keeps the epoch")
    print(f"prep: wrote stim.hex, blocks.txt, expect.npz and params.txt to {out}")


def main():
    write_stimulus(Path(sys.argv[1]), N_USER)


if __name__ == "__main__":
    main()
