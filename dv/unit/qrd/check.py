#!/usr/bin/env python3
"""Compare the solver's posts, events and final state with the float QR-RLS reference."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import qrd_model as qm  # noqa: E402

# Bounds. A weight set must be within WEIGHT_REL_ERR of the float solution, or within
# WEIGHT_ROUNDING times the error that ideal rounding of R, z and the rotated vector to the
# stored format gives on its own, whichever is larger. The second term matters only for badly
# conditioned problems, where the format itself limits the weights.
WEIGHT_REL_ERR = 1e-2      # |v - v_ref| / max(|v_ref|, WEIGHT_FLOOR)
WEIGHT_ROUNDING = 2.0
WEIGHT_FLOOR = 0.05
POWER_EXCESS_DB = 0.25     # residual power with the posted weights over the float optimum
STATE_ABS_LSB = 128        # R and z entries, in R LSB
STATE_REL = 2.0 ** -12     # plus this fraction of the row norm
NOISE_DIAG_REL = 1e-2      # s = 12 noise-subspace diagonals
FLOOR_MARGIN = 0.05        # diagonals this close to R_FLOOR may go either way
FAULT_MARGIN = 0.02        # peaks this close to the R range may go either way
POST_SLACK = 600           # cycles after the window end by which a post is done

failures = []


def fail(message):
    failures.append(message)
    print("FAIL: " + message)


def load_scenario(folder):
    data = np.load(os.path.join(folder, "scene.npz"))
    sc = qm.Scenario(int(data["n_user"]), int(data["n_aux"]), int(data["rounds"]))
    sc.main = data["main"]
    sc.aux = data["aux"]
    sc.skip = data["skip"]
    sc.lam_shift = [int(v) for v in data["lam_shift"]]
    sc.aux_sel = [int(v) for v in data["aux_sel"]]
    sc.resets = [tuple(int(v) for v in r) for r in data["resets"]]
    sc.delta_diag = float(data["delta_diag"])
    sc.floor = float(data["floor"])
    sc.burst = [int(p) for p in data["burst"]]
    return sc


def read_posts(folder):
    posts = []
    with open(os.path.join(folder, "posts.txt")) as f:
        for line in f:
            fields = line.split()
            if fields[0] == "P":
                posts.append({"cycle": int(fields[1]), "beam": int(fields[2]),
                              "mask": int(fields[3], 16), "weights": {}})
            elif fields[0] == "W":
                values = [int(v) for v in fields[2:]]
                v = np.array(values[0::2]) + 1j * np.array(values[1::2])
                posts[-1]["weights"][int(fields[1])] = v / 4096.0
    return posts


def read_events(folder):
    events = {"R": [], "Z": [], "F": [], "C": []}
    with open(os.path.join(folder, "events.txt")) as f:
        for line in f:
            fields = line.split()
            events[fields[0]].append([int(v) for v in fields[1:]])
    return events


def predict_faults(sc, history):
    """Rounds from which each beam may and must overflow, from the float peaks, or None."""
    peaks = np.array([h[3] for h in history]) / qm.R_LIMIT
    onset = {}
    for u in range(sc.n_user):
        beam_peak = peaks[:, u * qm.N_SUB:(u + 1) * qm.N_SUB].max(axis=1)
        must = np.nonzero(beam_peak > 1 + FAULT_MARGIN)[0]
        may = np.nonzero(beam_peak > 1 - FAULT_MARGIN)[0]
        if must.size:
            onset[u] = (int(may[0]), int(must[0]))
        elif may.size:
            fail(f"beam {u}: float peak within {FAULT_MARGIN:.0%} of the R range at round "
                 f"{may[0]} but never past it, the fault cannot be predicted")
            onset[u] = None
        else:
            onset[u] = None
    return onset


def reset_cycles(sc, beam):
    return sorted(r[0] * qm.ROUND + r[1] for r in sc.resets if r[2] == beam)


def faulted_at(sc, onset, beam, cycle):
    """True, False, or None where the overflow round is not certain."""
    if onset[beam] is None:
        return False
    may, must = onset[beam]
    if may * qm.ROUND > cycle:
        return False
    clear = [t for t in reset_cycles(sc, beam) if may * qm.ROUND < t <= cycle]
    if clear:
        return False
    return True if (must + 1) * qm.ROUND <= cycle else None


def expected_posts(sc, onset):
    """Windows that must post, from the specification's rules."""
    expected = []
    unclear = []
    for u in range(sc.n_user):
        start = qm.WIN_ROUNDS * u
        while start + qm.WIN_ROUNDS + 1 <= sc.rounds:
            t0 = start * qm.ROUND
            t_post = (start + qm.WIN_ROUNDS) * qm.ROUND + POST_SLACK
            ok = True
            for r in sc.resets:
                if r[2] != u:
                    continue
                t_r = r[0] * qm.ROUND + r[1]
                probs = range(u * qm.N_SUB, (u + 1) * qm.N_SUB)
                if t_r <= t0 and any(sc.restart_round(p, r) >= start for p in probs):
                    ok = False
                if t0 <= t_r <= (start + qm.WIN_ROUNDS + 1) * qm.ROUND:
                    ok = False
            if sc.skip[start:start + qm.WIN_ROUNDS, u * qm.N_SUB:(u + 1) * qm.N_SUB].any():
                ok = False
            state = faulted_at(sc, onset, u, t_post)
            if state is None:
                print(f"  beam {u}: window at round {start} meets an uncertain overflow, "
                      f"not judged")
                ok = None
            elif state:
                ok = False
            if ok:
                expected.append((u, start))
            elif ok is None:
                unclear.append((u, start))
            start += qm.PERIOD
    return expected, unclear


def weight_error(v, v_ref):
    return np.linalg.norm(v - v_ref) / max(np.linalg.norm(v_ref), WEIGHT_FLOOR)


def check_posts(sc, history, rounded, posts, onset):
    print("check: posts")
    expected, unclear = expected_posts(sc, onset)
    seen = []
    for post in posts:
        offset = qm.WIN_ROUNDS * post["beam"]
        last = post["cycle"] // qm.ROUND - (qm.WIN_ROUNDS - 1)
        start = offset + qm.PERIOD * ((last - offset) // qm.PERIOD)
        seen.append((post["beam"], start))
    for item in expected:
        if item not in seen:
            fail(f"beam {item[0]}: window starting at round {item[1]} did not post")
    for item in seen:
        if item not in expected and item not in unclear:
            fail(f"beam {item[0]}: unexpected post from window starting at round {item[1]}")

    rec = qm.Recursion(sc.n_prob, sc.n_aux)
    worst_err = 0.0
    worst_db = 0.0
    compared = 0
    young_held = 0
    first_valid = 0
    print(f"{'beam':>4} {'window':>6} {'valid':>5} {'held':>4} {'max rel err':>11} "
          f"{'max bound':>9} {'max excess dB':>13}")
    for post, (beam, start) in zip(posts, seen):
        sel = sc.aux_sel[beam]
        err_post = 0.0
        bound_post = 0.0
        db_post = 0.0
        for k in range(qm.N_SUB):
            p = beam * qm.N_SUB + k
            n = start + k // 2
            r, z, jmin = history[n][0][p], history[n][1][p], history[n][2][p]
            updates = int(history[n][4][p])
            diag = np.diag(r).real
            selected = [(sel >> a) & 1 for a in range(sc.n_aux)]
            low = [d < sc.floor for d, s in zip(diag, selected) if s]
            near = [abs(d / sc.floor - 1) < FLOOR_MARGIN for d, s in zip(diag, selected) if s]
            valid = bool(post["mask"] >> k & 1)
            if updates < qm.MIN_UPDATES:
                young_held += 1
                if valid:
                    fail(f"beam {beam} subband {k} (round {n}): valid with {updates} updates "
                         f"since its restart")
            elif not any(near) and valid == any(low):
                fail(f"beam {beam} subband {k}: valid bit {int(valid)} but float diagonals "
                     f"{'are' if any(low) else 'are not'} below the floor")
            if valid and updates == qm.MIN_UPDATES:
                first_valid += 1
            if not valid:
                continue
            rec.r[p], rec.z[p] = r, z
            w_ref = rec.solve(p)
            for a in range(sc.n_aux):
                if not selected[a]:
                    w_ref[a] = 0
            v_ref = np.conj(w_ref)
            v_hw = post["weights"][k]
            rec.r[p], rec.z[p] = rounded[n][0][p], rounded[n][1][p]
            w_round = rec.solve(p)
            for a in range(sc.n_aux):
                if not selected[a]:
                    w_round[a] = 0
            bound = max(WEIGHT_REL_ERR, WEIGHT_ROUNDING * weight_error(np.conj(w_round), v_ref))
            err = weight_error(v_hw, v_ref)
            bound_post = max(bound_post, bound)
            excess = np.linalg.norm(r @ (np.conj(v_hw) - w_ref)) ** 2 / max(jmin, 1e-30)
            db = 10 * np.log10(1 + excess)
            err_post = max(err_post, err)
            db_post = max(db_post, db)
            compared += 1
            if err > bound:
                fail(f"beam {beam} subband {k} (round {n}): weight error {err:.2e}, bound "
                     f"{bound:.2e}")
            if db > POWER_EXCESS_DB:
                fail(f"beam {beam} subband {k} (round {n}): output power {db:.3f} dB above "
                     f"the float optimum")
        held = qm.N_SUB - bin(post["mask"]).count("1")
        print(f"{beam:>4} {start:>6} {qm.N_SUB - held:>5} {held:>4} {err_post:>11.2e} "
              f"{bound_post:>9.2e} {db_post:>13.4f}")
        worst_err = max(worst_err, err_post)
        worst_db = max(worst_db, db_post)
    print(f"check: {len(posts)} posts ({len(expected)} expected), {compared} weight sets, "
          f"worst relative error {worst_err:.2e}, worst excess power {worst_db:.4f} dB "
          f"(bound {POWER_EXCESS_DB} dB)")
    print(f"check: {young_held} posted subbands had fewer than {qm.MIN_UPDATES} updates, "
          f"{first_valid} were valid at exactly {qm.MIN_UPDATES}")
    if young_held == 0 or first_valid == 0:
        fail("the scenario does not post subbands on both sides of the update threshold")


def check_held(sc, events, posts):
    """Every subband missing from a post was held and counted in HELD."""
    counts = {c[0]: c[1:] for c in events["C"]}
    for u in range(sc.n_user):
        posted = sum(qm.N_SUB - bin(p["mask"]).count("1") for p in posts if p["beam"] == u)
        if counts[u][1] < posted:
            fail(f"beam {u}: {counts[u][1]} held events for {posted} subbands missing from posts")


def check_events(sc, events, onset):
    print("check: resets, zero pulses and faults")
    for u in range(sc.n_user):
        resets = reset_cycles(sc, u)
        zeros = sorted(e[0] for e in events["Z"] if e[1] == u)
        if len(zeros) != len(resets) or any(z - t not in (0, 1, 2) for z, t in zip(zeros, resets)):
            fail(f"beam {u}: zero pulses at {zeros} for resets at {resets}")
        rises = [e[0] for e in events["F"] if e[1] == u and e[2] == 1]
        falls = [e[0] for e in events["F"] if e[1] == u and e[2] == 0]
        if onset[u] is None:
            if rises:
                fail(f"beam {u}: fault at cycle {rises[0]} without a float overflow")
            continue
        may, must = onset[u]
        if not rises or not may <= rises[0] // qm.ROUND <= must + 1:
            fail(f"beam {u}: fault rises at {rises}, float overflow from round {may} to {must}")
            continue
        clear = [t for t in resets if t > rises[0]]
        if clear and (not falls or falls[0] - clear[0] not in (0, 1, 2, 3)):
            fail(f"beam {u}: fault falls at {falls}, reset at {clear[0]}")
        print(f"  beam {u}: fault from round {rises[0] // qm.ROUND} (float overflow from round "
              f"{may} to {must}), cleared at round {falls[0] // qm.ROUND if falls else None}")
    counts = {c[0]: c[1:] for c in events["C"]}
    for u in range(sc.n_user):
        print(f"  beam {u}: {counts[u][0]} posts, {counts[u][1]} held, "
              f"{counts[u][2]} faulted problems")
    burst_beam = sc.burst[0] // qm.N_SUB
    if onset[burst_beam] is None:
        fail(f"beam {burst_beam}: the full-scale burst does not overflow in the float model")
    elif counts[burst_beam][2] != len(sc.burst):
        fail(f"beam {burst_beam}: {counts[burst_beam][2]} fault events for {len(sc.burst)} "
             f"overflowing problems")


def check_state(sc, history, folder):
    """Rows whose auxiliary input was zero in every snapshot are compared on the diagonal
    only: with x = 0 the boundary angle is resolved to one LSB of r, so z and the
    off-diagonal entries pick up rotation noise from the main sample, and R_FLOOR holds
    such a subband."""
    print("check: final R and z against the float recursion")
    n_off = sc.n_aux - 1
    width = 27
    r_ref, z_ref = history[-1][0], history[-1][1]
    scale = 2.0 ** qm.R_FRAC
    worst = 0.0
    noise_worst = 0.0
    rows = 0
    zero_rows = 0

    def field(word, index):
        value = (word >> (index * width)) & ((1 << width) - 1)
        return value - (1 << width) if value >> (width - 1) else value

    with open(os.path.join(folder, "state.txt")) as f:
        for line in f:
            addr, text = line.split()
            addr = int(addr)
            word = int(text, 16)
            row, p = divmod(addr, sc.n_prob)
            if row >= sc.n_aux or p >= sc.n_prob:
                continue
            hw = np.zeros(sc.n_aux + 1, complex)
            ref = np.zeros(sc.n_aux + 1, complex)
            hw[row] = field(word, 0)
            for k in range(n_off):
                if row + 1 + k < sc.n_aux:
                    hw[row + 1 + k] = field(word, 1 + 2 * k) + 1j * field(word, 2 + 2 * k)
            hw[sc.n_aux] = field(word, 1 + 2 * n_off) + 1j * field(word, 2 + 2 * n_off)
            ref[:sc.n_aux] = r_ref[p, row] * scale
            ref[sc.n_aux] = z_ref[p, row] * scale
            bound = STATE_ABS_LSB + STATE_REL * np.linalg.norm(ref)
            if not np.any(sc.aux[:, p, row]):
                hw[row + 1:] = ref[row + 1:]
                zero_rows += 1
            err = np.max(np.abs(hw - ref))
            worst = max(worst, err / bound)
            rows += 1
            if err > bound:
                fail(f"problem {p} row {row}: R/z error {err:.1f} LSB, bound {bound:.1f}")
            beam = p // qm.N_SUB
            if sc.lam_shift[beam] == 12 and (sc.aux_sel[beam] >> row) & 1 and row >= 1:
                rel = abs(hw[row].real - ref[row].real) / ref[row].real
                noise_worst = max(noise_worst, rel)
                if rel > NOISE_DIAG_REL:
                    fail(f"problem {p} row {row}: s = 12 noise diagonal off by {rel:.2e}")
    print(f"check: {rows} rows ({zero_rows} with zero input, diagonal only), worst error "
          f"{worst:.2f} of its bound, s = 12 noise-subspace diagonals within {noise_worst:.2e} "
          f"(bound {NOISE_DIAG_REL:.0e})")


def main():
    folder = sys.argv[1]
    print("check: running the float reference")
    sc = load_scenario(folder)
    history = qm.run_reference(sc)
    rounded = qm.run_reference(sc, quantum=2.0 ** -qm.R_FRAC)
    onset = predict_faults(sc, history)
    posts = read_posts(folder)
    events = read_events(folder)
    check_posts(sc, history, rounded, posts, onset)
    check_events(sc, events, onset)
    check_held(sc, events, posts)
    check_state(sc, history, folder)
    if failures:
        print(f"check: FAILED with {len(failures)} failures")
        sys.exit(1)
    print("check: PASSED")


if __name__ == "__main__":
    main()
