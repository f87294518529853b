#!/usr/bin/env python3
"""Check the C register header against its generator, the interface tables and the RTL includes."""

import argparse
import difflib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
HEADER = os.path.join(ROOT, "sw", "pkd_regs.h")
GENERATOR = os.path.join(ROOT, "sw", "gen_regs_h.py")
INTERFACE = os.path.join(ROOT, "doc", "interface.rst")
TABLES = os.path.join(ROOT, "doc", "interface")
INCLUDE = os.path.join(ROOT, "rtl", "include")
UNITS = ("fe", "dec", "mf", "str", "fsc", "seq", "spad", "dmap")
CTL_OFFSET = 0x100
STAT_OFFSET = 0x180

failures = []


def fail(what):
    failures.append(what)
    print(f"  mismatch: {what}", flush=True)


# Header and generator

def regenerate():
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "pkd_regs.h")
        result = subprocess.run([sys.executable, GENERATOR, "--out", path], capture_output=True,
                                text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            raise RuntimeError("the generator failed")
        fresh = open(path).read().splitlines()
    gaps = set()
    for line in result.stdout.splitlines():
        if line.startswith("known gap:"):
            gaps.update(name.strip() for name in line.split(":", 2)[2].split(","))
    committed = open(HEADER).read().splitlines()
    if fresh != committed:
        diff = list(difflib.unified_diff(committed, fresh, "sw/pkd_regs.h", "regenerated",
                                         lineterm=""))
        print("\n".join(diff[:40]))
        fail(f"sw/pkd_regs.h differs from the generator's output in {len(diff)} diff lines")
    else:
        print(f"  sw/pkd_regs.h equals the generator's output ({len(committed)} lines)", flush=True)
    return gaps


def read_header():
    defines = {}
    for line in open(HEADER):
        match = re.match(r"#define\s+(\w+)\s+(.*?)\s*$", line)
        if not match or match.group(1) == "PKD_REGS_H":
            continue
        text = match.group(2)
        shift = re.fullmatch(r"\(1u << (\d+)\)", text)
        if shift:
            defines[match.group(1)] = 1 << int(shift.group(1))
            continue
        number = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", text)
        if not number:
            raise ValueError(f"header line not understood: {line.strip()}")
        defines[match.group(1)] = int(number.group(1), 0)
    return defines


# Interface tables

def list_tables(path):
    """Yield (header, rows) for every list-table, each row a list of cell texts."""
    lines = open(path).read().split("\n")
    index = 0
    while index < len(lines):
        if not lines[index].strip().startswith(".. list-table::"):
            index += 1
            continue
        index += 1
        rows = []
        while index < len(lines):
            line = lines[index]
            if line.strip() and not line.startswith(" "):
                break
            stripped = line.strip()
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
            elif stripped.startswith("- ") and rows:
                rows[-1].append(stripped[2:])
            elif stripped and rows and not stripped.startswith(":"):
                rows[-1][-1] += " " + stripped
            index += 1
        if rows:
            yield [cell.strip() for cell in rows[0]], [[c.strip() for c in r] for r in rows[1:]]


def literal(cell):
    return cell.strip().strip("`")


def number(cell):
    text = literal(cell).replace(",", "").replace("_", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text):
        return int(text, 0)
    return None


def bits(cell):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", cell.strip())
    if not match:
        return None
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return high, low


def block_bases():
    bases = {}
    for header, rows in list_tables(INTERFACE):
        if header[:2] != ["Block base", "Block"]:
            continue
        for row in rows:
            base = number(row[0])
            unit = re.search(r"\(``(\w+)``\)", row[1])
            if base is None:
                continue
            if unit:
                bases[unit.group(1)] = base
            elif row[1].startswith("Global"):
                bases["global"] = base
            elif row[1].startswith("Statistics"):
                bases["cnt"] = base
    return bases


def simple_fields(path):
    """Rows of a simple table with section, word, bits, field and reset columns."""
    fields = []
    lines = open(path).read().split("\n")
    for index, line in enumerate(lines):
        if line.split()[:5] != ["section", "word", "bits", "field", "reset"]:
            continue
        for row in lines[index + 2:]:
            if row.startswith("="):
                break
            cells = row.split()
            section = {"config": 0, "control": CTL_OFFSET, "status": STAT_OFFSET}[cells[0]]
            span = bits(cells[2])
            fields.append((section + 4 * int(cells[1]), span[0], span[1], cells[3],
                           number(cells[4])))
    return fields


def unit_fields(unit):
    """Rows of the register tables of a unit block as (offset, high, low, name, reset)."""
    fields = simple_fields(os.path.join(TABLES, f"{unit}.rst"))
    for header, rows in list_tables(os.path.join(TABLES, f"{unit}.rst")):
        if header[:4] != ["Offset", "Bits", "Name", "Reset"]:
            continue
        for row in rows:
            offset = number(row[0])
            span = bits(row[1])
            names = re.findall(r"``(\w+)``", row[2])
            if offset is None or span is None or len(names) != 1:
                raise ValueError(f"{unit}.rst: register row not understood: {row[:4]}")
            fields.append((offset, span[0], span[1], names[0], number(row[3])))
    return fields


# RTL includes, read on their own terms

def include_values(path, values):
    """Integers and vectors of one include, vectors as lists of words from word 0."""
    text = re.sub(r"//[^\n]*", "", open(path).read())
    order = []
    for match in re.finditer(r"localparam\s+(?:integer\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]*);",
                             text):
        name, expr = match.group(1), " ".join(match.group(2).split())
        expr = re.sub(r"(\d+)?'([hdb])([0-9a-fA-F_]+)",
                      lambda m: str(int(m.group(3).replace("_", ""),
                                        {"h": 16, "d": 10, "b": 2}[m.group(2)])), expr)
        if expr.startswith("{"):
            items = [item.strip() for item in expr.strip("{} ").split(",")]
            values[name] = [eval(item, {"__builtins__": {}}, dict(values)) for item in reversed(items)]
        else:
            values[name] = eval(expr, {"__builtins__": {}}, dict(values))
        order.append(name)
    return order


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=".")
    parser.add_argument("--lanes", default="1")
    parser.add_argument("--seed", default="1")
    parser.parse_args()

    print("regs_header: regenerating the header", flush=True)
    gaps = regenerate()
    header = read_header()
    bases = block_bases()
    print(f"regs_header: {len(header)} defines, {len(bases)} block bases in the register map",
          flush=True)
    for unit in UNITS + ("global", "cnt"):
        if unit not in bases:
            fail(f"no block base for {unit} in the register map table")
        else:
            name = "PKD_BLK_" + {"global": "GLOBAL", "cnt": "CNT"}.get(unit, unit.upper()) + "_BASE"
            if header.get(name) != bases[unit]:
                fail(f"{name} is {header.get(name)}, the register map gives 0x{bases[unit]:04X}")

    addr_checked = set()
    no_mask = []
    renamed = []
    doc_offsets = 0
    doc_resets = 0
    include_offsets = 0
    include_resets = 0

    # Unit blocks against their tables
    values = {}
    include_values(os.path.join(INCLUDE, "pkd_defs.vh"), values)
    include_values(os.path.join(INCLUDE, "pkd_regs_map.vh"), values)
    for unit in UNITS:
        prefix = f"PKD_{unit.upper()}_"
        base = bases.get(unit, 0)
        fields = unit_fields(unit)
        doc_bits = {}
        for offset, high, low, name, reset in fields:
            key = prefix + name
            if key + "_ADDR" not in header and name.startswith(unit.upper() + "_"):
                key = prefix + name[len(unit) + 1:]
            if key + "_ADDR" not in header:
                same = [other[:-5] for other, value in header.items()
                        if other.startswith(prefix) and other.endswith("_ADDR")
                        and value == base + offset and header.get(other[:-5] + "_SHIFT") == low]
                if len(same) == 1:
                    renamed.append(f"{name} is {same[0]} in the header")
                    key = same[0]
            mask = ((1 << (high - low + 1)) - 1) << low
            if header.get(key + "_ADDR") != base + offset:
                fail(f"{key}_ADDR is {header.get(key + '_ADDR')}, the table gives "
                     f"0x{base + offset:04X}")
            if header.get(key + "_SHIFT") != low:
                fail(f"{key}_SHIFT is {header.get(key + '_SHIFT')}, the table gives bit {low}")
            if key + "_MASK" not in header:
                no_mask.append(key)
            elif header[key + "_MASK"] != mask:
                fail(f"{key}_MASK is {header[key + '_MASK']}, the table gives bits {high}:{low}")
            addr_checked.add(key + "_ADDR")
            doc_offsets += 1
            if reset is not None and offset < STAT_OFFSET:
                doc_bits.setdefault(offset, []).append((mask, reset << low, name))

        # Reset words, each defined bit from its table row when the table gives it
        order = include_values(os.path.join(INCLUDE, f"pkd_{unit}_regs.vh"), values)
        for section, start in (("CFG", 0), ("CTL", CTL_OFFSET)):
            words = values.get(f"{prefix}{section}_WORDS", 0)
            vector = values.get(f"{prefix}{section}_RESET")
            if words == 0:
                continue
            if isinstance(vector, int):
                vector = [vector]
            for word in range(words):
                name = f"{prefix}{section}_RESET_{word}"
                if words == 1 and name not in header:
                    name = f"{prefix}{section}_RESET"
                if name not in header:
                    if vector is None:
                        continue
                    fail(f"{name} missing from the header")
                    continue
                value = header[name]
                covered = 0
                for mask, reset, field in doc_bits.get(start + 4 * word, []):
                    covered |= mask
                    if value & mask != reset:
                        fail(f"{name} bits 0x{mask:08X} are 0x{value & mask:08X}, the {field} row "
                             f"gives 0x{reset:08X}")
                doc_resets += bool(covered)
                if covered != 0xFFFFFFFF:
                    expected = vector[word] if vector is not None else 0
                    if value & ~covered & 0xFFFFFFFF != expected & ~covered & 0xFFFFFFFF:
                        fail(f"{name} is 0x{value:08X}, the include gives 0x{expected:08X}")
                    include_resets += 1

        # Offsets that the tables do not give, from the include's field positions
        section = 0
        for name in order:
            if name.endswith("_CTL_WORDS"):
                section = CTL_OFFSET
            elif name.endswith("_STAT_WORDS"):
                section = STAT_OFFSET
            if not name.endswith("_LSB") or not name.startswith(prefix):
                continue
            key = name[:-4] + "_ADDR"
            if key in addr_checked or key in values:
                continue
            expected = base + section + 4 * (values[name] // 32)
            if header.get(key) != expected:
                fail(f"{key} is {header.get(key)}, the include gives 0x{expected:04X}")
            addr_checked.add(key)
            include_offsets += 1
        print(f"  {unit}: {len(fields)} table rows checked", flush=True)

    # Global words and their identity values
    for header_row, rows in list_tables(os.path.join(TABLES, "global.rst")):
        if header_row[:4] != ["Offset", "Name", "Access", "Reset"]:
            continue
        for row in rows:
            key = "PKD_GLB_" + literal(row[1]) + "_ADDR"
            if header.get(key) != number(row[0]):
                fail(f"{key} is {header.get(key)}, the table gives {row[0]}")
            addr_checked.add(key)
            doc_offsets += 1
            reset = number(row[3])
            if literal(row[1]) in ("ID", "VERSION"):
                if header.get(f"PKD_REG_{literal(row[1])}_VALUE") != reset:
                    fail(f"PKD_REG_{literal(row[1])}_VALUE differs from the table's {row[3]}")
                doc_resets += 1
    print("  global: word offsets and identity values checked", flush=True)

    # Counters and interrupt bits
    for header_row, rows in list_tables(os.path.join(TABLES, "counters.rst")):
        if header_row[:2] != ["Offset", "Name"]:
            continue
        for row in rows:
            key = "PKD_CNT_" + literal(row[1]) + "_ADDR"
            if header.get(key) != bases.get("cnt", 0) + number(row[0]):
                fail(f"{key} is {header.get(key)}, the table gives {row[0]}")
            addr_checked.add(key)
            doc_offsets += 1
    irq_rows = 0
    for header_row, rows in list_tables(os.path.join(TABLES, "errors.rst")):
        if header_row[:2] != ["Bit", "Name"]:
            continue
        for row in rows:
            key = "PKD_IRQ_" + literal(row[1]) + "_BIT"
            if header.get(key) != 1 << number(row[0]):
                fail(f"{key} is {header.get(key)}, the table gives bit {row[0]}")
            irq_rows += 1
    print(f"  counters and {irq_rows} interrupt bits checked", flush=True)

    # Refuse an include constant that reads as a register address
    for name in sorted(header):
        if name.endswith("_ADDR") and name not in addr_checked and isinstance(values.get(name), int):
            fail(f"{name} is an include constant ({values[name]}) named like a register address")
            addr_checked.add(name)

    # Every offset of the header has been compared with one source
    unchecked = sorted(name for name in header if name.endswith("_ADDR") and name not in addr_checked)
    for name in unchecked:
        fail(f"{name} has no table row and no include field")
    for note in renamed:
        fail(f"name differs from the table: {note}")
    # Every table field has a mask, except the generator's listed gaps
    for name in no_mask:
        if name not in gaps:
            fail(f"{name} has a shift but no mask in the header")
    known = [name for name in no_mask if name in gaps]
    if known:
        print(f"  known gap: {len(known)} table fields have no mask, listed by the generator: "
              f"{', '.join(known)}", flush=True)

    print(f"regs_header: {doc_offsets} offsets and {doc_resets} reset words from the tables, "
          f"{include_offsets} offsets and {include_resets} reset words from the includes",
          flush=True)
    if failures:
        print(f"TEST FAILED: {len(failures)} mismatches")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
