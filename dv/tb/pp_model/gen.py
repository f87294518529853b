#!/usr/bin/env python3
"""Post-processing drains, bank parameters and expected symbols from the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from pkd_model import mxe  # noqa: E402
from pkd_model import pp  # noqa: E402

ROWS = 32


class Scenario:
    """Jobs in drain order and the model state they leave."""

    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.cols = 4 * lanes
        self.rng = rng
        self.bias = rng.integers(-(1 << 31), 1 << 31, (2, 4, ROWS, 2))
        self.bias[:, :, :8] = rng.integers(-300, 300, (2, 4, 8, 2))
        self.scale = rng.integers(0, 1 << 16, (2, 4, ROWS))
        self.scale[:, :, :16] = rng.integers(0, 8, (2, 4, 16))
        self.scale[:, :, 16:] |= 1
        self.shift = rng.integers(0, 32, (2, 4))
        self.act = rng.integers(0, 4, (2, 4))
        ramp = [((4 * e - 128) & 0xFF) | ((4 & 0xFF) << 8) for e in range(64)]
        self.table = np.array([ramp, rng.integers(0, 1 << 16, 64)])
        self.jobs = []
        self.hidden = {}
        self.obuf = [np.zeros((self.cols, ROWS), dtype=complex) for _ in range(2)]
        self.symbols = []
        self.beats = []

    def ties(self, bank, layer, n, part):
        """Accumulators that put p exactly half way, on odd-scale rows."""
        shift = int(self.shift[bank, layer])
        out = self.rng.integers(-(1 << 21), 1 << 21, (n, self.cols))
        if shift == 0:
            return out
        modulus = 1 << shift
        for r in range(n):
            scale = int(self.scale[bank, layer, r])
            if scale % 2 == 0:
                continue
            inverse = pow(scale, -1, modulus)
            bias = int(self.bias[bank, layer, r, part])
            for c in range(self.cols):
                target = (modulus // 2) * inverse % modulus
                s = target + modulus * int(self.rng.integers(-4, 4))
                acc = s - bias
                if -(1 << 31) <= acc < (1 << 31):
                    out[r, c] = acc
        return out

    def accs(self, bank, layer, n, style):
        rng = self.rng
        shape = (n, self.cols)
        if style == "tie":
            return [self.ties(bank, layer, n, part) for part in range(2)]
        if style == "wide":
            return [rng.integers(-(1 << 31), 1 << 31, shape) for _ in range(2)]
        return [rng.integers(-(1 << 21), 1 << 21, shape) for _ in range(2)]

    def job(self, slot, layer, bank, n, last, close, wcnt, wmask, dst_buf, style, gap,
            readback=False, reset=False):
        word = mxe.pack_job(SLOT=slot, LAYER=layer, BANK=bank, K=1, N=n, DST_BUF=dst_buf,
                            LAST=last, CLOSE=close, WCNT=wcnt, WMASK=wmask)
        acc_i, acc_q = self.accs(bank, layer, n, style)
        if reset:
            self.beats.append(None)
        rows = []
        for r in range(n):
            rows.append(pp.row(acc_i[r], acc_q[r], self.bias[bank, layer, r, 0],
                               self.bias[bank, layer, r, 1], self.scale[bank, layer, r],
                               int(self.shift[bank, layer]), int(self.act[bank, layer]),
                               self.table[bank]))
        if last:
            for r in range(n):
                for c in range(self.cols):
                    if (wmask >> c) & 1 and c < wcnt:
                        self.obuf[slot][c, r] = rows[r][c]
        else:
            self.hidden[(slot, dst_buf)] = rows
        self.jobs.append({"word": word, "acc_i": acc_i, "acc_q": acc_q, "gap": gap,
                          "readback": readback and not last, "reset": reset,
                          "rows": rows, "n": n})
        if close:
            for c in range(wcnt):
                for first in range(0, n, self.lanes):
                    count = min(self.lanes, n - first)
                    self.beats.append((count, [self.obuf[slot][c, first + i] for i in range(count)],
                                       first + count == n))

    def batch(self, slot, bank, n, wcnt, mixed, style):
        full = (1 << self.cols) - 1
        gap = int(self.rng.integers(0, 3))
        if mixed:
            mask = int(self.rng.integers(0, 1 << self.cols))
            self.job(slot, 3, bank, n, 1, 0, wcnt, mask, 0, style, gap)
            self.job(slot, 3, bank ^ 1, n, 1, 1, wcnt, full & ~mask, 0, style, 0)
        else:
            self.job(slot, int(self.rng.integers(0, 4)), bank, n, 1, 1, wcnt, full, 0, style, gap)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 31 * args.lanes)
    sc = Scenario(args.lanes, rng)
    cols = sc.cols

    # Every activation on both banks, layer 0 to 3
    sc.act[0] = [0, 1, 2, 2]
    sc.act[1] = [1, 2, 3, 0]
    sc.shift[0, 0] = 0
    sc.shift[1, 3] = 31

    print("phase 1: hidden rows of every bank and layer, read back")
    for bank in range(2):
        for layer in range(4):
            for style in ("normal", "tie", "wide"):
                sc.job(int(rng.integers(0, 2)), layer, bank, int(rng.integers(1, ROWS + 1)), 0, 0,
                       cols, 0, int(rng.integers(0, 2)), style, int(rng.integers(0, 4)),
                       readback=True)

    print("phase 2: full, partial and mixed batches")
    for index in range(24):
        slot = index % 2
        n = int(rng.choice([1, 2, 3, 5, 16, 31, 32, int(rng.integers(1, ROWS + 1))]))
        wcnt = int(rng.integers(1, cols + 1)) if index % 3 else cols
        sc.batch(slot, int(rng.integers(0, 2)), n, wcnt, index % 4 == 3,
                 ["normal", "tie", "wide"][index % 3])
        if index % 5 == 2:
            sc.job(slot, 1, int(rng.integers(0, 2)), int(rng.integers(1, ROWS + 1)), 0, 0, cols, 0,
                   int(rng.integers(0, 2)), "normal", 0, readback=index % 2 == 0)

    print("phase 3: reset under traffic, then more batches")
    sc.job(0, 0, 0, 8, 0, 0, cols, 0, 0, "normal", 0, reset=True)
    for index in range(8):
        sc.batch(index % 2, int(rng.integers(0, 2)), int(rng.integers(1, ROWS + 1)),
                 int(rng.integers(1, cols + 1)), index % 3 == 1, "normal")
    os.makedirs(args.out, exist_ok=True)
    mask32 = (1 << 32) - 1
    with open(os.path.join(args.out, "params.hex"), "w") as handle:
        for bank in range(2):
            for layer in range(4):
                for r in range(ROWS):
                    word = (int(sc.bias[bank, layer, r, 0]) & mask32)
                    word |= (int(sc.bias[bank, layer, r, 1]) & mask32) << 32
                    word |= int(sc.scale[bank, layer, r]) << 64
                    word |= int(sc.shift[bank, layer]) << 80
                    word |= int(sc.act[bank, layer]) << 88
                    handle.write("%024x\n" % word)
    with open(os.path.join(args.out, "table.hex"), "w") as handle:
        for bank in range(2):
            word = 0
            for e in range(64):
                word |= int(sc.table[bank][e]) << (16 * e)
            handle.write("%0256x\n" % word)
    rows = 0
    with open(os.path.join(args.out, "jobs.hex"), "w") as handle, \
            open(os.path.join(args.out, "acc.hex"), "w") as acc_file, \
            open(os.path.join(args.out, "rows.hex"), "w") as row_file:
        for job in sc.jobs:
            handle.write("%020x\n" % (job["word"] | (job["gap"] << 56) | (int(job["reset"]) << 64)
                                      | (int(job["readback"]) << 65)))
            for r in range(job["n"]):
                word = 0
                for c in range(cols):
                    word |= (int(job["acc_i"][r, c]) & mask32) << (32 * c)
                    word |= (int(job["acc_q"][r, c]) & mask32) << (512 + 32 * c)
                acc_file.write("%0256x\n" % word)
                row_file.write("%064x\n" % mxe.pack_complex(job["rows"][r]))
                rows += 1
    with open(os.path.join(args.out, "beats.hex"), "w") as handle:
        for beat in sc.beats:
            if beat is None:
                handle.write("%020x\n" % (1 << 79))
                continue
            count, values, wlast = beat
            word = count | (int(wlast) << 4)
            for lane, value in enumerate(values):
                word |= ((int(value.real) & 0xFF) | ((int(value.imag) & 0xFF) << 8)) << (8 + 16 * lane)
            handle.write("%020x\n" % word)
    with open(os.path.join(args.out, "sizes.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (len(sc.jobs), rows, len(sc.beats)))
    symbols = sum(b[0] for b in sc.beats if b)
    print("wrote %d jobs, %d rows, %d output beats (%d symbols)" % (len(sc.jobs), rows, len(sc.beats),
                                                                     symbols))
    return 0


if __name__ == "__main__":
    sys.exit(main())
