#!/usr/bin/env python3
"""Write the problems and the float solutions for the back-substitution unit test."""

import os
import sys

import numpy as np

R_W = 27
R_MAX = 2 ** (R_W - 1) - 1
DIAG_MAX = 2 ** (R_W - 1) - 1
N_SUB = 32
WIN_PAIRS = 16
SOL_FRAC = 14
WGT_FRAC = 12
WGT_LIMIT = 7.9

# Arithmetic of the back-substitution as the architecture document states it: the
# reciprocal is within RECIP_REL of 1/r, the row sum is within ACC_LSB R LSB per auxiliary
# beam of its exact value in each part, and each solution element is rounded to nearest at
# Q4.14 before the rows above use it.
RECIP_REL = 2.0 ** -13
ACC_LSB = 1.0

# The bias figure takes only elements whose row sum error stays below 1/128 of a weight
# LSB, so that the mean sees the rounding of the last two steps and nothing else.
BIAS_ACC_LIMIT = 1.0 / 128

# Per build: user beams, auxiliary beams, pairs, seed
BUILDS = {"large": (4, 8, 1400, 31), "small": (2, 4, 1400, 32)}


def upper_from_data(rng, n, rows, scales, corr):
    """Upper triangular factor of a random data matrix, real positive diagonal."""
    data = rng.standard_normal((rows, n)) + 1j * rng.standard_normal((rows, n))
    if corr > 0:
        common = rng.standard_normal((rows, 1)) + 1j * rng.standard_normal((rows, 1))
        gains = np.exp(2j * np.pi * rng.uniform(size=n))
        data = corr * common * gains + (1 - corr) * data
    data = data * scales
    _, r = np.linalg.qr(data)
    phase = np.diag(r) / np.maximum(np.abs(np.diag(r)), 1e-300)
    return np.conj(phase)[:, None] * r


def solve(r, z, sel):
    """Float solution over the selected rows, zero elsewhere."""
    w = np.zeros(len(z), complex)
    for i in reversed(sel):
        acc = z[i] - sum(r[i, j] * w[j] for j in sel if j > i)
        w[i] = acc / r[i, i].real
    return w


def error_bound(r, w, sel, n):
    """Worst error of each weight part from the stated arithmetic, in weight LSB.

    Row i forms (z_i - sum_j r_ij (w_j + e_j) + a) (1 + p) / r_ii + q, where e_j is the
    error of a solved row below, a the row sum error (|a| <= sqrt(2) n ACC_LSB), p the
    reciprocal error (|p| <= RECIP_REL) and q the Q4.14 rounding (|q| <= sqrt(2) 2^-15).
    Subtracting the exact w_i leaves
        |e_i| <= p |w_i| + (1 + p) (sum_j |r_ij| e_j + |a|) / r_ii + |q|,
    and the Q4.12 rounding of the weight adds half a weight LSB to each part. The second
    value returned is the share of the row sum error, which picks the bias set.
    """
    e = np.zeros(n)
    acc = np.sqrt(2) * ACC_LSB * n
    for i in reversed(sel):
        prop = sum(abs(r[i, j]) * e[j] for j in sel if j > i)
        e[i] = (RECIP_REL * abs(w[i]) + (1 + RECIP_REL) * (prop + acc) / r[i, i].real
                + np.sqrt(2) * 2.0 ** -(SOL_FRAC + 1))
    lsb = 2.0 ** -WGT_FRAC
    return (e + lsb / 2) / lsb, (1 + RECIP_REL) * acc / np.real(np.diag(r)).clip(1) / lsb


def ideal_weight(w):
    """Documented rounding of the exact solution: Q4.14 to nearest, then Q4.12, halves up."""
    v = np.conj(w)
    out = []
    for part in (v.real, v.imag):
        q14 = np.round(part * 2 ** SOL_FRAC)
        out.append(np.floor((q14 + 2) / 4))
    return out


def make_problem(rng, n, sel, floor, kind):
    """One captured problem: R (n x n), z, with unselected rows filled as the array leaves them."""
    for _ in range(200):
        r = np.zeros((n, n), complex)
        z = np.zeros(n, complex)
        m = len(sel)
        if m:
            # Draw the selected block from a data matrix of the kind's spread
            if kind == "wide":
                scales = 2.0 ** rng.uniform(-7, 7, m)
                corr = 0.0
            elif kind == "corr":
                scales = 2.0 ** rng.uniform(-1, 1, m)
                corr = rng.uniform(0.9, 0.995)
            else:
                scales = 2.0 ** rng.uniform(-1.5, 1.5, m)
                corr = rng.uniform(0, 0.5)
            sub = upper_from_data(rng, m, 3 * m + 2, scales, corr)
            amp = {"big": 7.5, "bias": rng.uniform(0.5, 2.0)}.get(kind, rng.uniform(0.25, 4.0))
            w = amp * (rng.uniform(-1, 1, m) + 1j * rng.uniform(-1, 1, m))
            if kind == "big":
                edge = rng.uniform(size=m) < 0.5
                w = np.where(edge, np.copysign(amp, w.real) + 1j * w.imag, w)

            # Scale to the kind's range and round to R LSB
            z_sub = sub @ w
            peak = max(np.max(np.abs(sub.view(float))), np.max(np.abs(z_sub.view(float))))
            if kind == "bias":
                target = 2.0 ** rng.uniform(25.0, 25.95)
            elif kind == "top":
                target = R_MAX
            elif kind in ("floor", "wide"):
                target = 2.0 ** rng.uniform(15, 25.9)
            else:
                target = 2.0 ** rng.uniform(13, 25.9)
            sub = sub * (target / peak)
            sub = np.round(sub.real) + 1j * np.round(sub.imag)
            np.fill_diagonal(sub, np.clip(np.round(np.diag(sub).real), 0, DIAG_MAX))

            # Put one selected diagonal at or next to the floor
            if kind == "floor":
                row = rng.integers(m)
                sub[row, row] = max(0, floor + int(rng.choice([-1, 0, 0, 1, -floor, 3])))

            for a, i in enumerate(sel):
                for b, j in enumerate(sel):
                    r[i, j] = sub[a, b]
            z_sel = r[np.ix_(sel, sel)] @ w
            z[sel] = np.round(z_sel.real) + 1j * np.round(z_sel.imag)

        # Fill unselected rows with a decayed diagonal and rotation noise, columns zero above it
        for j in range(n):
            if j in sel:
                continue
            r[j, j] = rng.choice([0, rng.integers(1, 64), rng.integers(64, 1 << 20)])
            for k in range(j + 1, n):
                r[j, k] = rng.integers(-400, 401) + 1j * rng.integers(-400, 401)
            z[j] = rng.integers(-2000, 2001) + 1j * rng.integers(-2000, 2001)

        # Keep the problem only if every word and the solution fit their formats
        parts = np.concatenate([r.view(float).ravel(), z.view(float)])
        if np.max(np.abs(parts)) > R_MAX:
            continue
        held = any(r[i, i].real < floor or r[i, i].real <= 0 for i in sel)
        w_ref = solve(r, z, sel) if not held else np.zeros(n, complex)
        if not held and np.max(np.abs(w_ref.view(float))) > WGT_LIMIT:
            continue
        return r, z, held, w_ref
    raise SystemExit(f"prep: no {kind} problem fits the formats")


def write_build(folder, build):
    n_user, n_aux, n_pairs, seed = BUILDS[build]
    rng = np.random.default_rng(seed)
    kinds = ["bias"] * 10 + ["well"] * 3 + ["wide", "corr", "floor", "big", "top"]
    counts = {}
    stats = {"problems": 0, "held": 0, "bias_parts": 0}
    path = os.path.join(folder, f"stim_{build}.txt")
    with open(path, "w") as f:
        f.write(f"{n_pairs}\n")
        beam = 0
        pair = 0
        sel_mask = (1 << n_aux) - 1
        floor = 0x800
        for index in range(n_pairs):
            # Open a window: next beam, its selection, sometimes a new floor after an idle round
            gap = 0
            if pair == 0:
                beam = (beam + 1) % n_user
                choice = rng.uniform()
                if choice < 0.4:
                    sel_mask = (1 << n_aux) - 1
                elif choice < 0.85:
                    sel_mask = int(rng.integers(1, 1 << n_aux))
                elif choice < 0.95:
                    sel_mask = 1 << int(rng.integers(n_aux))
                else:
                    sel_mask = 0
                if rng.uniform() < 0.5:
                    floor = int(rng.choice([0x800, 0x800, 0, 1, 2 ** int(rng.integers(4, 22)),
                                            int(rng.integers(1, 1 << 24))]))
                    gap = 1

            # Add idle rounds and resets inside a solve
            if rng.uniform() < 0.03:
                gap = max(gap, int(rng.integers(1, 3)))
            reset = int(rng.choice([0, 1, 2], p=[0.98, 0.01, 0.01])) if index > 10 else 0
            reset_at = int(rng.integers(1, 400) if reset == 1 else rng.integers(1, 2 * n_aux))
            reset_len = int(rng.integers(1, 6))
            sel = [a for a in range(n_aux) if (sel_mask >> a) & 1]
            f.write(f"P {beam} {pair} {sel_mask} {floor} {gap} {reset} {reset_at} {reset_len}\n")

            for slot in range(2):
                kind = kinds[int(rng.integers(len(kinds)))]
                if floor > 1 << 21 and kind in ("bias", "well", "big", "corr"):
                    kind = "top"
                counts[kind] = counts.get(kind, 0) + 1
                r, z, held, w = make_problem(rng, n_aux, sel, floor, kind)
                live = [] if held else sel
                bound, acc_term = error_bound(r, w, live, n_aux)
                ideal = ideal_weight(w)
                stats["problems"] += 1
                stats["held"] += int(held)

                # Write the rows as the array leaves them, then the float solution
                for i in range(n_aux):
                    off = [r[i, i + 1 + k] if i + 1 + k < n_aux else 0 for k in range(n_aux - 1)]
                    words = [int(r[i, i].real)]
                    for v in off:
                        words += [int(np.real(v)), int(np.imag(v))]
                    words += [int(z[i].real), int(z[i].imag)]
                    f.write("R " + " ".join(str(v) for v in words) + "\n")
                f.write(f"E {int(held)}\n")
                for a in range(n_aux):
                    selected = a in sel and not held
                    bias = int(selected and kind != "floor" and acc_term[a] < BIAS_ACC_LIMIT)
                    stats["bias_parts"] += 2 * bias
                    v = np.conj(w[a]) * 2 ** WGT_FRAC
                    f.write(f"W {int(selected)} {v.real:.9e} {v.imag:.9e} "
                            f"{bound[a] if selected else 0.0:.6e} {int(ideal[0][a])} "
                            f"{int(ideal[1][a])} {bias}\n")
            pair = (pair + 1) % WIN_PAIRS
    print(f"prep: {build} build, {n_pairs} pairs, {stats['problems']} problems "
          f"({stats['held']} held), {stats['bias_parts']} weight parts in the bias figure")
    print("prep: problem kinds " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    for build in BUILDS:
        write_build(folder, build)


if __name__ == "__main__":
    main()
