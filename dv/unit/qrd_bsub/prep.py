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
SOL_W = 18
SOL_FRAC = 14
WGT_W = 16
WGT_FRAC = 12
WGT_LIMIT = 7.9

# Ends of the Q4.14 solution element and of the Q4.12 weight word
SOL_MAX = (2 ** (SOL_W - 1) - 1) / 2 ** SOL_FRAC
SOL_MIN = -2 ** (SOL_W - 1) / 2 ** SOL_FRAC
WGT_MAX = 2 ** (WGT_W - 1) - 1
WGT_MIN = -2 ** (WGT_W - 1)
SUM_LIMIT = 2 ** 31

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

# Pairs whose solutions reach or pass the ends of the formats, appended after the others
# with their own seed, so that the pairs above are drawn as before
SAT_BUILDS = {"large": (160, 131), "small": (160, 132)}
SAT_KINDS = ["over", "over", "edge", "edge", "tiny", "aligned"]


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


def saturating_solution(r, z, sel, n):
    """Expected weights with saturation at every format, per part, in weight LSB.

    Each row is solved from the saturated elements of the rows below, as the rows above use
    them, and its element saturates part by part at the ends of Q4.14. A part whose exact
    value lies past an end by more than its error bound (the terms of error_bound, taken
    per part) must come out exactly saturated, with no error to carry upward. Any other part
    is checked against the saturated exact value, because saturation never moves two values
    further apart. The weight is the conjugate, saturated at the ends of Q4.12, so an element
    at the lowest imaginary value gives the highest positive weight part. The 32-bit clamp
    of the row sum is not modelled: in R LSB it lies beyond 2^31 / (2^26 - 1) = 32 times any
    diagonal, so a clamped row sum saturates its element in either case.
    """
    w = np.zeros(n, complex)
    e = np.zeros(n)
    want = np.zeros((n, 2))
    bound = np.zeros((n, 2))
    exact = np.zeros((n, 2), bool)
    ideal = np.zeros((n, 2), int)
    stats = {"wide_sums": 0, "on_saturated": 0}
    ends = (SOL_MIN, SOL_MAX)
    for i in reversed(sel):
        below = [j for j in sel if j > i]
        acc = z[i] - sum(r[i, j] * w[j] for j in below)
        stats["wide_sums"] += int(max(abs(acc.real), abs(acc.imag)) >= SUM_LIMIT)
        stats["on_saturated"] += int(any(exact[j].any() for j in below))
        exact_value = acc / r[i, i].real
        prop = sum(abs(r[i, j]) * e[j] for j in below)
        spread = ((1 + RECIP_REL) * (prop + ACC_LSB * n) / r[i, i].real
                  + 2.0 ** -(SOL_FRAC + 1))
        element = []
        errors = []
        for part, value in enumerate((exact_value.real, exact_value.imag)):
            error = RECIP_REL * abs(value) + spread
            if value - error >= SOL_MAX or value + error <= SOL_MIN:
                exact[i, part] = True
                error = 0.0
            element.append(float(np.clip(value, *ends)))
            errors.append(error)
        w[i] = complex(*element)
        e[i] = np.hypot(*errors)

        # Conjugate and round to Q4.12 with halves up, saturating
        for part, sign in ((0, 1.0), (1, -1.0)):
            q14 = np.round(sign * element[part] * 2 ** SOL_FRAC)
            ideal[i, part] = int(np.clip(np.floor((q14 + 2) / 4), WGT_MIN, WGT_MAX))
            if exact[i, part]:
                want[i, part] = ideal[i, part]
            else:
                want[i, part] = np.clip(sign * element[part] * 2 ** WGT_FRAC, WGT_MIN, WGT_MAX)
                bound[i, part] = errors[part] * 2 ** WGT_FRAC + 0.5
    return want, bound, exact, ideal, w, stats


def near_end(rng):
    """A solution part at, just inside or just past an end of Q4.14."""
    lsb = 2.0 ** -SOL_FRAC
    step = rng.choice([-2.0, -1.0, -0.5, -0.25, 0.0, 0.25, 0.5, 1.0, 4.0])
    return rng.choice([-1.0, 1.0]) * (8.0 + step * lsb)


def saturating_block(rng, m, floor, aligned):
    """Selected block with small diagonals, so that every element saturates.

    Aligned rows point every product of a row sum the same way, so that the row sum of a row
    with three or more selected rows below it passes 2^31 R LSB."""
    base = max(floor, 1)
    sub = np.zeros((m, m), complex)
    z = np.zeros(m, complex)
    w = np.zeros(m, complex)
    for i in reversed(range(m)):
        sub[i, i] = base + int(rng.integers(0, 2 ** int(rng.integers(0, 11))))
        if aligned:
            sign = rng.choice([-1, 1])
            for j in range(i + 1, m):
                sub[i, j] = R_MAX * sign * (np.sign(w[j].real) - 1j * np.sign(w[j].imag))
            z[i] = -sign * (R_MAX - int(rng.integers(0, 1000))) + \
                1j * int(rng.integers(-R_MAX, R_MAX + 1))
        else:
            for j in range(i + 1, m):
                sub[i, j] = complex(*rng.integers(-R_MAX, R_MAX + 1, 2))
            z[i] = complex(*rng.integers(-R_MAX, R_MAX + 1, 2))
        value = (z[i] - sub[i, i + 1:] @ w[i + 1:]) / sub[i, i].real
        w[i] = complex(np.clip(value.real, SOL_MIN, SOL_MAX), np.clip(value.imag, SOL_MIN, SOL_MAX))
    return sub, z


def make_saturating_problem(rng, n, sel, floor, kind):
    """A problem whose solution passes the formats or lies next to their ends, never held."""
    m = len(sel)
    for _ in range(200):
        r = np.zeros((n, n), complex)
        z = np.zeros(n, complex)
        if kind in ("tiny", "aligned"):
            sub, z_sub = saturating_block(rng, m, floor, kind == "aligned")
        else:
            sub = upper_from_data(rng, m, 3 * m + 2, 2.0 ** rng.uniform(-1, 1, m),
                                  rng.uniform(0, 0.5))
            if kind == "over":
                amp = rng.uniform(8.5, 40.0)
                w = amp * (rng.uniform(-1, 1, m) + 1j * rng.uniform(-1, 1, m))
                target = 2.0 ** rng.uniform(18, 25.9)
            else:
                w = rng.uniform(-7.5, 7.5, m) + 1j * rng.uniform(-7.5, 7.5, m)
                parts = [near_end(rng) if rng.uniform() < 0.6 else v
                         for v in w.view(float)]
                w = np.array(parts).view(complex)
                target = 2.0 ** rng.uniform(24.5, 25.9)
            z_sub = sub @ w
            peak = max(np.max(np.abs(sub.view(float))), np.max(np.abs(z_sub.view(float))))
            sub = sub * (target / peak)
            sub = np.round(sub.real) + 1j * np.round(sub.imag)
            np.fill_diagonal(sub, np.clip(np.round(np.diag(sub).real), max(floor, 1), DIAG_MAX))
            z_sub = sub @ w
            z_sub = np.round(z_sub.real) + 1j * np.round(z_sub.imag)
        for a, i in enumerate(sel):
            z[i] = z_sub[a]
            for b, j in enumerate(sel):
                r[i, j] = sub[a, b]
        fill_unselected(rng, r, z, sel)
        parts = np.concatenate([r.view(float).ravel(), z.view(float)])
        if np.max(np.abs(parts)) <= R_MAX:
            return r, z
    raise SystemExit(f"prep: no {kind} problem fits the words")


def fill_unselected(rng, r, z, sel):
    """Fill unselected rows with a decayed diagonal and rotation noise, columns zero above it."""
    n = len(z)
    for j in range(n):
        if j in sel:
            continue
        r[j, j] = rng.choice([0, rng.integers(1, 64), rng.integers(64, 1 << 20)])
        for k in range(j + 1, n):
            r[j, k] = rng.integers(-400, 401) + 1j * rng.integers(-400, 401)
        z[j] = rng.integers(-2000, 2001) + 1j * rng.integers(-2000, 2001)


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

        fill_unselected(rng, r, z, sel)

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


def write_rows(f, r, z, n_aux):
    """Write the rows as the array leaves them."""
    for i in range(n_aux):
        off = [r[i, i + 1 + k] if i + 1 + k < n_aux else 0 for k in range(n_aux - 1)]
        words = [int(r[i, i].real)]
        for v in off:
            words += [int(np.real(v)), int(np.imag(v))]
        words += [int(z[i].real), int(z[i].imag)]
        f.write("R " + " ".join(str(v) for v in words) + "\n")


def write_build(folder, build):
    n_user, n_aux, n_pairs, seed = BUILDS[build]
    sat_pairs, sat_seed = SAT_BUILDS[build]
    rng = np.random.default_rng(seed)
    kinds = ["bias"] * 10 + ["well"] * 3 + ["wide", "corr", "floor", "big", "top"]
    counts = {}
    stats = {"problems": 0, "held": 0, "bias_parts": 0}
    path = os.path.join(folder, f"stim_{build}.txt")
    with open(path, "w") as f:
        f.write(f"{n_pairs + sat_pairs}\n")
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

                # The saturating model must agree with the plain solution inside the formats
                check = saturating_solution(r, z, live, n_aux)[4]
                if np.max(np.abs(check - w)) > 1e-9 * max(1.0, np.max(np.abs(w))):
                    sys.exit(f"prep: saturating model differs from the float solution, "
                             f"pair {index}")

                # Write the rows, then the float solution with one bound for both parts
                write_rows(f, r, z, n_aux)
                f.write(f"E {int(held)}\n")
                for a in range(n_aux):
                    selected = a in sel and not held
                    bias = int(selected and kind != "floor" and acc_term[a] < BIAS_ACC_LIMIT)
                    stats["bias_parts"] += 2 * bias
                    v = np.conj(w[a]) * 2 ** WGT_FRAC
                    limit = bound[a] if selected else 0.0
                    f.write(f"W {int(selected)} {v.real:.9e} {v.imag:.9e} {limit:.6e} "
                            f"{limit:.6e} {int(ideal[0][a])} {int(ideal[1][a])} {bias}\n")
            pair = (pair + 1) % WIN_PAIRS
        print(f"prep: {build} build, {n_pairs} pairs, {stats['problems']} problems "
              f"({stats['held']} held), {stats['bias_parts']} weight parts in the bias figure")
        print("prep: problem kinds " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))

        # Append pairs past the formats and next to their ends, from their own seed
        rng = np.random.default_rng(sat_seed)
        counts = {}
        sat = {"exact": 0, "near": 0, "wide_sums": 0, "on_saturated": 0}
        for index in range(sat_pairs):
            gap = 0
            if pair == 0:
                beam = (beam + 1) % n_user
                if rng.uniform() < 0.6:
                    sel_mask = (1 << n_aux) - 1
                else:
                    sel_mask = int(rng.integers(1, 1 << n_aux))
                new_floor = int(rng.choice([0, 1, 0x800]))
                gap = int(new_floor != floor)
                floor = new_floor
            sel = [a for a in range(n_aux) if (sel_mask >> a) & 1]
            f.write(f"P {beam} {pair} {sel_mask} {floor} {gap} 0 1 1\n")

            for slot in range(2):
                kind = SAT_KINDS[int(rng.integers(len(SAT_KINDS)))]
                counts[kind] = counts.get(kind, 0) + 1
                r, z = make_saturating_problem(rng, n_aux, sel, floor, kind)
                want, bound, exact, ideal, _, found = saturating_solution(r, z, sel, n_aux)
                for key in found:
                    sat[key] += found[key]
                sat["exact"] += int(np.sum(exact))
                near = ~exact[sel] & (np.abs(want[sel]) + bound[sel] >= WGT_MAX)
                sat["near"] += int(np.sum(near))
                stats["problems"] += 1

                # Write the rows, then the expected weights with a bound per part
                write_rows(f, r, z, n_aux)
                f.write("E 0\n")
                for a in range(n_aux):
                    f.write(f"W {int(a in sel)} {want[a, 0]:.9e} {want[a, 1]:.9e} "
                            f"{bound[a, 0]:.6e} {bound[a, 1]:.6e} {ideal[a, 0]} {ideal[a, 1]} 0\n")
            pair = (pair + 1) % WIN_PAIRS
    print(f"prep: {build} build, {sat_pairs} pairs past or next to the format ends, "
          + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    print(f"prep: {sat['exact']} weight parts must saturate exactly, {sat['near']} more lie "
          f"within their bound of an end, {sat['on_saturated']} rows rest on a saturated row, "
          f"{sat['wide_sums']} row sums pass 2^31 R LSB")


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    for build in BUILDS:
        write_build(folder, build)


if __name__ == "__main__":
    main()
