#!/usr/bin/env python3
"""Vectors for the post-processing test: drained rows, bank parameters, tables and expected outputs."""

import argparse
import os

import numpy as np

ROWS = 32
JOB_FIELDS = {  # name: (lsb, width), as in the job descriptor table of the design document
    "slot": (0, 1), "layer": (1, 2), "bank": (3, 1), "k": (4, 7), "n": (11, 6),
    "src_hid": (17, 1), "src_buf": (18, 1), "dst_buf": (19, 1), "last": (20, 1),
    "close": (21, 1), "wcnt": (22, 5), "wmask": (27, 16), "wbase": (43, 8),
}
ACT_NONE, ACT_RELU, ACT_TABLE, ACT_RESERVED = 0, 1, 2, 3
CASES = {"tie to even": 0, "tie to odd": 0, "saturate high": 0, "saturate low": 0, "relu zero": 0,
         "table": 0, "shift 0": 0}


def pack_job(**fields):
    word = 0
    for name, value in fields.items():
        lsb, width = JOB_FIELDS[name]
        assert 0 <= value < (1 << width), (name, value)
        word |= value << lsb
    return word


def clamp8(value):
    return max(-128, min(127, value))


def signed8(value):
    return value - 256 if value & 0x80 else value


def requantize(acc, bias, scale, shift, act, table):
    """Post-processing of one part, as the design document states it."""
    total = (acc + bias) * scale
    if shift == 0:
        rounded = total
    else:
        floor = total >> shift
        rest = total - (floor << shift)
        half = 1 << (shift - 1)
        rounded = floor + (1 if rest > half or (rest == half and floor & 1) else 0)
        if rest == half and -128 <= rounded <= 127:
            CASES["tie to odd" if floor & 1 else "tie to even"] += 1
    CASES["shift 0"] += shift == 0
    CASES["saturate high"] += rounded > 127
    CASES["saturate low"] += rounded < -128
    y = clamp8(rounded)
    if act == ACT_RELU:
        CASES["relu zero"] += y < 0
        return max(y, 0)
    if act == ACT_TABLE:
        CASES["table"] += 1
        entry = table[(y + 128) >> 2]
        base, slope = signed8(entry & 0xFF), signed8(entry >> 8)
        return clamp8(base + ((slope * (y & 3)) >> 2))
    return y


def to_u32(value):
    return value & 0xFFFFFFFF


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    cols = 4 * lanes
    rng = np.random.default_rng(args.seed)
    print(f"gen: ROWS={ROWS} COLS={cols} LANES={lanes} seed={args.seed}", flush=True)

    # Choose layer parameters: shift and activation per bank and layer
    layer_shift = [[0, 9, 20, 31], [1, 16, 27, 12]]
    layer_act = [[ACT_NONE, ACT_RELU, ACT_TABLE, ACT_RESERVED], [ACT_TABLE, ACT_NONE, ACT_RELU, ACT_TABLE]]

    # Draw row parameters, with unit and power-of-two scales on some rows for exact ties
    bias = rng.integers(-(1 << 31), 1 << 31, size=(2, 4, ROWS, 2))
    scale = rng.integers(0, 1 << 16, size=(2, 4, ROWS))
    for bank in range(2):
        for layer in range(4):
            shift = layer_shift[bank][layer]
            for r in range(ROWS):
                if r % 4 == 0:
                    scale[bank, layer, r] = 1
                elif r % 4 == 1:
                    scale[bank, layer, r] = 1 << int(rng.integers(0, 16))
                if r % 8 == 2:
                    scale[bank, layer, r] = 0xFFFF
                if r % 4 != 3:
                    bias[bank, layer, r] = rng.integers(-(1 << 20), 1 << 20, size=2)
                if shift > 24 and r % 4 == 0:
                    bias[bank, layer, r] = rng.integers(-(1 << 31), 1 << 31, size=2)

    # Draw tables: a tanh-like ramp in bank 0 and random entries in bank 1
    tables = []
    points = np.clip(np.round(127 * np.tanh(np.arange(-128, 132, 4) / 48.0)), -128, 127).astype(int)
    ramp = []
    for idx in range(64):
        base = int(points[idx])
        slope = int(np.clip(points[idx + 1] - points[idx], -128, 127))
        ramp.append((base & 0xFF) | ((slope & 0xFF) << 8))
    tables.append(ramp)
    tables.append([int(v) for v in rng.integers(0, 1 << 16, size=64)])

    # Build the drain job list
    jobs = []

    def add(n, gap=0, **fields):
        fields.setdefault("bank", int(rng.integers(2)))
        fields.setdefault("layer", int(rng.integers(4)))
        fields.setdefault("slot", int(rng.integers(2)))
        fields.setdefault("dst_buf", int(rng.integers(2)))
        fields.setdefault("last", 0)
        fields.setdefault("close", fields["last"])
        fields.setdefault("wcnt", cols)
        fields.setdefault("wmask", (1 << cols) - 1)
        fields.setdefault("k", int(rng.integers(1, 65)))
        jobs.append((gap, n, fields))

    # Hidden layers over every bank and layer
    for bank in range(2):
        for layer in range(4):
            add(32, gap=int(rng.choice([0, 0, 3])), bank=bank, layer=layer)
    add(1, slot=1, dst_buf=0)
    add(7, gap=1)
    # Last layers: full batch, partial batch, mixed batch with two jobs
    add(16, last=1, slot=0, bank=0, layer=2)
    add(16, last=1, slot=1, bank=1, layer=0, wcnt=max(1, cols - 3))
    mask = int(rng.integers(1, (1 << cols) - 1))
    add(30, last=1, close=0, slot=0, bank=0, layer=1, wmask=mask)
    add(30, last=1, close=1, slot=0, bank=1, layer=0, wmask=((1 << cols) - 1) ^ mask)
    add(32, gap=2, bank=1, layer=3)
    add(5, last=1, slot=1, bank=1, layer=2, wcnt=1)
    add(3, last=1, slot=0, bank=0, layer=3, wcnt=2 if cols > 1 else 1)
    add(32, last=1, slot=1, bank=0, layer=0)

    # Draw accumulators per row, with ties and saturation on chosen rows
    acc_lines = []
    results = []
    for gap, n, f in jobs:
        bank, layer = f["bank"], f["layer"]
        shift, act = layer_shift[bank][layer], layer_act[bank][layer]
        out = np.zeros((n, cols, 2), dtype=np.int64)
        bus_i = []
        bus_q = []
        for r in range(n):
            row_acc = np.zeros((cols, 2), dtype=np.int64)
            for c in range(cols):
                for part in range(2):
                    b = int(bias[bank, layer, r, part])
                    s = int(scale[bank, layer, r])
                    kind = (r + c + part) % 6
                    if kind == 0:
                        acc = int(rng.integers(-(1 << 31), 1 << 31))
                    elif kind in (1, 2) and s == 1 and shift >= 1:
                        m = int(rng.integers(-130, 130))
                        acc = (2 * m + 1) * (1 << (shift - 1)) - b
                    elif kind == 3:
                        acc = int(rng.choice([(1 << 21) - 1, -(1 << 21) + 1, (1 << 31) - 1, -(1 << 31)]))
                    else:
                        acc = int(rng.integers(-(1 << 21), 1 << 21))
                    acc = ((acc + (1 << 31)) % (1 << 32)) - (1 << 31)
                    row_acc[c, part] = acc
                    out[r, c, part] = requantize(acc, b, s, shift, act, tables[bank])
            acc_lines.append(row_acc)
        results.append(out)

    # Collect the rows of the final hidden buffers that their latest writer wrote
    hid = {}
    for (gap, n, f), out in zip(jobs, results):
        if not f["last"]:
            for r in range(ROWS):
                hid.pop((f["slot"], f["dst_buf"], r), None)
            for r in range(n):
                hid[(f["slot"], f["dst_buf"], r)] = out[r]

    # Collect the output beats in close order
    beats = []
    pending = {}
    for (gap, n, f), out in zip(jobs, results):
        if not f["last"]:
            continue
        slot = f["slot"]
        merged = pending.setdefault(slot, np.zeros((n, cols, 2), dtype=np.int64))
        for c in range(cols):
            if (f["wmask"] >> c) & 1:
                merged[:, c, :] = out[:, c, :]
        if f["close"]:
            del pending[slot]
            for w in range(f["wcnt"]):
                for start in range(0, n, lanes):
                    cnt = min(lanes, n - start)
                    beats.append((cnt, start + cnt == n, merged[start:start + cnt, w, :],
                                  w == f["wcnt"] - 1 and start + cnt == n, slot))
    symbols = sum(b[0] for b in beats)
    print("gen: parts per case: " + ", ".join(f"{name} {count}" for name, count in CASES.items()),
          flush=True)
    if min(CASES.values()) == 0:
        raise SystemExit("gen: a required case was not drawn")
    print(f"gen: {len(jobs)} jobs, {len(acc_lines)} rows, {len(hid)} hidden rows, {len(beats)} beats, "
          f"{symbols} symbols", flush=True)

    # Write the vector files
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "par.hex"), "w") as handle:
        for bank in range(2):
            for layer in range(4):
                for r in range(ROWS):
                    word = (to_u32(int(bias[bank, layer, r, 0])) | (to_u32(int(bias[bank, layer, r, 1])) << 32)
                            | (int(scale[bank, layer, r]) << 64) | (layer_shift[bank][layer] << 80)
                            | (layer_act[bank][layer] << 86))
                    handle.write(f"{word:022x}\n")
    with open(os.path.join(args.out, "tab.hex"), "w") as handle:
        for table in tables:
            word = 0
            for idx, entry in enumerate(table):
                word |= entry << (16 * idx)
            handle.write(f"{word:0256x}\n")
    with open(os.path.join(args.out, "jobs.hex"), "w") as handle:
        for gap, n, f in jobs:
            handle.write(f"{gap:04x}{pack_job(n=n, **f):016x}\n")
    with open(os.path.join(args.out, "acc.hex"), "w") as handle:
        for row_acc in acc_lines:
            word = 0
            for c in range(cols):
                word |= to_u32(int(row_acc[c, 0])) << (32 * c)
                word |= to_u32(int(row_acc[c, 1])) << (32 * (cols + c))
            handle.write(f"{word:0{16 * cols}x}\n")
    with open(os.path.join(args.out, "hid.hex"), "w") as handle:
        for slot in range(2):
            for buf in range(2):
                for r in range(ROWS):
                    out = hid.get((slot, buf, r))
                    word = 0
                    if out is not None:
                        word = 1 << (16 * cols)
                        for c in range(cols):
                            word |= ((int(out[c, 0]) & 0xFF) | ((int(out[c, 1]) & 0xFF) << 8)) << (16 * c)
                    handle.write(f"{word:0{4 * cols + 1}x}\n")
    with open(os.path.join(args.out, "eq.hex"), "w") as handle:
        for cnt, wlast, data, bend, slot in beats:
            word = cnt | (int(wlast) << 8) | (int(bend) << 9) | (slot << 10)
            for l in range(cnt):
                word |= (int(data[l, 0]) & 0xFF) << (16 + 8 * l)
                word |= (int(data[l, 1]) & 0xFF) << (16 + 8 * lanes + 8 * l)
            handle.write(f"{word:0{4 * lanes + 4}x}\n")
    with open(os.path.join(args.out, "tag.hex"), "w") as handle:
        for _ in range(symbols):
            handle.write(f"{int(rng.integers(0, 1 << 10)):03x}\n")
    with open(os.path.join(args.out, "counts.txt"), "w") as handle:
        handle.write(f"{len(jobs)} {len(acc_lines)} {len(beats)} {symbols}\n")


if __name__ == "__main__":
    main()
