#!/usr/bin/env python3
"""Check that sw/dln_regs.h matches the register map of the interface specification."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "dln_regs.h"


def read_rows(text, title):
    """Rows of the first list-table after a section title, as lists of cell strings."""
    start = text.index(title + "\n")
    table = text.index(".. list-table::", start)
    rows = []
    row = None
    for line in text[table:].splitlines()[1:]:
        if line.startswith("   * - "):
            row = [line[7:].strip()]
            rows.append(row)
        elif line.startswith("     - ") and row is not None:
            row.append(line[7:].strip())
        elif line.startswith("       ") and row is not None:
            row[-1] += " " + line.strip()
        elif line.strip() and not line.startswith("   "):
            break
    return rows[1:]


def header_macros(text):
    """Object-like macros as integers and function-like macros as lambdas."""
    values = {}
    for name, args, body in re.findall(r"#define\s+(\w+)(\(\w+(?:,\s*\w+)*\))?\s+(.+)", text):
        expr = re.sub(r"\(uint(?:16|32)_t\)", "", body)
        expr = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", expr)
        if args:
            params = args.strip("()").replace(" ", "")
            try:
                values[name] = eval(f"lambda {params}: {expr}")
            except SyntaxError:
                pass
        else:
            try:
                values[name] = eval(expr)
            except (SyntaxError, NameError):
                pass
    return values


def main():
    spec = SPEC.read_text()
    macros = header_macros(HEADER.read_text())
    failures = []

    def expect(condition, what):
        if not condition:
            failures.append(what)

    # Register offsets, fixed and arrays
    rows = read_rows(spec, "Register map")
    print(f"check: {len(rows)} registers in the specification")
    for row in rows:
        offset_text, name = row[0], row[1].strip("`")
        base = re.match(r"0x([0-9A-Fa-f]+)(?:\s*\+\s*(\d+)\s*(\w))?", offset_text)
        offset = int(base.group(1), 16)
        plain = name.split("[")[0]
        macro = macros.get(f"DLN_REG_{plain}")
        if base.group(2):
            stride = int(base.group(2))
            for index in range(3):
                expect(callable(macro) and macro(index) == offset + stride * index,
                       f"DLN_REG_{plain}({index}) is not {offset + stride * index:#05x}")
        else:
            expect(macro == offset, f"DLN_REG_{plain} is not {offset:#05x}")

    # Reset values that are plain numbers
    by_name = {row[1].strip("`"): row for row in rows}
    expect(macros.get("DLN_ID_VALUE") == int(by_name["ID"][3], 16), "DLN_ID_VALUE")
    expect(macros.get("DLN_LINK_DROP_CYCLES_RESET") == int(by_name["LINK_DROP_CYCLES"][3]),
           "DLN_LINK_DROP_CYCLES_RESET")
    expect(macros.get("DLN_POWER_FRAMES_RESET") == int(by_name["POWER_FRAMES"][3]),
           "DLN_POWER_FRAMES_RESET")

    # Interrupt bits
    irq_fields = re.findall(r"(\d+) ``(\w+)``", by_name["IRQ_STATUS"][4])
    print(f"check: {len(irq_fields)} interrupt bits")
    for position, field in irq_fields:
        expect(macros.get(f"DLN_IRQ_{field}") == 1 << int(position), f"DLN_IRQ_{field}")
    expect(macros.get("DLN_IRQ_ALL") == sum(1 << int(p) for p, _ in irq_fields), "DLN_IRQ_ALL")

    # Solver controls: reset values, word width and fields
    for name in ("DELTA", "R_FLOOR"):
        expect(macros.get(f"DLN_{name}_RESET") == int(by_name[name][3], 16), f"DLN_{name}_RESET")
        width = re.match(r"(\d+):0 ", by_name[name][4])
        expect(width is not None and
               macros.get("DLN_SOLVER_WORD_MASK") == (1 << (int(width.group(1)) + 1)) - 1,
               f"DLN_SOLVER_WORD_MASK for {name}")
    adapt_text = by_name["ADAPT_CTRL[b]"][4]
    single = re.findall(r"(?<![:\d])(\d+) ``(\w+)``", adapt_text)
    ranges = re.findall(r"(\d+):(\d+) ``(\w+)``", adapt_text)
    print(f"check: {len(single) + len(ranges) + 1} ADAPT_CTRL fields")
    for position, field in single:
        expect(macros.get(f"DLN_ADAPT_{field}") == 1 << int(position), f"DLN_ADAPT_{field}")
    for high, low, field in ranges:
        prefix = "DLN_ADAPT_" + field.removesuffix("_SHIFT")
        mask = ((1 << (int(high) - int(low) + 1)) - 1) << int(low)
        expect(macros.get(f"{prefix}_SHIFT") == int(low), f"{prefix}_SHIFT")
        expect(macros.get(f"{prefix}_MASK") == mask, f"{prefix}_MASK")
    aux_low = re.search(r"``16 \+ N_AUX - 1``:(\d+) ``AUX_SEL``", adapt_text)
    expect(aux_low is not None and macros.get("DLN_ADAPT_AUX_SEL_SHIFT") == int(aux_low.group(1))
           and macros.get("DLN_ADAPT_AUX_SEL_MASK") == 0xFF << int(aux_low.group(1)),
           "DLN_ADAPT_AUX_SEL")
    status_fields = re.findall(r"(?<![:\d])(\d+) ``(\w+)``", by_name["SOLVER_STATUS[u]"][4])
    expect(len(status_fields) == 2, "SOLVER_STATUS fields")
    for position, field in status_fields:
        expect(macros.get(f"DLN_SOLVER_STATUS_{field}") == 1 << int(position),
               f"DLN_SOLVER_STATUS_{field}")

    # Target bits of COMMIT
    commit_text = by_name["COMMIT"][4]
    for field, name in (("auxiliary set", "AUX"), ("calibration", "CAL"), ("mask", "MASK")):
        position = re.search(r"(\d+) " + field, commit_text)
        expect(position is not None and macros.get(f"DLN_TGT_{name}") == 1 << int(position.group(1)),
               f"DLN_TGT_{name}")
    expect(macros.get("DLN_TGT_USER")(3) == 8, "DLN_TGT_USER")
    epoch = re.search(r"(\d+):(\d+) epoch", commit_text)
    expect(macros.get("DLN_COMMIT_EPOCH_SHIFT") == int(epoch.group(2)), "DLN_COMMIT_EPOCH_SHIFT")

    # Commit codes and cancel codes
    codes = read_rows(spec, "Commits")
    for code, name, _ in codes:
        expect(macros.get(f"DLN_CODE_{name.strip('`')}") == int(code), f"DLN_CODE_{name}")
    extra = re.findall(r"``(\w+)`` \((\d+)\)", spec)
    print(f"check: {len(codes) + len(extra)} status codes")
    for name, code in extra:
        expect(macros.get(f"DLN_CODE_{name}") == int(code), f"DLN_CODE_{name}")

    # Loader address map
    loader = read_rows(spec, "Weight loader")
    expect(macros["DLN_AXI_USER_BASE"](2) == 0x2000, "DLN_AXI_USER_BASE")
    expect(macros["DLN_AXI_AUX_BASE"](3) == 0x0B000, "DLN_AXI_AUX_BASE")
    expect(macros.get("DLN_AXI_CAL_BASE") == int(loader[2][0].strip("`"), 16), "DLN_AXI_CAL_BASE")
    expect(macros["DLN_AXI_WEIGHT_OFFSET"](5, 7) == (32 * 5 + 7) * 4, "DLN_AXI_WEIGHT_OFFSET")

    for failure in failures:
        print(f"check: mismatch: {failure}")
    print(f"check: {'passed' if not failures else 'FAILED'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
