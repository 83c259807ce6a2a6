"""Scenario and floating-point reference for the QRD-RLS solver testbench."""

import numpy as np

N_SUB = 32
N_SLOT = 128
ROUND = 1024
R_FRAC = 8
R_LIMIT = 2.0 ** (27 - 1 - R_FRAC)
WIN_ROUNDS = 16
PERIOD = 64
MIN_UPDATES = 32


class Scenario:
    """Everything the testbench drives, in input LSB units."""

    def __init__(self, n_user, n_aux, rounds):
        self.n_user = n_user
        self.n_aux = n_aux
        self.rounds = rounds
        self.n_prob = n_user * N_SUB
        self.lam_shift = [9] * n_user
        self.aux_sel = [(1 << n_aux) - 1] * n_user
        self.delta_diag = 4.0
        self.floor = 6.0
        self.resets = []
        self.main = np.zeros((rounds, self.n_prob), complex)
        self.aux = np.zeros((rounds, self.n_prob, n_aux), complex)
        self.skip = np.zeros((rounds, self.n_prob), bool)

    def restart_round(self, problem, reset):
        """Round in which a problem restarts after a reset (round, offset, beam)."""
        rnd, offset, _ = reset
        return rnd if problem >= offset else rnd + 1

    def restarts(self, problem):
        beam = problem // N_SUB
        return sorted(self.restart_round(problem, r) for r in self.resets if r[2] == beam)


def quantize(values):
    """Round to 16-bit two's complement parts, clipping at full scale."""
    re = np.clip(np.round(values.real), -32768, 32767)
    im = np.clip(np.round(values.imag), -32768, 32767)
    return re + 1j * im


def interference_scene(rng, rounds, n_aux, sel, n_int, power_int, power_noise):
    """Aux beams see interferers through a random mixing, the main beam through its own gains."""
    mix = (rng.uniform(0.5, 1.0, (n_aux, n_int))
           * np.exp(2j * np.pi * rng.uniform(size=(n_aux, n_int))))
    gain = rng.uniform(0.5, 1.0, n_int) * np.exp(2j * np.pi * rng.uniform(size=n_int))
    source = np.sqrt(power_int / 2) * (rng.standard_normal((rounds, n_int))
                                       + 1j * rng.standard_normal((rounds, n_int)))
    noise_a = np.sqrt(power_noise / 2) * (rng.standard_normal((rounds, n_aux))
                                          + 1j * rng.standard_normal((rounds, n_aux)))
    noise_d = np.sqrt(power_noise / 2) * (rng.standard_normal(rounds)
                                          + 1j * rng.standard_normal(rounds))
    aux = source @ mix.T + noise_a
    main = source @ gain + noise_d
    for a in range(n_aux):
        if not (sel >> a) & 1:
            aux[:, a] = 0
    return quantize(main), quantize(aux)


class Recursion:
    """Exponentially weighted QR-RLS by complex Givens rotations, one problem set at a time."""

    def __init__(self, n_prob, n_aux, quantum=0.0):
        self.quantum = quantum
        self.n_prob = n_prob
        self.n_aux = n_aux
        self.r = np.zeros((n_prob, n_aux, n_aux), complex)
        self.z = np.zeros((n_prob, n_aux), complex)
        self.jmin = np.zeros(n_prob)
        self.updates = np.zeros(n_prob, int)
        self.peak = np.zeros(n_prob)

    def restart(self, mask, delta_diag):
        self.r[mask] = 0
        for i in range(self.n_aux):
            self.r[mask, i, i] = delta_diag
        self.z[mask] = 0
        self.jmin[mask] = 0
        self.updates[mask] = 0

    def round(self, value):
        """Round to the stored format when a quantum is set, as ideal hardware would."""
        if not self.quantum:
            return value
        q = self.quantum
        return np.round(value.real / q) * q + 1j * np.round(value.imag / q) * q

    def update(self, mask, x, d, lam):
        idx = np.nonzero(mask)[0]
        if idx.size == 0:
            return
        scale = np.sqrt(lam[idx])
        r = self.round(self.r[idx] * scale[:, None, None])
        z = self.round(self.z[idx] * scale[:, None])
        x = x[idx].astype(complex).copy()
        d = d[idx].astype(complex).copy()
        peak = np.zeros(idx.size)
        for i in range(self.n_aux):
            mag = np.abs(x[:, i])
            phase = np.where(mag > 0, np.conj(x[:, i]) / np.where(mag > 0, mag, 1), 1)
            x = x * phase[:, None]
            d = d * phase
            a = r[:, i, i].real
            rn = np.hypot(a, mag)
            c = np.where(rn > 0, a / np.where(rn > 0, rn, 1), 1)
            s = np.where(rn > 0, mag / np.where(rn > 0, rn, 1), 0)
            r[:, i, i] = self.round(rn)
            for j in range(i + 1, self.n_aux):
                rij = r[:, i, j].copy()
                r[:, i, j] = self.round(c * rij + s * x[:, j])
                x[:, j] = self.round(-s * rij + c * x[:, j])
            zi = z[:, i].copy()
            z[:, i] = self.round(c * zi + s * d)
            d = self.round(-s * zi + c * d)
            x[:, i] = 0
            parts = np.concatenate([r[:, i, :].real, r[:, i, :].imag, x.real, x.imag,
                                    z[:, i:i + 1].real, z[:, i:i + 1].imag,
                                    d[:, None].real, d[:, None].imag], axis=1)
            peak = np.maximum(peak, np.max(np.abs(parts), axis=1))
        self.r[idx] = r
        self.z[idx] = z
        self.jmin[idx] = lam[idx] * self.jmin[idx] + np.abs(d) ** 2
        self.updates[idx] += 1
        self.peak[idx] = peak

    def solve(self, problem):
        r = self.r[problem]
        z = self.z[problem]
        n = self.n_aux
        w = np.zeros(n, complex)
        for i in range(n - 1, -1, -1):
            w[i] = (z[i] - r[i, i + 1:] @ w[i + 1:]) / r[i, i].real
        return w


def run_reference(sc, quantum=0.0):
    """Run the recursion over every round; return per-round snapshots of R, z, J and peaks."""
    rec = Recursion(sc.n_prob, sc.n_aux, quantum)
    lam = np.array([1.0 - 2.0 ** -sc.lam_shift[p // N_SUB] for p in range(sc.n_prob)])
    restart_at = {}
    for p in range(sc.n_prob):
        for rnd in sc.restarts(p):
            restart_at.setdefault(rnd, []).append(p)
    history = []
    for n in range(sc.rounds):
        mask = np.zeros(sc.n_prob, bool)
        mask[restart_at.get(n, [])] = True
        rec.restart(mask, sc.delta_diag)
        active = ~sc.skip[n]
        rec.peak[:] = 0
        rec.update(active, sc.aux[n], sc.main[n], lam)
        history.append((rec.r.copy(), rec.z.copy(), rec.jmin.copy(), rec.peak.copy(),
                        rec.updates.copy()))
    return history
