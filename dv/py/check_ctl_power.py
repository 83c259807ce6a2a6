#!/usr/bin/env python3
"""Power meter reports against the float chain"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dln_fbank as fbank  # noqa: E402

RELATIVE_LIMIT = 5e-4
ABSOLUTE_LIMIT = 2.0
CANC_BELOW_DB = 0.1
CANC_ABOVE_DB = 0.5
REG_POWER_FRAMES = 0x0A8
REG_POWER_TAG = 0x0AC


def complex_words(values):
    """Unpack {im, re} 32-bit words into complex values"""
    values = np.asarray(values, dtype=np.int64)
    real = ((values & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((values >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return real + 1j * imag


def read_reports(path):
    meta, reports = None, []
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "meta":
            meta = dict(zip(("n_elem", "n_user", "signal_lane", "interferer_lane"), map(int, fields[1:5])))
            continue
        tag, n, enabled, converged, count = map(int, fields[1:6])
        values = list(map(int, fields[6:]))
        reports.append({"tag": tag, "n": n, "enabled": enabled, "converged": converged, "count": count,
                        "main": values[0::2], "canc": values[1::2]})
    return meta, reports


def rule_reports(start, writes, d_start, d_report, horizon):
    """Reports after POWER_FRAMES writes, each window classified against every later write"""
    def length(n):
        return 16 << n

    segments = [start] + [(t - d_start, n) for t, n in writes]
    reports = []
    for k, (first, n) in enumerate(segments):
        later = writes[k:]
        tag = -(-first // length(n)) * length(n)
        while tag + length(n) - 1 + d_report <= horizon:
            last = tag + length(n) - 1
            # A window at or after a later write's T - D_START is measured with that length
            if any(tag >= t - d_start for t, _ in later):
                break
            if all(last <= t + 1 - d_report for t, _ in later):
                reports.append((tag, n, last + d_report))
            tag += length(n)
    return reports


def check_rule(path):
    """POWER_TAG and POWER_FRAMES reads around length changes against the rule"""
    start, writes, reads, meta = None, [], [], None
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        values = list(map(int, fields[1:]))
        if fields[0] == "meta":
            meta = values
        elif fields[0] == "start":
            start = tuple(values)
        elif fields[0] == "write":
            writes.append(tuple(values))
        elif fields[0] == "read":
            reads.append(tuple(values))
    d_start, d_report = meta
    horizon = max(t for t, addr, _ in reads if addr == REG_POWER_TAG)
    reports = rule_reports(start, writes, d_start, d_report, horizon)
    print(f"check_ctl_power: length-change rule, {len(writes)} writes, {len(reports)} reports, "
          f"{len(reads)} reads")

    # Every read against the last report shown and the last length written before it
    failures, checked, seen = 0, 0, []
    for read_time, addr, value in reads:
        if addr == REG_POWER_TAG:
            shown = [r for r in reports if r[2] <= read_time][-1]
            expected = shown[0] & 0xFFFFFFFF
            if not seen or seen[-1] != value:
                seen.append(value)
        elif addr == REG_POWER_FRAMES:
            expected = ([start[1]] + [n for t, n in writes if t < read_time])[-1]
        else:
            continue
        checked += 1
        if value != expected:
            failures += 1
            if failures <= 10:
                print(f"check_ctl_power: read of 0x{addr:03X} at TIME {read_time} returned {value}, "
                      f"the rule expects {expected}")
    expected_tags = [tag & 0xFFFFFFFF for tag, _, _ in reports]
    if seen != expected_tags:
        print(f"check_ctl_power: POWER_TAG showed {seen}, the rule expects {expected_tags}")
        failures += 1
    print(f"MEASURE power_rule_checked_reads {checked}")
    print(f"MEASURE power_rule_failures {failures}")
    return failures


def main(run_dir, cfg):
    run = Path(run_dir)
    print(f"check_ctl_power: reading the {cfg} build's reports in {run}")
    meta, reports = read_reports(run / "power_reports.txt")
    n_elem, n_user = meta["n_elem"], meta["n_user"]
    words = np.array([int(t, 16) for t in (run / "power_weights.txt").read_text().split()], dtype=np.int64)
    w = complex_words(words).reshape(n_user, 32, 32)[:, :, :n_elem] / 2**14
    windows = np.fromfile(run / "power_windows.bin", dtype="<u4")
    h = fbank.load_proto()
    g_a, _ = fbank.load_gains()
    failures = 0 if fbank.self_test() else 1
    if not reports:
        print("check_ctl_power: no report to check")
        return False

    offset = 0
    worst = 0.0
    for index, report in enumerate(reports):
        tag, n, count = report["tag"], report["n"], report["count"]
        frames = 1 << n
        x = complex_words(windows[offset:offset + count * n_elem]).reshape(count, n_elem).T
        offset += count * n_elem

        # Frames tag / 16 onward; the first frame with a full history is one earlier
        X, m0 = fbank.analysis(x, tag - 256, h, g_a)
        first = tag // 16 - m0
        X = X[:, :, first:first + frames]
        if X.shape[2] != frames:
            print(f"check_ctl_power: report {index} has {X.shape[2]} frames, expected {frames}")
            failures += 1
            continue
        B = fbank.beamform(X, w)
        for u in range(n_user):
            # Rounding B to integers adds 1/12 LSB^2 per part, except on a beam of zero weights
            expected = np.sum(np.abs(B[u]) ** 2) / 2 ** (n + 5)
            if np.any(w[u]):
                expected += 1 / 6
            seen = report["main"][u]
            error = abs(seen - expected)
            if expected >= 1000:
                worst = max(worst, error / expected)
            if error > RELATIVE_LIMIT * expected + ABSOLUTE_LIMIT:
                print(f"check_ctl_power: report {index} tag {tag} beam {u}: POWER_MAIN {seen}, "
                      f"float {expected:.1f}")
                failures += 1
            if not (report["enabled"] >> u & 1) or not report["converged"]:
                continue

            # Least-squares residual of the selected auxiliary beam over the same frames
            aux = X[meta["interferer_lane"]]
            gain = np.sum(B[u] * np.conj(aux), axis=1) / np.sum(np.abs(aux) ** 2, axis=1)
            optimum = np.sum(np.abs(B[u] - gain[:, None] * aux) ** 2) / 2 ** (n + 5)
            canc = report["canc"][u]
            ratio_db = 10 * np.log10(max(canc, 1) / optimum)
            depth_db = 10 * np.log10(max(canc, 1) / max(seen, 1))
            print(f"MEASURE power_canc_vs_optimum_db_{index} {ratio_db:.3f}")
            print(f"MEASURE power_cancellation_db_{index} {depth_db:.2f}")
            if ratio_db < -CANC_BELOW_DB or ratio_db > CANC_ABOVE_DB:
                print(f"check_ctl_power: report {index} tag {tag} beam {u}: POWER_CANC {canc}, "
                      f"least-squares residual {optimum:.1f} ({ratio_db:+.2f} dB)")
                failures += 1
    if offset != windows.size:
        print(f"check_ctl_power: {windows.size - offset} window words left over")
        failures += 1
    print(f"MEASURE power_main_worst_relative_error {worst:.2e}")
    failures += check_rule(run / "power_rule.txt")
    print(f"check_ctl_power: {len(reports)} reports, " + ("FAILED" if failures else "passed"))
    return failures == 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: check_ctl_power.py <run folder> <large|small>")
    sys.exit(0 if main(sys.argv[1], sys.argv[2]) else 1)
