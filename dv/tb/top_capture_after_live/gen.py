#!/usr/bin/env python3
"""Script, vectors and networks of a memory-sourced run started right after a live episode."""

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture, waveform  # noqa: E402

IMAGE = 0x0001_0000
RING_BASE = 0x000A_0000
RING_RECORDS = 64
SRC_BASE = 0x000C_0000
COUNT = 24
# Frames played and frames at their end with tready held low, by lanes. The hold and the 95% of
# clocks with tready low after it keep the demapper's segment buffer full, so the last live beats
# still wait when the sequencer reads idle.
LIVE_FRAMES = {1: 14, 4: 20}
HOLD_FRAMES = {1: 3, 4: 8}
HOLD_AFTER = 8000
SLOW_PERMILLE = 950
RUN_BUDGET = 400000


def main():
    args = srclib.arguments(__doc__)
    started = time.time()
    lanes = args.lanes
    fmt = waveform.FrameFormat(**caplib.LIVE_FORMAT)
    setup = caplib.Setup(lanes, caplib.LIVE_SPS, fmt)
    k1, step = 48, 16
    length = capture.record_length(step)
    ring = (RING_BASE, RING_RECORDS * length)

    # One fitted network in bank 0, the live frames and the stream of the run
    print("gen: fitting a network of %d inputs and %d outputs" % (k1, step), flush=True)
    net, train = caplib.fit_linear(setup, args.seed + 100)
    power = caplib.window_power(setup, train)
    pwr_lo, pwr_hi = max(1, int(power / 16)), min(0xFFFF, int(power * 16))
    rng = np.random.default_rng(args.seed * 41 + lanes)
    samples = srclib.stream(rng, COUNT, k1, step)
    run = srclib.Run("run", COUNT, k1, step, ring, SRC_BASE, 0, samples)
    caplib.write_memory(args.out, [(IMAGE, net)], [(SRC_BASE, capture.stream_beats(samples))])
    frames, held = LIVE_FRAMES[lanes], HOLD_FRAMES[lanes]
    modes = [n % 4 for n in range(frames)]
    channel = waveform.Channel(esn0_db=28.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, modes, caplib.LIVE_SPS, 0.25, args.seed, channel=channel,
                             symbol_ppm=40.0, timing_offset=0.3)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    print("gen: %d live frames, %d ADC clocks, then %d windows from memory into a ring of %d "
          "records" % (frames, clocks, COUNT, RING_RECORDS), flush=True)

    # Chain, SEQ group with output capture on, and the one bank with fallback off
    s = caplib.Script()
    s.add("memory", "mem.hex")
    caplib.configure_chain(s, setup)
    s.say("SEQ group: K1 %d, STEP %d, output capture, %d windows from memory" % (k1, step, COUNT))
    s.seq("QSHIFT", setup.qshift)
    s.seq("PWR_LO", pwr_lo)
    s.seq("PWR_HI", pwr_hi)
    srclib.configure(s, run)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.add("load", "%x" % IMAGE, 0, caplib.LOAD_OK)

    # Live frames, the output held over the last of them and slow after that
    s.say("live frames with output capture, tready held over the last %d" % held)
    s.add("capture", "%x" % ring[0], "%x" % ring[1], "%x" % length)
    s.add("poll", 200)
    s.add("backpressure", 100, 512)
    s.add("play", "adc.hex")
    frame_clocks = fmt.frame_len * caplib.LIVE_SPS / lanes
    s.at(int(clocks - held * frame_clocks), "output_held")
    s.add("hold", int(held * frame_clocks) + HOLD_AFTER)
    s.add("backpressure", SLOW_PERMILLE, 64)

    # Start the run as soon as the sequencer reads idle
    s.say("SRC_START once the sequencer reads idle")
    s.counters("run_before")
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.add("wait_bit_fast", "%04x" % caplib.A_SEQ_STATUS, 0, 1, RUN_BUDGET, "sequencer_idle")
    s.read(caplib.A_CAP_SEQ, "run_first_seq")
    s.write(caplib.A_SRC_START, 1)
    s.read(srclib.A_SPAD_STATUS, "run_started")
    s.add("backpressure", 100, 512)
    s.add("wait_bit_soft", "%04x" % srclib.A_SPAD_STATUS, srclib.BIT_SRC_BUSY, 0, RUN_BUDGET,
          "run_end")
    srclib.settle(s, run, 20000)
    expected = {"lanes": lanes, "fmt": caplib.LIVE_FORMAT, "runs": [run], "nets": {0: net},
                "sent": caplib.sent_labels(fmt, wave), "frames": frames}
    srclib.save(args.out, s, expected)
    print("gen: generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
