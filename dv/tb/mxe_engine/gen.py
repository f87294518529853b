#!/usr/bin/env python3
"""Vectors for the matrix engine test: weight bank, activation rows, jobs and expected drains."""

import argparse
import os

import numpy as np

ROWS = 32
JOB_FIELDS = {  # name: (lsb, width), as in the job descriptor table of the design document
    "slot": (0, 1), "layer": (1, 2), "bank": (3, 1), "k": (4, 7), "n": (11, 6),
    "src_hid": (17, 1), "src_buf": (18, 1), "dst_buf": (19, 1), "last": (20, 1),
    "close": (21, 1), "wcnt": (22, 5), "wmask": (27, 16), "wbase": (43, 8),
}


def pack_job(**fields):
    word = 0
    for name, value in fields.items():
        lsb, width = JOB_FIELDS[name]
        assert 0 <= value < (1 << width), (name, value)
        word |= value << lsb
    return word


def pack_row(re, im):
    """Pack complex INT8 parts, element e at bits [16e +: 16], I low byte."""
    word = 0
    for e, (a, b) in enumerate(zip(re, im)):
        word |= ((int(a) & 0xFF) | ((int(b) & 0xFF) << 8)) << (16 * e)
    return word


def act_index(hid, slot, buf, row):
    return (hid << 8) | (slot << 7) | ((buf if hid else 0) << 6) | row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    cols = 4 * args.lanes
    rng = np.random.default_rng(args.seed)
    print(f"gen: ROWS={ROWS} COLS={cols} seed={args.seed}", flush=True)

    # Draw weights over the symmetric range, bank x word
    w_re = rng.integers(-127, 128, size=(2, 256, ROWS))
    w_im = rng.integers(-127, 128, size=(2, 256, ROWS))
    w_re[:, :, 0], w_im[:, :, 0] = 127, -127
    w_re[:, :, 1], w_im[:, :, 1] = -127, 127

    # Put sign patterns of full-scale weights in the top 64 words of bank 1
    for r in range(ROWS):
        w_re[1, 192:, r] = 127 if r % 2 == 0 else -127
        w_im[1, 192:, r] = 127 if (r // 2) % 2 == 0 else -127

    # Draw activations over full INT8, indexed by source, slot, buffer and row
    a_re = rng.integers(-128, 128, size=(512, cols))
    a_im = rng.integers(-128, 128, size=(512, cols))
    a_re[:, 0], a_im[:, 0] = -128, -128
    a_re[:, 1], a_im[:, 1] = 127, -128

    # Put full-scale activation patterns in tile slot 1
    for c in range(cols):
        base = act_index(0, 1, 0, 0)
        a_re[base:base + 64, c] = -128 if c % 2 == 0 else 127
        a_im[base:base + 64, c] = -128 if (c // 2) % 2 == 0 else 127

    # Build the job list
    jobs = []

    def add(k, n, gap=0, **fields):
        fields.setdefault("slot", int(rng.integers(2)))
        fields.setdefault("layer", int(rng.integers(4)))
        fields.setdefault("bank", int(rng.integers(2)))
        fields.setdefault("src_hid", int(rng.integers(2)) if k <= 32 else 0)
        fields.setdefault("src_buf", int(rng.integers(2)))
        fields.setdefault("dst_buf", int(rng.integers(2)))
        fields.setdefault("last", int(rng.integers(2)))
        fields.setdefault("close", fields["last"])
        fields.setdefault("wcnt", int(rng.integers(1, cols + 1)))
        fields.setdefault("wmask", int(rng.integers(1 << cols)))
        fields.setdefault("wbase", int(rng.integers(0, 257 - k)))
        jobs.append((gap, k, n, fields))

    # Largest dot products, one job per sign pattern source
    add(64, 32, gap=3, bank=1, layer=3, slot=1, src_hid=0, wcnt=cols, wbase=192)
    # Corners of K and N
    add(1, 1)
    add(1, 1)
    add(64, 1)
    add(1, 32)
    add(32, 32)
    add(64, 32)
    # Reference-network schedule, two batches alternating
    for k, n in ((48, 32), (48, 32), (32, 32), (32, 32), (32, 16), (32, 16)):
        add(k, n)
    # Random jobs, mostly back to back, some with idle gaps or a short K
    count = 40 if cols <= 4 else 12
    for _ in range(count):
        k = int(rng.integers(1, 65))
        n = int(rng.integers(1, 33))
        gap = int(rng.choice([0, 0, 0, 1, 5]))
        add(k, n, gap=gap, wcnt=int(rng.integers(1, cols + 1)))
    # A long idle gap then a partial batch
    add(16, 8, gap=40, wcnt=1)

    # Compute the expected dot products
    w = w_re + 1j * w_im
    a = a_re + 1j * a_im
    exp_lines = []
    job_lines = []
    largest = 0
    for gap, k, n, f in jobs:
        word = pack_job(k=k, n=n, **f)
        job_lines.append(f"{gap:04x}{word:016x}")
        hid, slot, buf = f["src_hid"], f["slot"], f["src_buf"]
        rows = np.array([act_index(hid, slot, buf, s) for s in range(k)])
        x = a[rows]  # k x cols
        wm = w[f["bank"], f["wbase"]:f["wbase"] + k, :]  # k x ROWS
        acc = np.einsum("kr,kc->rc", wm.astype(np.complex128), x.astype(np.complex128))
        acc_re = np.rint(acc.real).astype(np.int64)
        acc_im = np.rint(acc.imag).astype(np.int64)
        largest = max(largest, int(np.abs(acc_re).max()), int(np.abs(acc_im).max()))
        for r in range(n):
            bus_i = 0
            bus_q = 0
            for c in range(cols):
                bus_i |= (int(acc_re[r, c]) & 0xFFFFFFFF) << (32 * c)
                bus_q |= (int(acc_im[r, c]) & 0xFFFFFFFF) << (32 * c)
            exp_lines.append(f"{(bus_q << (32 * cols)) | bus_i:0{16 * cols}x}")
    assert largest < (1 << 21), largest
    print(f"gen: {len(jobs)} jobs, {len(exp_lines)} drained rows, largest |part| {largest}",
          flush=True)

    # Write the vector files
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "wt.hex"), "w") as handle:
        for bank in range(2):
            for address in range(256):
                word = pack_row(w_re[bank, address], w_im[bank, address])
                handle.write(f"{word:0{4 * ROWS}x}\n")
    with open(os.path.join(args.out, "act.hex"), "w") as handle:
        for index in range(512):
            handle.write(f"{pack_row(a_re[index], a_im[index]):0{4 * cols}x}\n")
    with open(os.path.join(args.out, "jobs.hex"), "w") as handle:
        handle.write("\n".join(job_lines) + "\n")
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        handle.write("\n".join(exp_lines) + "\n")
    with open(os.path.join(args.out, "counts.txt"), "w") as handle:
        handle.write(f"{len(jobs)} {len(exp_lines)}\n")


if __name__ == "__main__":
    main()
