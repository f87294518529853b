"""Register words and reset values as the interface specification tables give them."""

import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
DOC = os.path.join(ROOT, "doc", "interface")
SECTIONS = {"config": 0x000, "control": 0x100, "status": 0x180}
BLOCK_FILES = ("fe", "dec", "mf", "str", "fsc", "seq", "spad", "dmap")
BLOCK_BASES = {"global": 0x0000, "fe": 0x0200, "dec": 0x0400, "mf": 0x0600, "str": 0x0800,
               "fsc": 0x0A00, "seq": 0x0C00, "spad": 0x0E00, "dmap": 0x1000, "cnt": 0x1200}


def _cell(text):
    return text.strip().strip("`").strip()


def _number(text):
    """A number cell, where a remark in parentheses may follow the value."""
    text = text.split("(")[0].strip().strip("`").replace(",", "")
    return int(text, 0)


def _bits(text):
    text = _cell(text)
    if ":" in text:
        high, low = (int(part) for part in text.split(":"))
    elif " to " in text:
        high, low = (int(part) for part in text.split(" to "))
    else:
        high = low = int(text)
    return low, high - low + 1


def list_tables(text):
    """Rows of every list-table, each row a list of cell texts."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip().startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or
                                          lines[index].startswith("   ")):
                line = lines[index]
                stripped = line.strip()
                if stripped.startswith("* - "):
                    rows.append([stripped[4:]])
                elif stripped.startswith("- ") and rows:
                    rows[-1].append(stripped[2:])
                elif stripped == "-" and rows:
                    rows[-1].append("")
                elif stripped and rows and not stripped.startswith(":"):
                    rows[-1][-1] += " " + stripped
                index += 1
            tables.append(rows)
        else:
            index += 1
    return tables


def simple_tables(text):
    """Rows of every simple table (lines of '=' columns), each row a list of cell texts."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if re.match(r"^=+( +=+)+$", lines[index]):
            edges = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[index])]
            rows = []
            index += 1
            borders = 1
            while index < len(lines) and borders < 3:
                line = lines[index]
                if re.match(r"^=+( +=+)+$", line):
                    borders += 1
                elif line.strip():
                    cells = []
                    for number, (start, end) in enumerate(edges):
                        stop = edges[number + 1][0] if number + 1 < len(edges) else len(line)
                        cells.append(line[start:stop].strip())
                    rows.append(cells)
                index += 1
            tables.append(rows)
        else:
            index += 1
    return tables


class Field:
    def __init__(self, block, address, lsb, width, name, reset, access, section):
        self.block = block
        self.address = address
        self.lsb = lsb
        self.width = width
        self.name = name
        self.reset = reset
        self.access = access
        self.section = section

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


def unit_fields(block, lanes):
    """Fields of one unit block from its list-table or simple table."""
    with open(os.path.join(DOC, block + ".rst")) as handle:
        text = handle.read()
    base = BLOCK_BASES[block]
    fields = []
    for rows in list_tables(text):
        header = [_cell(c) for c in rows[0]]
        if header[:4] != ["Offset", "Bits", "Name", "Reset"]:
            continue
        for row in rows[1:]:
            offset = _number(row[0])
            lsb, width = _bits(row[1])
            section = "config" if offset < 0x100 else "control" if offset < 0x180 else "status"
            # A reset given as another field's name takes that field's reset value
            named = {f.name: f.reset for f in fields}
            reset = named[_cell(row[3])] if _cell(row[3]) in named else _number(row[3])
            fields.append(Field(block, base + offset, lsb, width, _cell(row[2]), reset,
                                _cell(row[4]), section))
    for rows in simple_tables(text):
        header = [c.lower() for c in rows[0]]
        if header[:5] != ["section", "word", "bits", "field", "reset"]:
            continue
        for row in rows[1:]:
            lsb, width = _bits(row[2])
            offset = SECTIONS[row[0]] + 4 * int(row[1])
            fields.append(Field(block, base + offset, lsb, width, row[3], _number(row[4]),
                                row[5], row[0]))
    return fields


def global_fields(lanes, rows_count=32):
    with open(os.path.join(DOC, "global.rst")) as handle:
        text = handle.read()
    fields = []
    for rows in list_tables(text):
        header = [_cell(c) for c in rows[0]]
        if header[:4] != ["Offset", "Name", "Access", "Reset"]:
            continue
        for row in rows[1:]:
            reset = _cell(row[3])
            if reset == "by build":
                value = lanes | (rows_count << 8) | (4 * lanes << 16)
                width = 24
            else:
                value = _number(reset)
                width = 32
            fields.append(Field("global", _number(row[0]), 0, width, _cell(row[1]), value,
                                _cell(row[2]), "config"))
    return fields


def counter_fields():
    with open(os.path.join(DOC, "counters.rst")) as handle:
        text = handle.read()
    fields = []
    for rows in list_tables(text):
        header = [_cell(c) for c in rows[0]]
        if header[:2] != ["Offset", "Name"]:
            continue
        for row in rows[1:]:
            fields.append(Field("cnt", BLOCK_BASES["cnt"] + _number(row[0]), 0, 32,
                                _cell(row[1]), 0, "RW", "counter"))
    return fields


def all_fields(lanes):
    fields = global_fields(lanes)
    for block in BLOCK_FILES:
        fields += unit_fields(block, lanes)
    return fields + counter_fields()


def words(fields):
    """Reset value and defined-bit mask of every word, by address."""
    out = {}
    for field in fields:
        value, mask, names = out.get(field.address, (0, 0, []))
        out[field.address] = (value | ((field.reset << field.lsb) & field.mask),
                              mask | field.mask, names + [field.name])
    return out
