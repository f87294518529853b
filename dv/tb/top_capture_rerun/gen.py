#!/usr/bin/env python3
"""Script, streams and networks of the top-level test of capture runs started on a used ring."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import live  # noqa: E402
import srclib  # noqa: E402
from caplib import capture  # noqa: E402
from plan import (A_FRAME_LEN, IMAGE_BASE, IMAGE_GAP, READERS, RING_AREA, RING_GAP,  # noqa: E402
                  SRC_AREA, SRC_GAP, TIMING, WATCH, Run, placements)

READER_CYCLE = ["fast", "slow", "quick", "late"]
TIMING_CYCLE = ["plain", "slow_aw", "back_to_back", "slow_b", "mixed", "aw_first", "aw_starved"]
# Offset from a 4 KB boundary at which the first record of 128 bytes crosses it
CROSS = 0xFC0


class Alloc:
    """Ring and stream addresses, a region of their own for each."""

    def __init__(self):
        self.rings = 0
        self.streams = 0

    def ring(self, size, page_offset=0):
        base = RING_AREA + self.rings * RING_GAP + page_offset
        self.rings += 1
        return (base, size)

    def src(self):
        base = SRC_AREA + self.streams * SRC_GAP + 0x40 * (self.streams % 4)
        self.streams += 1
        return base


def case_ring_sizes(rng):
    """Every ring size up to two records and one beyond, on both sides of the 64-byte record."""
    alloc = Alloc()
    runs = []
    n = 0
    for step, k1 in ((24, 44), (26, 12)):
        length = capture.record_length(step)
        for size in range(64, 2 * length + 128 + 1, 64):
            offset = CROSS if length == 128 and n % 2 else 0
            runs.append(Run("s%d_r%d" % (step, size), k1, step, int(rng.integers(3, 9)),
                            alloc.ring(size, offset), alloc.src(), READER_CYCLE[n % 4],
                            TIMING_CYCLE[n % len(TIMING_CYCLE)]))
            n += 1
    return runs


def case_full_start(rng):
    """Runs started without a commit on a ring that the run before left full or nearly full."""
    alloc = Alloc()
    runs = []
    for step, k1, records, extra in ((16, 48, 4, 0), (32, 64, 6, 64)):
        length = capture.record_length(step)
        size = records * length + extra
        capacity = 0
        ring = capture.Ring(size, length)
        while ring.offer(0)[1] is not None:
            capacity += 1
        for count in (capacity - 1, capacity):
            ring_at = alloc.ring(size, CROSS if length == 128 else 0)
            src = alloc.src()
            tag = "f%d_%d" % (step, count)
            runs.append(Run(tag + "_a", k1, step, count, ring_at, src, "held", "slow_b"))
            runs.append(Run(tag + "_b", k1, step, count, ring_at, src, "late", "mixed",
                            commit=False))

            # Hold the reader over the third run only when its records fit the ring
            start = (placements(size, length, 2 * count, 0)[-1] + length) % size
            model = capture.Ring(size, length)
            model.position = start
            room = 0
            while room < count and model.offer(start)[1] is not None:
                room += 1
            runs.append(Run(tag + "_c", k1, step, count, ring_at, src,
                            "held" if room >= count else "late", "slow_aw", commit=False))
            runs.append(Run(tag + "_d", k1, step, count, ring_at, src, "slow", "back_to_back",
                            commit=False))
    return runs


def case_split_errors(rng):
    """Write errors on records that cross 4 KB, in a ring of two records, and the runs after."""
    alloc = Alloc()
    count = 12
    length = 128
    mid = 4032 - length * 5
    last = 4032 - length * (count - 1)
    plans = [("cross_first_part", [(5, 0)], 2, mid, False),
             ("cross_second_part", [(5, 1)], 3, mid, False),
             ("cross_both", [(5, None)], 2, mid, False),
             ("cross_last_second", [(11, 1)], 3, last, False),
             ("cross_first", [(0, None)], 3, CROSS, False),
             ("cross_last_late", [(11, None)], 2, last, False),
             ("cross_mid_starved", [(5, 1)], 3, mid, False),
             ("ring2_cross_second", [(1, 1)], 3, 4032 - length, True)]
    timings = ["slow_b", "back_to_back", "slow_aw", "mixed", "plain", "slow_b", "aw_starved",
               "aw_first"]
    runs = []
    for index, (tag, targets, resp, offset, small) in enumerate(plans):
        # A ring of two records makes the run wait for the slow reader before the error
        ring = alloc.ring(2 * length if small else length * (count + 4), offset)
        src = alloc.src()
        errors = []
        first = placements(ring[1], length, count, 0)
        for record, part in targets:
            bursts = capture.record_bursts(ring[0] + first[record], length)
            for start, beats in (bursts if part is None else [bursts[part]]):
                errors.append((start, start + 16 * beats - 1, resp))
        timing = timings[index]
        runs.append(Run("e_" + tag, 64, 32, count, ring, src, "slow" if small else "quick",
                        timing, errors=errors))

        # Without a commit capture stays stopped, so every record of this run is dropped
        if index % 2 == 0:
            runs.append(Run("e_%s_stopped" % tag, 64, 32, count, ring, src, "quick", timing,
                            commit=False))
        runs.append(Run("e_%s_after" % tag, 64, 32, count, alloc.ring(length * 8), alloc.src(),
                        "fast", timing))
    return runs


CASES = {
    "ring_sizes": case_ring_sizes,
    "full_start": case_full_start,
    "split_errors": case_split_errors,
}


def network_for(rng, k1, step):
    shape = int(rng.integers(0, 3))
    if shape == 0:
        return caplib.random_network(rng, [k1, step], [0])
    if shape == 1:
        return caplib.random_network(rng, [k1, 32, step], [2, 0])
    return caplib.random_network(rng, [k1, 24, 32, step], [1, 2, 0])


def budget_of(run):
    poll, hold, _ = READERS[run.reader]
    return 30000 + hold + run.count * (poll + 400) * 3


def add_run(s, run):
    """Start one run, wait for its end and read its results."""
    aw, w, bmin, bmax, early = TIMING[run.timing]
    s.add("memtiming", 20, 60, w)
    s.add("writetiming", aw, w, bmin, bmax, early)
    for lo, hi, resp in run.errors:
        s.add("error", "%x" % lo, "%x" % hi, resp)
    poll, hold, held = READERS[run.reader]
    s.add("poll", poll)
    s.counters(run.name + "_before")
    s.read(caplib.A_CAP_PTR, run.name + "_ptr0")
    s.read(caplib.A_CAP_SEQ, run.name + "_seq0")
    if run.commit:
        s.add("capture", "%x" % run.ring[0], "%x" % run.ring[1], "%x" % run.length)
    s.add("capture_hold", 1 if (held or hold) else 0)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.write(caplib.A_SRC_START, 1)
    s.read(caplib.A_SPAD_STATUS, run.name + "_started")
    if hold:
        s.add("wait", hold)
        s.read(caplib.A_CAP_PTR, run.name + "_ptr_held")
        s.counters(run.name + "_held")
        s.add("capture_hold", 0)
    s.add("wait_bit_soft", "%04x" % caplib.A_SPAD_STATUS, srclib.BIT_SRC_BUSY, 0, budget_of(run),
          run.name + "_end")
    s.add("serve")
    s.add("wait", 1500)
    s.add("serve")
    s.read(caplib.A_SPAD_STATUS, run.name + "_status")
    s.read(caplib.A_IRQ_STATUS, run.name + "_irq")
    s.read(caplib.A_CAP_PTR, run.name + "_ptr")
    s.read(caplib.A_CAP_SEQ, run.name + "_seq")
    s.read(caplib.A_SEQ_STATUS, run.name + "_seq_status")
    s.counters(run.name)
    s.add("memstats", run.name)
    s.add("clear_errors")
    s.say("run %s end" % run.name)
    s.add("require", "%04x" % caplib.A_SPAD_STATUS, "%08x" % (1 << srclib.BIT_SRC_BUSY), "0",
          run.name + "_ended")


def main():
    args = srclib.arguments(__doc__)
    if args.case in live.PLAYS:
        return live.generate(args)
    if args.case not in CASES:
        print("gen: unknown case %s" % args.case)
        return 1
    rng = np.random.default_rng(1000 + 17 * args.seed + args.lanes)
    runs = CASES[args.case](rng)

    # Networks, one per geometry, and a stream per committed run
    nets = {}
    images = {}
    for run in runs:
        if run.geometry not in nets:
            nets[run.geometry] = network_for(rng, *run.geometry)
            images[run.geometry] = IMAGE_BASE + IMAGE_GAP * len(images)
    streams = []
    previous = None
    for run in runs:
        if run.commit:
            run.samples = [complex(v) for v in srclib.stream(rng, run.count, run.k1, run.step)]
            streams.append((run.src_base, capture.stream_beats(run.samples)))
        else:
            run.samples = previous.samples
        previous = run
    caplib.write_memory(args.out, [(images[g], nets[g]) for g in nets], streams)

    s = caplib.Script()
    s.add("memory", "mem.hex")
    # Every poll also reads the scratchpad status and the capture counters, in this order
    for address in WATCH:
        s.add("watch", "%04x" % address)
    s.write(caplib.A_SEQ_CTL, 0x0)
    # Hold tready low on part of the clocks, which no beat of these runs may see
    s.add("backpressure", 200, 64)
    primary = 0
    loaded = None
    active_step = 16
    for run in runs:
        print("gen: " + run.describe(), flush=True)
        s.say("run %s begin" % run.name)
        s.add("capture_hold", 1)
        if run.commit:
            # Change the frame length first to one that both steps divide, because each
            # group's commit checks the other group's active value
            if run.step != active_step:
                frame_len = math.lcm(active_step, run.step)
                frame_len *= -(-256 // frame_len)
                s.field(A_FRAME_LEN, 0, 16, frame_len)
                s.commit(caplib.FRAME)
                s.expect(caplib.A_CST, 0, 0x000FFF00, "frame_commit_%s" % run.name)
                active_step = run.step
            srclib.configure(s, run, commit=False)
            s.commit(caplib.SEQ)
            s.expect(caplib.A_CST, 0, 0x000FFF00, "commit_%s" % run.name)

        # Load the network into the other bank, make it primary and load the first bank too
        if run.geometry != loaded:
            if loaded is None:
                s.add("load", "%x" % images[run.geometry], 0, caplib.LOAD_OK)
                s.add("load", "%x" % images[run.geometry], 1, caplib.LOAD_OK)
            else:
                s.add("load", "%x" % images[run.geometry], 1 - primary, caplib.LOAD_OK)
                primary = 1 - primary
                s.write(caplib.A_SEQ_CTL, primary)
                s.add("load", "%x" % images[run.geometry], 1 - primary, caplib.LOAD_OK)
            loaded = run.geometry
        run.bank = primary
        add_run(s, run)
    s.add("capture_hold", 0)
    s.add("serve")
    s.say("all runs done")
    srclib.save(args.out, s, {"case": args.case, "runs": runs, "nets": nets})
    return 0


if __name__ == "__main__":
    sys.exit(main())
