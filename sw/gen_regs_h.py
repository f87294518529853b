#!/usr/bin/env python3
"""Generate the C register header from the localparam include files."""

import argparse
import glob
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
INCLUDE = os.path.join(ROOT, "rtl", "include")
DEFS_KEEP = ("PKD_BLK_", "PKD_GRP_", "PKD_MOD_", "PKD_RESP_", "PKD_REG_")
UNITS = ("fe", "dec", "mf", "str", "fsc", "seq", "spad", "dmap")
SECTION_BASE = {"CFG": 0x000, "CTL": 0x100, "STAT": 0x180}

# Fields allowed to have a shift and no width, so the header has no mask for them. It is empty,
# and a listed field that has a width is refused.
NO_WIDTH_ALLOWED = {}

LOCALPARAM = re.compile(r"^\s*localparam\s+(?:integer\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*(.*)$")
LITERAL = re.compile(r"(\d+)?'([hdb])([0-9a-fA-F_xz]+)")


def literal(match):
    base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
    return str(int(match.group(3).replace("_", ""), base))


def evaluate(text, values, where):
    expr = LITERAL.sub(literal, text.strip())
    if not re.fullmatch(r"[\w\s+*()<>-]+", expr):
        raise ValueError(f"{where}: cannot evaluate '{text.strip()}'")
    try:
        return int(eval(expr, {"__builtins__": {}}, values))
    except (NameError, SyntaxError, TypeError) as error:
        raise ValueError(f"{where}: cannot evaluate '{text.strip()}': {error}")


def parse(path, values):
    """Return (name, value, section, words) in file order."""
    entries = []
    section = "CFG"
    lines = open(path).read().split("\n")
    index = 0
    while index < len(lines):
        line = lines[index].split("//")[0]
        where = f"{os.path.basename(path)}:{index + 1}"
        index += 1
        match = LOCALPARAM.match(line)
        if not match:
            if "localparam" in line:
                raise ValueError(f"{where}: unparsed localparam line")
            continue
        name, rest = match.groups()
        text = rest
        while ";" not in text:
            if index >= len(lines):
                raise ValueError(f"{where}: unterminated localparam")
            text += " " + lines[index].split("//")[0]
            index += 1
        text = text[:text.index(";")].strip()
        if name.endswith("_CTL_WORDS"):
            section = "CTL"
        elif name.endswith("_STAT_WORDS"):
            section = "STAT"
        if text.startswith("{"):
            items = [item.strip() for item in text.strip("{} ").split(",")]
            if any("{" in item for item in items):
                raise ValueError(f"{where}: replication in '{name}' is not supported")
            words = [evaluate(item, values, where) for item in reversed(items)]
            entries.append((name, None, section, words))
            continue
        value = evaluate(text, values, where)
        values[name] = value
        entries.append((name, value, section, None))
    return entries


def field_lines(prefix, entries, values, block_base, gaps):
    out = []
    for name, value, section, words in entries:
        if words is not None:
            for number, word in enumerate(words):
                out.append((f"{name}_{number}", f"0x{word:08X}u"))
            continue
        out.append((name, str(value)))
        if not name.endswith("_LSB") or prefix is None:
            continue
        field = name[:-4]
        width = values.get(field + "_W")
        offset = SECTION_BASE[section] + 4 * (value // 32)
        shift = value % 32
        out.append((field + "_ADDR", f"0x{block_base + offset:04X}u"))
        out.append((field + "_SHIFT", str(shift)))

        # Refuse a field with no width unless it is a listed gap, and a listed field with a width
        if width is None:
            if field not in NO_WIDTH_ALLOWED:
                raise ValueError(f"{field} has a shift but no {field}_W, so it would have no mask")
            gaps.append(field)
            continue
        if field in NO_WIDTH_ALLOWED:
            raise ValueError(f"{field} now has {field}_W, remove it from NO_WIDTH_ALLOWED")
        if shift + width > 32:
            raise ValueError(f"{field} at bit {shift} with width {width} crosses its word")
        mask = ((1 << width) - 1) << shift
        out.append((field + "_MASK", f"0x{mask:08X}u"))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(ROOT, "sw", "pkd_regs.h"))
    args = parser.parse_args()

    values = {}
    lines = []
    gaps = []
    print("reading pkd_defs.vh", flush=True)
    defs = parse(os.path.join(INCLUDE, "pkd_defs.vh"), values)
    lines.append(("/* Shared definitions */", None))
    for name, value, _, words in defs:
        if words is None and name.startswith(DEFS_KEEP):
            lines.append((name, str(value)))
    for name, value, _, words in defs:
        if name.startswith("PKD_BLK_") and name != "PKD_BLK_W":
            lines.append((name + "_BASE", f"0x{value << 9:04X}u"))

    print("reading pkd_regs_map.vh", flush=True)
    entries = parse(os.path.join(INCLUDE, "pkd_regs_map.vh"), values)
    lines.append(("/* Global block, counters and interrupts */", None))
    for name, value, _, words in entries:
        if words is not None:
            raise ValueError(f"pkd_regs_map.vh: unexpected vector '{name}'")
        if re.fullmatch(r"PKD_GLB_[A-Z_]+", name) and not re.search(r"_(LSB|W|WORDS)$", name):
            lines.append((name + "_ADDR", f"0x{4 * value:04X}u"))
        elif name.startswith("PKD_CNT_") and name not in ("PKD_CNT_N", "PKD_CNT_W"):
            lines.append((name + "_ADDR", f"0x{(values['PKD_BLK_CNT'] << 9) + 4 * value:04X}u"))
        elif name.startswith("PKD_IRQ_") and name != "PKD_IRQ_N":
            lines.append((name + "_BIT", f"(1u << {value})"))
        if name.endswith("_VALUE"):
            lines.append((name, f"0x{value:08X}u"))
        else:
            lines.append((name, str(value)))

    for unit in UNITS:
        path = os.path.join(INCLUDE, f"pkd_{unit}_regs.vh")
        if not os.path.exists(path):
            raise FileNotFoundError(path)
        print(f"reading pkd_{unit}_regs.vh", flush=True)
        base = values["PKD_BLK_" + unit.upper()] << 9
        lines.append((f"/* {unit} block at 0x{base:04X} */", None))
        lines += field_lines(unit, parse(path, values), values, base, gaps)

    # Report the listed gaps, and any entry that no include defines
    unknown = sorted(set(NO_WIDTH_ALLOWED) - set(gaps))
    if unknown:
        raise ValueError(f"NO_WIDTH_ALLOWED lists fields that no include defines: {', '.join(unknown)}")
    if gaps:
        print(f"known gap: {len(gaps)} fields have no width and no mask: {', '.join(gaps)}",
              flush=True)

    guard = "PKD_REGS_H"
    with open(args.out, "w") as handle:
        handle.write("/* Puku-DEMOD register map */\n")
        handle.write("/* Generated by sw/gen_regs_h.py from rtl/include/pkd_defs.vh, pkd_regs_map.vh\n")
        handle.write("   and pkd_<unit>_regs.vh. Do not edit, run the script again. */\n\n")
        handle.write(f"#ifndef {guard}\n#define {guard}\n")
        for name, value in lines:
            if value is None:
                handle.write(f"\n{name}\n")
            else:
                handle.write(f"#define {name} {value}\n")
        handle.write(f"\n#endif /* {guard} */\n")
    print(f"wrote {os.path.relpath(args.out, ROOT)} with {sum(v is not None for _, v in lines)} names")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ValueError, FileNotFoundError) as error:
        print(f"gen_regs_h: {error}", file=sys.stderr)
        sys.exit(1)
