#!/usr/bin/env python3
"""Adaptive canceller references: run files, weight fit, Wiener and RLS solutions, SINR"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_fbank as fbank  # noqa: E402

N_SUB = 32
HOP = 16
ROUND = 1024
SAMPLE_RATE = 460.8e6
USER_BAND = 72.0e6
HISTORY = 512
ELEMENT_CHUNK = 8


def unpack(words):
    """Split {im, re} 32-bit words into complex values"""
    words = np.asarray(words, dtype=np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return real + 1j * imag


def read_meta(path):
    meta = {}
    for line in Path(path).read_text().split("\n"):
        fields = line.split()
        if len(fields) == 2:
            value = fields[1]
            meta[fields[0]] = float(value) if any(c in value for c in ".e") else int(value)
    return meta


def db(value):
    return 10 * np.log10(max(float(value), 1e-30))


class Run:
    """Files written by an adp test in its run folder"""

    def __init__(self, folder):
        self.folder = Path(folder)
        self.meta = read_meta(self.folder / "adp_meta.txt")
        meta = self.meta
        self.n_elem, self.n_user, self.n_aux = meta["n_elem"], meta["n_user"], meta["n_aux"]
        self.h = fbank.load_proto()
        self.g_a, self.g_s = fbank.load_gains()

        # Element samples, one row per sample time
        raw = np.fromfile(self.folder / "adp_elements.bin", dtype="<u4")
        self.elements = raw.reshape(-1, self.n_elem)
        self.element_first = meta["element_first"]

        # Float parts of the tracked sources, one row per sample time
        self.part_first = meta.get("part_dump_first", 0)
        self.part_sources = meta.get("part_sources", 0)
        path = self.folder / "adp_parts.bin"
        if self.part_sources and path.exists():
            raw = np.fromfile(path, dtype="<u4")
            self.parts = raw.reshape(-1, self.part_sources, self.n_elem)
        else:
            self.parts = np.zeros((0, 0, self.n_elem), np.uint32)

        # Delivered blocks per beam
        raw = np.fromfile(self.folder / "adp_blocks.bin", dtype="<u4").reshape(-1, 20)
        self.blocks = {}
        for beam in range(self.n_user):
            rows = raw[raw[:, 0] == beam]
            tags = rows[:, 1].astype(np.int64) | (rows[:, 2].astype(np.int64) << 32)
            self.blocks[beam] = (tags, rows[:, 3], unpack(rows[:, 4:]))

        # Counter reads that came back non-zero
        self.events = []
        path = self.folder / "adp_events.txt"
        if path.exists():
            for line in path.read_text().split("\n"):
                fields = line.split()
                if len(fields) == 4:
                    self.events.append((fields[0], int(fields[1]), int(fields[2]), int(fields[3])))

    def x(self, t0, t1):
        """Element samples x[e, i] at sample times t0 + i"""
        first = t0 - self.element_first
        if first < 0 or t1 - self.element_first > self.elements.shape[0]:
            raise ValueError(f"element samples {t0} to {t1} are not in the dump")
        return unpack(self.elements[first:t1 - self.element_first]).T

    def x_part(self, source, t0, t1):
        """Float part of one tracked source at the elements"""
        first = t0 - self.part_first
        if first < 0 or t1 - self.part_first > self.parts.shape[0]:
            raise ValueError(f"parts {t0} to {t1} are not in the dump")
        x = unpack(self.parts[first:t1 - self.part_first, source]).T / self.meta["part_scale"]

        # A masked element carries nothing from its mask time on
        if "mask_element" in self.meta:
            x[self.meta["mask_element"], max(self.meta["mask_time"] - t0, 0):] = 0
        return x

    def part_range(self):
        return self.part_first, self.part_first + self.parts.shape[0]

    def weights(self, index):
        """User weights w[b, k, e] and auxiliary weights a[a, k, e] of a weight file"""
        words = (self.folder / f"adp_weights_{index}.txt").read_text().split()
        values = unpack([int(word, 16) for word in words]) / 2.0**14
        values = values.reshape(self.n_user + self.n_aux, N_SUB, 32)[:, :, :self.n_elem]
        return values[:self.n_user], values[self.n_user:]

    def output(self, beam, t0, t1):
        """Beam output at times t0 to t1 - 1, NaN where no block was delivered"""
        y = np.full(t1 - t0, np.nan + 0j)
        tags, _, data = self.blocks[beam]
        for tag, samples in zip(tags, data):
            if tag + HOP > t0 and tag < t1:
                first = max(tag, t0)
                last = min(tag + HOP, t1)
                y[first - t0:last - t0] = samples[first - tag:last - tag]
        return y

    def post_times(self, beam, after=-(1 << 62), before=1 << 62):
        return [t for name, b, t, _ in self.events if name == "post" and b == beam and after < t <= before]


def analyse(run, x, t0):
    """Analysis bank in element chunks, X[e, k, j] for frames m0 + j"""
    chunks = []
    m0 = None
    for first in range(0, x.shape[0], ELEMENT_CHUNK):
        X, m0 = fbank.analysis(x[first:first + ELEMENT_CHUNK], t0, run.h, run.g_a)
        chunks.append(X)
    return np.concatenate(chunks), m0


def synth(run, Y, m0, w0, w1):
    """Synthesis of frames Y[..., k, j], cut to sample times w0 to w1 - 1"""
    Y = np.asarray(Y)
    shape = Y.shape[:-2]
    y, tau0 = fbank.synthesis(Y.reshape((-1,) + Y.shape[-2:]), m0, run.h, run.g_s)
    if w0 < tau0 or w1 > tau0 + y.shape[1]:
        raise ValueError(f"synthesis covers {tau0} to {tau0 + y.shape[1]}, window {w0} to {w1}")
    return y[:, w0 - tau0:w1 - tau0].reshape(shape + (w1 - w0,))


def cancel(B, A, v):
    """Y[k, j] = B[k, j] - sum_a conj(v[k, a]) A[a, k, j]"""
    return B - np.einsum("ka,akj->kj", np.conj(v), A)


class Window:
    """Float subband data of one beam over an output window [w0, w1)"""

    def __init__(self, run, beam, w0, w1, user_w, aux_w, source=None):
        self.run, self.beam, self.w0, self.w1 = run, beam, w0, w1
        t0, t1 = w0 - HISTORY, w1 + HISTORY
        X, self.m0 = analyse(run, run.x(t0, t1), t0)
        self.B = np.einsum("ke,ekj->kj", user_w[beam], X)
        self.A = np.einsum("ake,ekj->akj", aux_w, X)
        self.y_main = synth(run, self.B, self.m0, w0, w1)
        self.y_dut = run.output(beam, w0, w1)
        self.present = ~np.isnan(self.y_dut)

        # Desired user alone, in the main and the auxiliary beams
        self.Bs = self.As = None
        if source is not None:
            Xs, _ = analyse(run, run.x_part(source, t0, t1), t0)
            self.Bs = np.einsum("ke,ekj->kj", user_w[beam], Xs)
            self.As = np.einsum("ake,ekj->akj", aux_w, Xs)

    def regressors(self):
        """Output of each (subband, auxiliary beam) alone, r[k * n_aux + a, i]"""
        n_aux = self.A.shape[0]
        rows = []
        for k in range(N_SUB):
            Yk = np.zeros_like(self.A)
            Yk[:, k, :] = self.A[:, k, :]
            rows.append(synth(self.run, Yk, self.m0, self.w0, self.w1))
        return np.concatenate(rows).reshape(N_SUB * n_aux, -1)

    def fit_weights(self):
        """Canceller weights v[k, a] that best explain the delivered output, and the fit error in dB"""
        keep = self.present
        R = self.regressors()[:, keep].T
        d = (self.y_main - self.y_dut)[keep]
        c = np.linalg.solve(R.conj().T @ R, R.conj().T @ d)
        residual = d - R @ c
        error = db(np.sum(np.abs(residual) ** 2) / np.sum(np.abs(self.y_dut[keep]) ** 2))
        return np.conj(c).reshape(N_SUB, -1), error

    def wiener(self, without_user=True):
        """Per-subband Wiener solution v = Raa^-1 E[a conj(main)]

        By default the desired user's own part is left out of the data. The blocking matrix keeps
        the user out of the auxiliary beams, so the ensemble solution is the same, but over a
        finite window a strong user's chance correlation with the auxiliary beams would pull the
        estimate away from the optimum.
        """
        A, B = self.A, self.B
        if without_user:
            A, B = A - self.As, B - self.Bs
        v = np.zeros((N_SUB, A.shape[0]), complex)
        for k in range(N_SUB):
            Raa = A[:, k, :] @ A[:, k, :].conj().T
            r = A[:, k, :] @ B[k].conj()
            v[k] = np.linalg.lstsq(Raa, r, rcond=None)[0]
        return v

    def signal(self, v):
        """Desired user's part of the output under weights v"""
        return synth(self.run, cancel(self.Bs, self.As, v), self.m0, self.w0, self.w1)

    def output_of(self, v):
        return synth(self.run, cancel(self.B, self.A, v), self.m0, self.w0, self.w1)

    def sinr(self, y, s):
        """Full-band and in-band SINR of output y whose desired part is s"""
        keep = ~np.isnan(y)
        y, s = y[keep], s[keep]
        rest = y - s
        full = db(np.sum(np.abs(s) ** 2) / np.sum(np.abs(rest) ** 2))
        taper = np.hanning(len(y))
        freq = np.fft.fftfreq(len(y), 1.0 / SAMPLE_RATE)
        band = np.abs(freq - self.run.meta[f"user_offset_b{self.beam}"]) < USER_BAND
        S = np.abs(np.fft.fft(s * taper)) ** 2
        N = np.abs(np.fft.fft(rest * taper)) ** 2
        inband = db(np.sum(S[band]) / np.sum(N[band]))
        return full, inband


def rls_weights(run, beam, user_w, aux_w, start_time, updates, seed, input_shift=None):
    """Exponentially weighted RLS after a number of updates, one random snapshot frame per round

    The solution is computed directly as (lambda^n delta I + sum lambda^(n-i) a a^H)^-1 sum
    lambda^(n-i) a conj(main), which is what the recursion reaches in exact arithmetic. The
    input shift of the run applies unless another one is given.
    """
    meta = run.meta
    lam = 1.0 - 2.0 ** -meta["lambda_shift"]
    shift = meta["input_shift"] if input_shift is None else input_shift
    delta = (meta["delta"] / 256.0 * 2.0 ** shift) ** 2
    rng = np.random.default_rng(seed)
    first_frame = -(-start_time // HOP)
    n_aux = aux_w.shape[0]
    R = np.zeros((N_SUB, n_aux, n_aux), complex)
    z = np.zeros((N_SUB, n_aux), complex)
    for i in range(updates):
        m = first_frame + ROUND // HOP * i + int(rng.integers(ROUND // HOP))
        t0 = HOP * m - (fbank.PROTO_LEN - HOP)
        X, _ = fbank.analysis(run.x(t0, t0 + fbank.PROTO_LEN), t0, run.h, run.g_a)
        main = np.einsum("ke,ek->k", user_w[beam], X[:, :, 0])
        aux = np.einsum("ake,ek->ak", aux_w, X[:, :, 0])
        R = lam * R + np.einsum("ak,bk->kab", aux, aux.conj())
        z = lam * z + aux.T * main.conj()[:, None]
    R += lam**updates * delta * np.eye(n_aux)[None]
    return np.array([np.linalg.solve(R[k], z[k]) for k in range(N_SUB)])


def clean_windows(run, beam, start, length, limit, margin_after=1024, margin_before=2048):
    """First window of a length at or after start that no post of the beam disturbs

    A post read at time P flipped the weights before P, and not before the previous read, so
    blocks from P + 16 on are clean and blocks ending well before P are too.
    """
    posts = sorted(run.post_times(beam))
    start = -(-start // HOP) * HOP
    while start + length <= limit:
        hit = [p for p in posts if start - margin_after < p < start + length + margin_before]
        if not hit:
            return start
        start = ((max(hit) + margin_after) // HOP + 1) * HOP
    return None


def check_measure_windows(folder, cfg, label, length, judge):
    """Judge every beam of a run over its first clean window from the measurement time

    judge(run, beam, start, weights) returns the beam's failures, with weights the tables
    of the first load. Returns True if nothing failed.
    """
    print(f"{label}: reading the {cfg} run in {folder}")
    run = Run(folder)
    measure_time = run.meta["measure_time"]
    weights = run.weights(0)
    failures = 0 if fbank.self_test() else 1
    _, part_last = run.part_range()

    for beam in range(run.n_user):
        # Pick a window from the measurement time on that no post of this beam touches
        start = clean_windows(run, beam, measure_time, length, part_last - HISTORY)
        if start is None:
            print(f"{label}: beam {beam} has no clean window after {measure_time}")
            failures += 1
            continue
        failures += judge(run, beam, start, weights)

    print(f"{label}: " + ("FAILED" if failures else "passed"))
    return failures == 0


def compare_main(run, beam, w0, w1, user_w, segment=16384):
    """Error of the delivered output against the main beam alone (no canceller), per block

    Returns the error over the span in dB, the worst block's error in dB and its tag.
    """
    error = power = 0.0
    worst = (-300.0, None)
    for first in range(w0, w1, segment):
        last = min(first + segment, w1)
        t0, t1 = first - HISTORY, last + HISTORY
        X, m0 = analyse(run, run.x(t0, t1), t0)
        y_main = synth(run, np.einsum("ke,ekj->kj", user_w[beam], X), m0, first, last)
        y_dut = run.output(beam, first, last)
        keep = ~np.isnan(y_dut)
        diff = np.where(keep, y_dut - y_main, 0)
        error += np.sum(np.abs(diff) ** 2)
        power += np.sum(np.abs(y_main[keep]) ** 2)
        block_error = np.sum(np.abs(diff.reshape(-1, HOP)) ** 2, axis=1)
        block_power = np.sum(np.abs(y_main.reshape(-1, HOP)) ** 2, axis=1)
        mean_power = np.mean(block_power)
        index = int(np.argmax(block_error))
        if db(block_error[index] / mean_power) > worst[0]:
            worst = (db(block_error[index] / mean_power), first + HOP * index)
    return db(error / power), worst[0], worst[1]


def report(name, value):
    print(f"MEASURE {name} {value:.2f}")


def judge_window(run, beam, start, length, weights, source, label, rls_from=None, reference="opt",
                 judge=True, loss_limit=3.0, gain_floor=6.0, fit_limit=-20.0):
    """SINR of the delivered output over one window against the Wiener optimum or a float RLS

    rls_from gives the reset time and update count of the float RLS, and optionally its input
    shift. With judge false the figures are only reported. Returns the number of failures, the
    weights fitted to the output and its SINR.
    """
    user_w, aux_w = weights
    window = Window(run, beam, start, start + length, user_w, aux_w, source=source)
    if window.present.mean() < 0.99:
        print(f"{label}: beam {beam} delivered only {100 * window.present.mean():.1f}% of {start} to {start + length}")
        return 1, None, None

    # Fit the weights in use to the delivered output
    v_dut, fit_db = window.fit_weights()
    results = {"none": window.sinr(window.y_main, window.signal(0 * v_dut))}
    v_opt = window.wiener()
    results["opt"] = window.sinr(window.output_of(v_opt), window.signal(v_opt))
    v_mmse = window.wiener(without_user=False)
    results["mmse"] = window.sinr(window.output_of(v_mmse), window.signal(v_mmse))
    if rls_from is not None:
        v_rls = rls_weights(run, beam, user_w, aux_w, rls_from[0], rls_from[1], 11 + beam, *rls_from[2:])
        results["rls"] = window.sinr(window.output_of(v_rls), window.signal(v_rls))
    results["dut"] = window.sinr(window.y_dut, window.signal(v_dut))

    # Report every figure
    for name, value in results.items():
        report(f"{label}_sinr_{name}_db_b{beam}", value[0])
        report(f"{label}_sinr_{name}_inband_db_b{beam}", value[1])
    loss = [results[reference][i] - results["dut"][i] for i in (0, 1)]
    gain = results["opt"][1] - results["none"][1]
    report(f"{label}_fit_db_b{beam}", fit_db)
    report(f"{label}_sinr_loss_db_b{beam}", loss[0])
    report(f"{label}_sinr_loss_inband_db_b{beam}", loss[1])
    if not judge:
        return 0, v_dut, results["dut"]

    # Judge the beam
    failures = 0
    if gain < gain_floor:
        print(f"{label}: beam {beam} optimum gains only {gain:.2f} dB over no canceller, limit {gain_floor} dB")
        failures += 1
    if fit_db > fit_limit:
        print(f"{label}: beam {beam} output is not main - w^H aux with fixed weights "
              f"(fit error {fit_db:.2f} dB, limit {fit_limit} dB)")
        failures += 1
    for band, value in zip(("full band", "in band"), loss):
        if value > loss_limit:
            print(f"{label}: beam {beam} SINR {band} is {value:.2f} dB below the {reference} reference, "
                  f"limit {loss_limit} dB")
            failures += 1
    return failures, v_dut, results["dut"]
