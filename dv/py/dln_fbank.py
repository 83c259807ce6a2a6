#!/usr/bin/env python3
"""Float filter bank and beamformer model"""

import re
import sys
from pathlib import Path

import numpy as np

N_SUB = 32
HOP = 16
PROTO_LEN = 256
W = np.exp(2j * np.pi / N_SUB)

REPO = Path(__file__).resolve().parents[2]
PROTO_PATH = REPO / "rtl" / "dln_proto_pkg.sv"
FBANK_DOC = REPO / "doc" / "filterbank.rst"

SV_NUMBER = re.compile(r"(-?)\s*(?:(\d+)\s*)?'(s?)([dDhHbBoO])\s*([0-9a-fA-F_xXzZ]+)|(-?\d+)")


def sv_int(match):
    """Convert one SystemVerilog literal match to an int"""
    if match.group(6) is not None:
        return int(match.group(6))
    negate, size, signed, base, digits = match.groups()[:5]
    radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base.lower()]
    value = int(digits.replace("_", ""), radix)
    if signed and size and base.lower() != "d" and value >= 1 << (int(size) - 1):
        value -= 1 << int(size)
    return -value if negate else value


def sv_constant(text, name):
    """Return the integer or integer list assigned to a named SystemVerilog constant"""
    text = re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.S))
    found = re.search(r"\b" + name + r"\b[^=;]*=\s*", text)
    if not found:
        raise ValueError(f"{name} not found")
    start = found.end()
    if text[start:].lstrip().startswith("'{"):
        depth = 0
        for index in range(text.index("'{", start) + 1, len(text)):
            if text[index] == "{":
                depth += 1
            elif text[index] == "}":
                depth -= 1
                if depth == 0:
                    body = text[text.index("'{", start) + 2:index]
                    break
        return [sv_int(item) for item in SV_NUMBER.finditer(body)]
    return sv_int(SV_NUMBER.search(text[start:text.index(";", start)]))


def load_proto(path=PROTO_PATH):
    """Read the prototype h = PROTO_COEF / 2^PROTO_FRAC from the generated table"""
    text = Path(path).read_text()
    coef = np.array(sv_constant(text, "PROTO_COEF"), dtype=float)
    frac = sv_constant(text, "PROTO_FRAC")
    if coef.size != PROTO_LEN:
        raise ValueError(f"PROTO_COEF has {coef.size} entries, expected {PROTO_LEN}")
    return coef / 2.0**frac


def doc_value(text, name):
    """Read a constant written as G_A = 1, G_S = 16.0 or G_A = 2^-3 from the document"""
    found = re.search(r"\b" + name + r"\s*=\s*(2\^\(?(-?\d+)\)?|[-+]?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)", text)
    if not found:
        raise ValueError(f"{name} not found in {FBANK_DOC.name}")
    if found.group(2) is not None:
        return 2.0 ** int(found.group(2))
    return float(found.group(1))


def unity_gains(h):
    """G_A = 1 and the G_S that gives the chain unity gain, measured at DC"""
    x = np.ones((1, HOP * (2 * PROTO_LEN // HOP + 4)), complex)
    X, m0 = analysis(x, 0, h, 1.0)
    y, _ = synthesis(X, m0, h, 1.0)
    return 1.0, 1.0 / np.mean(y.real)


def load_gains(path=FBANK_DOC, h=None):
    """G_A and G_S from the filter bank document, or from the unity-gain rule when it has none

    Only the product G_A * G_S is visible at the ports.
    """
    if Path(path).exists():
        text = Path(path).read_text().replace("``", "")
        try:
            return doc_value(text, "G_A"), doc_value(text, "G_S")
        except ValueError as missing:
            print(f"fbank: {missing}, using the unity-gain rule")
    return unity_gains(load_proto() if h is None else h)


def analysis(x, t0, h, g_a):
    """Analysis bank: x[e, i] has sample time t0 + i, returns X[e, k, j] and the first frame m0

    Only frames whose 256-sample history lies inside x are returned.
    """
    x = np.atleast_2d(np.asarray(x, dtype=complex))
    if t0 % HOP:
        raise ValueError("t0 must be a multiple of 16")
    length = x.shape[1]

    # Pick frames with a full history
    m_first = -(-(t0 + PROTO_LEN - 1 - (HOP - 1)) // HOP)
    m_last = (t0 + length - HOP) // HOP
    if m_last < m_first:
        return np.zeros((x.shape[0], N_SUB, 0), complex), m_first
    frames = np.arange(m_first, m_last + 1)
    t_m = HOP * frames + HOP - 1

    # Gather each frame's history, newest sample first (n = 0)
    index = (t_m - t0)[:, None] - np.arange(PROTO_LEN)[None, :]
    history = x[:, index]

    # Fold the 256 taps into 32 branches and apply W^(k n) by an inverse DFT
    branches = (history * h[None, None, :]).reshape(x.shape[0], len(frames), PROTO_LEN // N_SUB, N_SUB)
    branch_sum = branches.sum(axis=2)
    spectrum = N_SUB * np.fft.ifft(branch_sum, axis=2)

    # Reference the phase to absolute time, W^(-k t_m)
    k = np.arange(N_SUB)
    rotate = W ** (-np.outer(t_m % N_SUB, k))
    X = g_a * spectrum * rotate[None, :, :]
    return X.transpose(0, 2, 1), m_first


def synthesis(Y, m0, h, g_s):
    """Synthesis bank: Y[b, k, j] is frame m0 + j, returns y[b, i] at sample time tau0 + i and tau0

    Output block j needs frames j to j + 15, so only those blocks are returned.
    """
    Y = np.asarray(Y, dtype=complex)
    if Y.ndim == 2:
        Y = Y[None]
    beams, _, count = Y.shape
    blocks = count - (PROTO_LEN // HOP - 1)
    if blocks <= 0:
        return np.zeros((beams, 0), complex), HOP * m0

    # Modulate every frame, sum_k Y W^(k tau) is periodic in tau
    periodic = N_SUB * np.fft.ifft(Y, axis=1)
    taps = np.arange(PROTO_LEN)

    # Overlap-add the frames, frame m covers tau = t_m - 255 to t_m
    span = HOP * (count - 1) + PROTO_LEN
    tau_first = HOP * m0 + HOP - 1 - (PROTO_LEN - 1)
    y = np.zeros((beams, span), complex)
    for j in range(count):
        t_m = HOP * (m0 + j) + HOP - 1
        tau = t_m - (PROTO_LEN - 1) + taps
        picked = periodic[:, tau % N_SUB, j]
        y[:, HOP * j:HOP * j + PROTO_LEN] += h[None, :] * picked

    # Keep complete blocks, tau0 = 16 m0
    offset = HOP * m0 - tau_first
    return g_s * y[:, offset:offset + HOP * blocks], HOP * m0


def beamform(X, w):
    """Beam sums B[b, k, j] = sum_e w[b, k, e] X[e, k, j], weights as stored (no conjugate)"""
    return np.einsum("bke,ekj->bkj", np.asarray(w, dtype=complex), X)


def word_parts(words):
    """Split {im, re} 32-bit words into int64 real and imaginary parts"""
    words = np.asarray(words, dtype=np.int64)
    return ((words & 0xFFFF) ^ 0x8000) - 0x8000, (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000


def part_words(real, imag):
    """Pack 16-bit parts into {im, re} 32-bit words"""
    return (np.asarray(real, dtype=np.int64) & 0xFFFF) | ((np.asarray(imag, dtype=np.int64) & 0xFFFF) << 16)


def round_sat(value, shift):
    """Round exact int64 parts half up at 2^-shift and clip them to 16 bits"""
    return np.clip((value + (1 << (shift - 1))) >> shift, -32768, 32767)


def calibrate_exact(x, c):
    """Calibration multiply of sample words by Q2.14 coefficient words"""
    xr, xi = word_parts(x)
    cr, ci = word_parts(c)
    return part_words(round_sat(xr * cr - xi * ci, 14), round_sat(xr * ci + xi * cr, 14))


def beamform_exact(X, w):
    """Beam sum words over the last axis of subband words X and Q2.14 weight words w"""
    xr, xi = word_parts(X)
    wr, wi = word_parts(w)
    real = np.sum(wr * xr - wi * xi, axis=-1)
    imag = np.sum(wr * xi + wi * xr, axis=-1)
    return part_words(round_sat(real, 14), round_sat(imag, 14))


def cancel_exact(main, aux, v):
    """Canceller output words: main minus conj(v) aux over the last axis, v in Q4.12"""
    mr, mi = word_parts(main)
    ar, ai = word_parts(aux)
    vr, vi = word_parts(v)
    real = (mr << 12) - np.sum(vr * ar + vi * ai, axis=-1)
    imag = (mi << 12) - np.sum(vr * ai - vi * ar, axis=-1)
    return part_words(round_sat(real, 12), round_sat(imag, 12))


def chain(x, t0, w, h, g_a, g_s):
    """Element samples to user beam samples with the canceller idle"""
    X, m0 = analysis(x, t0, h, g_a)
    y, tau0 = synthesis(beamform(X, w), m0, h, g_s)
    return y, tau0


def error_db(reference, measured):
    """Error power relative to reference power, in dB"""
    reference = np.asarray(reference)
    error = np.asarray(measured) - reference
    return 10 * np.log10(np.sum(np.abs(error) ** 2) / np.sum(np.abs(reference) ** 2))


def self_test():
    """Check that the float chain rebuilds wideband noise with pass-through weights"""
    print("fbank: reading prototype and gains")
    h = load_proto()
    g_a, g_s = load_gains()
    print(f"fbank: {h.size} taps, sum {h.sum():.6f}, G_A {g_a:g}, G_S {g_s:g}")

    # Draw noise at -12 dBFS per part
    rng = np.random.default_rng(7)
    elements, length, t0 = 4, 16 * 160, 16 * 1000
    scale = 32768 * 10 ** (-12 / 20)
    x = scale * (rng.standard_normal((elements, length)) + 1j * rng.standard_normal((elements, length)))

    # Pass each element through to one beam
    w = np.zeros((elements, N_SUB, elements), complex)
    for e in range(elements):
        w[e, :, e] = 1.0

    failures = 0
    y, tau0 = chain(x, t0, w, h, g_a, g_s)
    offset = tau0 - t0
    for e in range(elements):
        err = error_db(x[e, offset:offset + y.shape[1]], y[e])
        print(f"MEASURE fbank_recon_db_e{e} {err:.2f}")
        if err > -60:
            failures += 1
            print(f"fbank: element {e} rebuilt with error {err:.2f} dB, limit -60 dB")

    # Check the documented gains against the unity-gain rule
    _, rule_g_s = unity_gains(h)
    if abs(g_a * g_s / rule_g_s - 1) > 1e-3:
        failures += 1
        print(f"fbank: G_A * G_S = {g_a * g_s:g}, the unity-gain rule gives {rule_g_s:g}")

    # Check the analysis bank against a direct evaluation of the formula
    X, m0 = analysis(x[:1], t0, h, g_a)
    m = m0 + 3
    t_m = 16 * m + 15
    n = np.arange(PROTO_LEN)
    direct = np.array([g_a * np.sum(h * x[0, t_m - n - t0] * W ** (-k * (t_m - n))) for k in range(N_SUB)])
    err = error_db(direct, X[0, :, 3])
    print(f"fbank: analysis matches direct sum to {err:.1f} dB")
    if err > -200:
        failures += 1

    print("fbank: self-test " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    sys.exit(0 if self_test() else 1)
