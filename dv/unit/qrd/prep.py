#!/usr/bin/env python3
"""Write the snapshot stream and the scenario for the solver unit test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import qrd_model as qm  # noqa: E402

ROUNDS = 242
SEED = 20

# Per build: beam roles (lambda shift, AUX_SEL, scene), corner cases and the full-scale burst
BUILDS = {
    "large": {
        "n_user": 4, "n_aux": 8,
        "lam_shift": [9, 12, 8, 10],
        "aux_sel": [0xFF, 0x3F, 0xFF, 0xFF],
        "quiet_beam": 1,
        "zero_beam": 2, "zero_subbands": range(0, 8),
        "burst_beam": 3, "burst_subbands": range(4, 8), "burst_rounds": (70, 130),
        "resets": [(100, 80, 2), (140, 0, 3), (191, 1000, 0)],
        "skips": [(130, 0, 5), (50, 1, 8)],
        "young": {"beam": 3, "window": 176, "counts": {0: 31, 1: 32, 10: 31, 11: 32, 30: 31, 31: 32}},
    },
    "small": {
        "n_user": 2, "n_aux": 4,
        "lam_shift": [12, 10],
        "aux_sel": [0x7, 0xF],
        "quiet_beam": 0,
        "zero_beam": 1, "zero_subbands": range(0, 4),
        "burst_beam": 1, "burst_subbands": range(8, 12), "burst_rounds": (100, 160),
        "resets": [(70, 10, 0), (170, 40, 1)],
        "skips": [(20, 0, 3), (40, 1, 30)],
        "young": {"beam": 1, "window": 208, "counts": {12: 31, 13: 32, 30: 31, 31: 32}},
    },
}


def build_scenario(build="large"):
    cfg = BUILDS[build]
    n_user, n_aux = cfg["n_user"], cfg["n_aux"]
    rng = np.random.default_rng(SEED)
    sc = qm.Scenario(n_user, n_aux, ROUNDS)
    sc.lam_shift = list(cfg["lam_shift"])
    sc.aux_sel = list(cfg["aux_sel"])

    # Every beam restarts at the first round; then the corner cases
    sc.resets = [(0, 0, u) for u in range(n_user)] + list(cfg["resets"])
    first, last = cfg["burst_rounds"]

    for p in range(sc.n_prob):
        beam, sub = divmod(p, qm.N_SUB)
        if beam == cfg["quiet_beam"]:
            main, aux = qm.interference_scene(rng, ROUNDS, n_aux, sc.aux_sel[beam], 1,
                                              300.0 ** 2, 3.0 ** 2)
        else:
            main, aux = qm.interference_scene(rng, ROUNDS, n_aux, sc.aux_sel[beam], 2,
                                              1000.0 ** 2, 32.0 ** 2)
        if beam == cfg["zero_beam"] and sub in cfg["zero_subbands"]:
            aux[:] = 0
        if beam == cfg["burst_beam"] and sub in cfg["burst_subbands"]:
            signs = rng.choice([-1.0, 1.0], size=(last - first, n_aux, 2))
            aux[first:last] = 32767.0 * (signs[..., 0] + 1j * signs[..., 1])
        sc.main[:, p] = main
        sc.aux[:, p, :] = aux

    for rnd, beam, sub in cfg["skips"]:
        sc.skip[rnd, beam * qm.N_SUB + sub] = True
    add_young_skips(sc, cfg["young"])
    sc.burst = [cfg["burst_beam"] * qm.N_SUB + s for s in cfg["burst_subbands"]]
    return sc


def add_young_skips(sc, young):
    """Skip snapshots after the beam's last restart so that chosen subbands enter the window
    with a given number of applied updates. The skips fall outside the beam's own windows,
    where they would stop the post."""
    beam, window = young["beam"], young["window"]
    resets = [r for r in sc.resets if r[2] == beam and r[0] < window]
    for sub, target in young["counts"].items():
        p = beam * qm.N_SUB + sub
        start = max(sc.restart_round(p, r) for r in resets)
        capture = window + sub // 2
        free = [n for n in range(start + 1, window)
                if (n % qm.PERIOD) // qm.WIN_ROUNDS != beam and not sc.skip[n, p]]
        needed = capture - start + 1 - int(sc.skip[start:capture + 1, p].sum()) - target
        if needed < 0 or needed > len(free):
            raise SystemExit(f"prep: cannot bring subband {sub} of beam {beam} to {target} updates")
        sc.skip[free[-needed:] if needed else [], p] = True
        print(f"prep: beam {beam} subband {sub} skips {needed} rounds to enter round {capture} "
              f"with {target} updates")


def pack(value):
    re = int(value.real) & 0xFFFF
    im = int(value.imag) & 0xFFFF
    return (im << 16) | re


def main():
    out = sys.argv[1]
    build = sys.argv[2] if len(sys.argv) > 2 else "large"
    os.makedirs(out, exist_ok=True)
    print(f"prep: building the {build} scenario")
    sc = build_scenario(build)

    print("prep: writing cfg.txt")
    with open(os.path.join(out, "cfg.txt"), "w") as f:
        f.write(f"build {sc.n_user} {sc.n_aux}\n")
        f.write(f"rounds {sc.rounds}\n")
        f.write(f"delta {int(sc.delta_diag * 2 ** qm.R_FRAC)}\n")
        f.write(f"floor {int(sc.floor * 2 ** qm.R_FRAC)}\n")
        for u in range(sc.n_user):
            f.write(f"beam {u} {sc.lam_shift[u]} {sc.aux_sel[u]:x}\n")
        f.write(f"resets {len(sc.resets)}\n")
        for rnd, offset, beam in sc.resets:
            f.write(f"reset {rnd} {offset} {beam}\n")

    print("prep: writing snap.hex")
    with open(os.path.join(out, "snap.hex"), "w") as f:
        for n in range(sc.rounds):
            for p in range(qm.N_SLOT):
                words = [0] * (2 + 8)
                if p < sc.n_prob:
                    words[0] = int(sc.skip[n, p])
                    words[1] = pack(sc.main[n, p])
                    for a in range(sc.n_aux):
                        words[2 + a] = pack(sc.aux[n, p, a])
                f.write(" ".join(f"{w:08x}" for w in words) + "\n")

    np.savez(os.path.join(out, "scene.npz"), main=sc.main, aux=sc.aux, skip=sc.skip,
             lam_shift=np.array(sc.lam_shift), aux_sel=np.array(sc.aux_sel),
             resets=np.array(sc.resets), delta_diag=sc.delta_diag, floor=sc.floor,
             n_user=sc.n_user, n_aux=sc.n_aux, rounds=sc.rounds, burst=np.array(sc.burst))
    print(f"prep: {sc.rounds} rounds of {sc.n_prob} problems written to {out}")


if __name__ == "__main__":
    main()
