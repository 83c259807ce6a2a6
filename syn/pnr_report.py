#!/usr/bin/env python3
"""Layout results of each block."""

import json
import os
import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
CHECKS = ["WC setup", "WC hold", "BC setup", "BC hold"]


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return [line.rstrip("\n") for line in path.open() if line.strip()]


def read_corner_slack(path):
    figures = {}
    for line in read_lines(path):
        match = re.fullmatch(r"(WC|BC) (setup|hold) (-?[0-9]+(?:\.[0-9]+)?)", line)
        if match:
            figures[f"{match[1]} {match[2]}"] = float(match[3])
            continue
        match = re.fullmatch(r"unrouted ([0-9]+)", line)
        if match:
            figures["unrouted"] = int(match[1])
            continue
        raise ReportError(f"cannot parse '{line}' in {path}")
    for key in CHECKS + ["unrouted"]:
        if key not in figures:
            raise ReportError(f"no {key} line in {path}")
    return figures


def read_metric(path, key):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def read_synth_cells(path):
    for line in read_lines(path):
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells" and fields[0].isdigit():
            return int(fields[0])
    raise ReportError(f"no cell count line in {path}")


def block_row(directory, name):
    base = f"asap7/{name}/base"
    reports = directory / "reports" / base
    logs = directory / "logs" / base
    slack = read_corner_slack(reports / "6_corner_slack.rpt")
    drc = int(read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    cells = read_synth_cells(reports / "synth_stat.txt")
    macros = int(read_metric(logs / "6_report.json", "finish__design__instance__count__macros"))
    area = float(read_metric(logs / "6_report.json", "finish__design__die__area"))
    return {"cells": cells - macros, "macros": macros, "area": area, "drc": drc, **slack}


def row_met(row):
    return row["drc"] == 0 and row["unrouted"] == 0 and all(row[check] >= 0 for check in CHECKS)


def row_text(row):
    return f"{row['cells']:>7} {row['macros']:>6} {row['area']:>9.0f}" \
        + "".join(f" {row[check]:>9.1f}" for check in CHECKS) + f" {row['drc']:>5} {row['unrouted']:>8}"


def check_block(name, directory):
    """Print one block's figures and return 0 when it meets every check."""
    try:
        row = block_row(Path(directory), name)
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        print(f"FAILED: {error}")
        return 1
    print(row_text(row))
    return 0 if row_met(row) else 1


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--block":
        return check_block(sys.argv[2], sys.argv[3])
    build = Path(sys.argv[1] if len(sys.argv) > 1 else REPO / "build" / "pnr").resolve()
    keys_file = build / "keys.txt"
    if not keys_file.is_file():
        print(f"pnr_report: FAILED, no block keys in {keys_file}, run syn/pnr.sh first")
        return 1
    keys = {}
    for line in keys_file.read_text().splitlines():
        name, key, directory = line.split()
        keys[name] = (key, Path(directory))

    only = os.environ.get("PNR_BLOCKS", "").split()
    blocks = []
    for line in (REPO / "syn" / "pnr" / "blocks.list").read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if only and fields[0] not in only:
            continue
        params = [field for field in fields[2:] if "=" in field and not field.startswith("flow:")]
        blocks.append((fields[0], fields[1], " ".join(params)))
    if not blocks:
        print(f"pnr_report: no block matches '{' '.join(only)}'")
        return 1

    print(f"pnr_report: reading {len(blocks)} blocks")
    print(f"{'block':<18} {'top':<19} {'parameters':<28} {'key':<16} {'run':<17} {'cells':>7} {'macros':>6}"
          f" {'die um2':>9}" + "".join(f" {check:>9}" for check in CHECKS)
          + f" {'DRC':>5} {'unrouted':>8}  result")
    failed = 0
    for name, top, params in blocks:
        lead = f"{name:<18} {top:<19} {params:<28}"
        if name not in keys:
            print(f"{lead} FAILED: no key, the list changed since syn/pnr.sh ran")
            failed += 1
            continue
        key, directory = keys[name]
        passed = directory / "pass"
        if passed.is_file():
            run, figures = passed.read_text().strip().split(" ", 1)
            print(f"{lead} {key:<16} {run:<17} {figures}  met")
            continue
        failed += 1
        try:
            row = block_row(directory, name)
        except (ReportError, ValueError, json.JSONDecodeError):
            print(f"{lead} {key:<16} {'-':<17} no passing result for this key")
            continue
        print(f"{lead} {key:<16} {'-':<17} {row_text(row)}  MISSED")
    if failed:
        print(f"pnr_report: {failed} of {len(blocks)} blocks have no passing result for their present key")
        return 1
    print(f"pnr_report: all {len(blocks)} blocks routed and met every check at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())
