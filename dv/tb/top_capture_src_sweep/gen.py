#!/usr/bin/env python3
"""Script, streams and networks of memory-sourced runs at the corners of the SEQ geometry."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import bank, capture  # noqa: E402

FRAME_LEN_RESET = 2048
IMAGE_BASE = 0x0010_0000
STREAM_BASE = 0x0080_0000
RING_BASE = 0x00C0_0000
REGION = 0x0001_0000
LEVELS = (30, 3, 120)
RUN_BUDGET = 400000
# K1, LEAD, STEP and BATCH of each run, a BATCH of -1 standing for COLS
CORNERS = [(4, 0, 2, 1), (4, 60, 32, 0), (64, 0, 2, 1), (64, 60, 32, 0), (60, 4, 2, -1),
           (8, 0, 2, 1), (8, 8, 30, 2), (60, 56, 32, 1), (4, 4, 2, 0), (64, 32, 16, -1)]


def geometry(cols, corner):
    """K1, LEAD, STEP and BATCH of a corner in a build."""
    k1, lead, step, batch = corner
    return k1, lead, step, cols if batch < 0 else batch


def draw_network(rng, k1, step, kind):
    """Random network of K1 inputs and STEP outputs, one layer or up to four with hidden widths
    from 1 to 32."""
    if kind == 0:
        sizes = [k1, step]
    else:
        layers = int(rng.integers(2, 5))
        widths = [1, 2, 3, 31, 32] + list(range(1, 33))
        hidden = [int(rng.choice(widths)) for _ in range(layers - 1)]
        sizes = [k1] + hidden + [step]
    acts = [int(rng.integers(0, 3)) for _ in range(len(sizes) - 1)]
    return caplib.random_network(rng, sizes, acts)


def stream(rng, count, k1, step):
    """Sample stream of a run, segments at levels inside and outside the power range."""
    length = 2 * step * (count - 1) + k1
    seg = 2 * step
    out = np.zeros(length, dtype=complex)
    level = 30
    for start in range(0, length, seg):
        if rng.random() < 0.35:
            level = int(rng.choice(LEVELS, p=[0.5, 0.25, 0.25]))
        size = min(seg, length - start)
        mag = rng.integers(max(1, level // 2), level + 1, size=(size, 2))
        values = np.clip(mag * rng.choice([-1, 1], size=(size, 2)), -128, 127)
        out[start:start + size] = values[:, 0] + 1j * values[:, 1]
    return out


def frame_len_for(old_step, new_step, frame_len):
    """A FRAME_LEN that both the active and the new STEP divide, at least 256."""
    if frame_len % new_step == 0:
        return frame_len
    both = old_step * new_step // math.gcd(old_step, new_step)
    return both * -(-256 // both)


def main():
    args = srclib.arguments(__doc__)
    cols = 4 * args.lanes
    rng = np.random.default_rng(1000 + 10 * args.seed + args.lanes)
    s = caplib.Script()
    s.add("memory", "mem.hex")
    s.add("poll", 100)
    images = []
    streams = []
    runs = []
    step_active, frame_len = 16, FRAME_LEN_RESET
    primary_now = 0

    for index, corner in enumerate(CORNERS):
        k1, lead, step, batch = geometry(cols, corner)
        size = batch or cols
        count = int(rng.integers(12, 80))
        name = "run%02d" % index
        length = capture.record_length(step)
        ring_records = int(rng.choice([2, 3, int(rng.integers(2, 17))]))
        ring_size = length * ring_records + 64 * int(rng.integers(0, 2))
        ring_base = RING_BASE + REGION * index + 64 * int(rng.integers(0, 4096 // 64))
        src_base = STREAM_BASE + 4 * REGION * index + 64 * int(rng.integers(0, 64))
        samples = stream(rng, count, k1, step)
        streams.append((src_base, capture.stream_beats(samples)))
        kinds = [int(rng.integers(0, 2)), int(rng.integers(0, 2))]
        nets = [draw_network(rng, k1, step, kinds[0]), draw_network(rng, k1, step, kinds[1])]
        image = [IMAGE_BASE + REGION * 2 * index, IMAGE_BASE + REGION * (2 * index + 1)]
        images += [(image[0], nets[0]), (image[1], nets[1])]
        fb = bank.FallbackConfig(pwr_lo=64, pwr_hi=4096, hyst_enter=int(rng.integers(1, 4)),
                                 hyst_exit=int(rng.integers(1, 4)), fill_mark=0xFFFF,
                                 dist_lag=int(rng.integers(size + 1, 256)))
        primary = int(rng.integers(0, 2))
        fb_en = int(rng.random() < 0.8)
        layers = [[layer.k for layer in n.layers] + [n.layers[-1].n] for n in nets]
        s.say("%s: K1 %d LEAD %d STEP %d BATCH %d, %d windows, ring of %d records of %d bytes, "
              "networks %s and %s" % (name, k1, lead, step, batch, count, ring_records, length,
                                     layers[0], layers[1]))

        # Commit a frame length that the new STEP divides, while frame sync is unlocked
        wanted = frame_len_for(step_active, step, frame_len)
        if wanted != frame_len:
            lsb, width = caplib.frame_model.FIELDS["FRAME_LEN"]
            s.field(caplib.BASE_FSC + 4 * (lsb // 32), lsb % 32, width, wanted)
            s.commit(caplib.FRAME)
            s.read(caplib.A_CST, name + "_frame_cst")
            frame_len = wanted

        # Write the SEQ group of the run, whose LEAD a memory-sourced run does not use
        s.seq("K1", k1)
        s.seq("LEAD", lead)
        s.seq("STEP", step)
        s.seq("BATCH", batch)
        s.seq("QSHIFT", int(rng.integers(0, 16)))
        s.seq("ERASE_REACH", int(rng.integers(0, 256)))
        s.seq("DIST_LAG", fb.dist_lag)
        s.seq("PWR_LO", fb.pwr_lo)
        s.seq("PWR_HI", fb.pwr_hi)
        s.seq("HYST_ENTER", fb.hyst_enter)
        s.seq("HYST_EXIT", fb.hyst_exit)
        s.seq("FILL_MARK", fb.fill_mark)
        s.spad("CAP_BASE", ring_base)
        s.spad("CAP_SIZE", ring_size)
        s.spad("CAP_MODE", capture.MODE_OUTPUT)
        s.spad("SRC_BASE", src_base)
        s.spad("SRC_COUNT", count)
        s.write(caplib.A_CAP_RD, 0)
        s.commit(caplib.SEQ)
        s.read(caplib.A_CST, name + "_cst")
        s.write(caplib.A_CST, 0xFFF00)
        step_active = step

        # Load both banks with networks of the new geometry, the one that is not primary first
        other = 1 - primary_now
        s.add("memtiming", int(rng.integers(8, 90)), int(rng.integers(30, 100)),
              int(rng.integers(30, 100)))
        s.add("load", "%x" % image[other], other, caplib.LOAD_OK)
        s.write(caplib.A_SEQ_CTL, other | 2)
        s.add("load", "%x" % image[primary_now], primary_now, caplib.LOAD_OK)
        s.write(caplib.A_SEQ_CTL, primary | (fb_en << 1))
        primary_now = primary

        # Draw the memory timing and the LLR backpressure
        s.add("writetiming", int(rng.integers(10, 100)), int(rng.integers(10, 100)), 1,
              int(rng.integers(1, 120)), int(rng.integers(0, 2)))
        s.add("backpressure", int(rng.integers(0, 900)), int(rng.integers(1, 600)))
        s.add("capture", "%x" % ring_base, "%x" % ring_size, "%x" % length)
        passes = [(name, primary, fb_en)]

        # Run the same stream again after a bank switch, with no commit between
        if rng.random() < 0.5:
            passes.append((name + "b", 1 - primary, int(rng.random() < 0.8)))
        for pass_name, pass_primary, pass_fb in passes:
            if pass_name != name:
                s.write(caplib.A_SEQ_CTL, pass_primary | (pass_fb << 1))
                primary_now = pass_primary
            s.counters(pass_name + "_before")
            s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
            s.write(caplib.A_SRC_START, 1)
            s.read(srclib.A_SPAD_STATUS, pass_name + "_started")
            s.add("wait_bit_soft", "%04x" % srclib.A_SPAD_STATUS, srclib.BIT_SRC_BUSY, 0,
                  RUN_BUDGET, pass_name + "_end")
            s.add("serve")
            s.add("wait", 1000)
            s.add("serve")
            s.read(srclib.A_SPAD_STATUS, pass_name + "_status")
            s.read(caplib.A_IRQ_STATUS, pass_name + "_irq")
            s.read(caplib.A_CAP_SEQ, pass_name + "_seq")
            s.read(caplib.A_SEQ_STATUS, pass_name + "_seq_status")
            s.counters(pass_name)
            s.add("require", "%04x" % srclib.A_SPAD_STATUS, "%08x" % (1 << srclib.BIT_SRC_BUSY),
                  "0", pass_name + "_ended")
        runs.append(dict(name=name, k1=k1, lead=lead, step=step, batch=batch, size=size,
                         count=count, ring=(ring_base, ring_size), length=length,
                         samples=[complex(v) for v in samples], fb=fb,
                         nets={0: nets[0], 1: nets[1]}, passes=passes))
    caplib.write_memory(args.out, images, streams)
    print("gen: %d runs, %d passes" % (len(runs), sum(len(r["passes"]) for r in runs)),
          flush=True)
    srclib.save(args.out, s, {"runs": runs, "cols": cols, "lanes": args.lanes})
    return 0


if __name__ == "__main__":
    sys.exit(main())
