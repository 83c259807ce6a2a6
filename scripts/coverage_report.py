#!/usr/bin/env python3
# RTL coverage report from merged Verilator data
import argparse
import collections
import glob
import os
import sys

KINDS = ("line", "branch")


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text.rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in key[3:].split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            points.append((key, fields, int(count)))
    return points


def write_points(path, points):
    with open(path, "w", encoding="latin-1") as data:
        data.write("# SystemC::Coverage-3\n")
        for key, _, count in points:
            data.write(f"{key}' {count}\n")


def merge_by_source(points):
    # Drop the instance and module names, which differ between testbenches and builds
    merged = {}
    for _, fields, count in points:
        source = tuple((name, value) for name, value in fields.items() if name not in ("h", "page"))
        if source in merged:
            merged[source][2] += count
        else:
            key = "C '" + "".join(f"\x01{name}\x02{value}" for name, value in source)
            key += f"\x01page\x02v_{fields.get('t')}/{os.path.basename(fields.get('f', ''))}"
            merged[source] = [key, dict(fields), count]
    return [tuple(point) for point in merged.values()]


def read_table(path, columns):
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            cells = [cell.strip() for cell in text.split("|")]
            if len(cells) != columns or not all(cells):
                sys.exit(f"{path}:{number}: expected {columns} non-empty fields separated by |")
            rows.append((number, cells))
    return rows


def source_line(cache, path, number):
    if path not in cache:
        with open(path) as source:
            cache[path] = source.read().splitlines()
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def cover_name(fields):
    module = os.path.splitext(os.path.basename(fields.get("f", "")))[0]
    if fields.get("t") == "covergroup":
        return f"{module}.{fields.get('h', '?').split('.', 1)[-1]}"
    label = fields.get("o", "cover")
    if label == "cover":
        label = f"line {fields.get('l')}"
    return f"{module}.{label}"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-known", default="dv/coverage/cover_known.txt")
    parser.add_argument("--write-rtl", help="write the RTL points left after exclusions")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    args = parser.parse_args()

    points = read_points(args.merged)
    print(f"read {len(points)} coverage points from {args.merged}")
    points = merge_by_source(points)
    print(f"{len(points)} points after merging instances, testbenches and builds")
    failures = []

    # Split RTL line and branch points from cover points
    rtl_prefix = os.path.normpath(args.rtl_dir) + os.sep
    rtl = []
    covers = []
    for point in points:
        fields = point[1]
        path = os.path.normpath(fields.get("f", ""))
        if fields.get("t") in KINDS and path.startswith(rtl_prefix) and path.endswith(".sv"):
            rtl.append((point, path))
        elif fields.get("t") in ("user", "covergroup") and not path.startswith(rtl_prefix):
            covers.append(point)
    if not rtl:
        failures.append("no RTL line or branch points in the data")

    # Apply the exclusions, each of which must still match a point
    cache = {}
    excluded = collections.Counter()
    kept = []
    rules = read_table(args.exclusions, 4)
    matches = collections.Counter()
    spans = {}
    for number, (file, kind, pattern, _) in rules:
        if kind != "function":
            continue
        path = os.path.normpath(file)
        source_line(cache, path, 1)
        lines = cache[path]
        starts = [index for index, text in enumerate(lines, 1) if pattern in text]
        if starts:
            ends = [index for index, text in enumerate(lines, 1)
                    if index >= starts[0] and "endfunction" in text]
            spans[number] = (starts[0], ends[0] if ends else starts[0])
    for point, path in rtl:
        fields = point[1]
        line = int(fields.get("l", "0"))
        text = source_line(cache, path, line)
        hit_rule = None
        for number, (file, kind, pattern, _) in rules:
            if os.path.normpath(file) != path:
                continue
            if kind == "function":
                first, last = spans.get(number, (0, -1))
                if first <= line <= last:
                    hit_rule = number
                    break
                continue
            kind, _, arm = kind.partition(" ")
            if pattern not in text or kind not in (fields["t"], "both"):
                continue
            if arm and fields.get("o") != arm:
                continue
            hit_rule = number
            break
        if hit_rule is None:
            kept.append((point, path))
        else:
            matches[hit_rule] += 1
            excluded[(path, fields["t"])] += 1
    print(f"exclusions from {args.exclusions}:")
    for number, (file, kind, pattern, reason) in rules:
        print(f"  {file}: {kind} '{pattern}' ({matches[number]} points): {reason}")
        kind, _, arm = kind.partition(" ")
        if kind not in KINDS + ("both", "function") or (arm and kind not in KINDS):
            failures.append(f"{args.exclusions}:{number}: kind must be line, branch, both or function,"
                            " and only line or branch can name an arm")
        if matches[number] == 0:
            failures.append(f"{args.exclusions}:{number}: exclusion matches no point in {file}")

    # Count per file and in total
    hits = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for (_, fields, count), path in kept:
        figure = hits[path][fields["t"]]
        figure[1] += 1
        figure[0] += count > 0
    total = {kind: [0, 0] for kind in KINDS}
    print()
    print(f"{'file':34} {'lines':>18} {'branches':>18} {'excluded':>9}")
    for path in sorted(hits):
        row = [path.ljust(34)]
        for kind in KINDS:
            hit, count = hits[path][kind]
            total[kind][0] += hit
            total[kind][1] += count
            row.append(f"{hit:5}/{count:<5} {percent(hit, count):5.1f}%")
        row.append(f"{excluded[(path, 'line')] + excluded[(path, 'branch')]:9}")
        print(" ".join(row))
    for path in sorted(glob.glob(os.path.join(args.rtl_dir, "*.sv"))):
        path = os.path.normpath(path)
        if path not in hits:
            note = "all points excluded" if any(key[0] == path for key in excluded) else "no points"
            print(f"{path.ljust(34)} {note}")
    line_pct = percent(*total["line"])
    branch_pct = percent(*total["branch"])
    print(f"{'total':34} {total['line'][0]:5}/{total['line'][1]:<5} {line_pct:5.1f}% "
          f"{total['branch'][0]:5}/{total['branch'][1]:<5} {branch_pct:5.1f}%")
    if line_pct < args.min_line:
        failures.append(f"line coverage {line_pct:.1f}% is below {args.min_line:.0f}%")
    if branch_pct < args.min_branch:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {args.min_branch:.0f}%")
    if args.write_rtl:
        write_points(args.write_rtl, [point for point, _ in kept])

    # Report cover points against the known misses
    known = {}
    for number, (name, reason) in read_table(args.cover_known, 2):
        known[name] = reason
    cover_hits = collections.Counter()
    for _, fields, count in covers:
        cover_hits[cover_name(fields)] += count
    seen = set()
    print()
    print("cover points:")
    for name, count in sorted(cover_hits.items()):
        seen.add(name)
        if count > 0:
            note = "hit"
            if name in known:
                failures.append(f"cover point {name} is hit but listed as a known miss")
        elif name in known:
            note = f"missed, known: {known[name]}"
        else:
            note = "MISSED"
            failures.append(f"cover point {name} missed")
        print(f"  {name:52} {count:9}  {note}")
    for name in sorted(set(known) - seen):
        failures.append(f"known miss {name} names no cover point in the data")
    if not covers:
        failures.append("no cover points in the data")

    print()
    for failure in failures:
        print(f"COVERAGE FAIL: {failure}")
    if failures:
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
