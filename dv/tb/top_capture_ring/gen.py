#!/usr/bin/env python3
"""Script, streams and networks of the top-level test of capture rings too small for two records."""

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture, chain, network, waveform  # noqa: E402

IMAGE = 0x0001_0000
RING_BASE = 0x000A_0000
AFTER_BASE = 0x000B_0000
AFTER_RECORDS = 8
SRC_BASE = 0x000C_0000
COUNT = 6
# Clocks a run of six windows may take, many times the run on a ring that holds every record
RUN_BUDGET = 50000

# Case: window geometry (K1, STEP), ring bytes, live input
CASES = {
    "step16_ring64": dict(k1=48, step=16, size=64, live=False),
    "step32_ring192": dict(k1=64, step=32, size=192, live=False),
    "live_ring192": dict(k1=64, step=32, size=192, live=True),
}
LIVE_FRAMES = 12
LIVE_LEAD = 0


def network_for(rng, k1, step):
    if step == 16:
        return caplib.random_network(rng, [k1, 32, 32, step], [1, 2, 0])
    return caplib.random_network(rng, [k1, 32, step], [2, 0])


def source_case(args, case):
    rng = np.random.default_rng(args.seed * 37 + args.lanes)
    k1, step = case["k1"], case["step"]
    net = network_for(rng, k1, step)
    samples = srclib.stream(rng, COUNT, k1, step)
    length = capture.record_length(step)
    small = srclib.Run("small", COUNT, k1, step, (RING_BASE, case["size"]), SRC_BASE, 0, samples)
    after = srclib.Run("after", COUNT, k1, step, (AFTER_BASE, AFTER_RECORDS * length), SRC_BASE,
                       0, samples)
    caplib.write_memory(args.out, [(IMAGE, net)], [(SRC_BASE, capture.stream_beats(samples))])
    print("gen: K1 %d, STEP %d, records of %d bytes in a ring of %d bytes, %d windows"
          % (k1, step, length, case["size"], COUNT), flush=True)

    # Geometry with capture off, and the one bank
    s = caplib.Script()
    s.add("memory", "mem.hex")
    s.say("geometry K1 %d STEP %d with capture off, bank 0 loaded" % (k1, step))
    s.seq("K1", k1)
    s.seq("STEP", step)
    s.spad("CAP_MODE", capture.MODE_OFF)
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.add("load", "%x" % IMAGE, 0, caplib.LOAD_OK)

    # The small ring, then a run that the ring cannot hold
    s.say("ring of %d bytes for records of %d bytes, %d windows from memory"
          % (case["size"], length, COUNT))
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    srclib.configure(s, small)
    s.read(caplib.A_CST, "ring_commit_cst")
    s.read(caplib.A_IRQ_STATUS, "ring_commit_irq")
    # Clear a refusal code, which an accepted commit leaves in place
    s.write(caplib.A_CST, 0xF << srclib.ERR_SEQ_LSB)
    s.add("poll", 32)
    srclib.start(s, small, RUN_BUDGET)
    srclib.settle(s, small)
    s.add("require", "%04x" % caplib.A_SPAD_STATUS, "%08x" % (1 << srclib.BIT_SRC_BUSY), "0",
          "small_ended")

    # A SEQ commit to a ring of several records, and the same windows again
    s.say("SEQ commit to a ring of %d records and a second run" % AFTER_RECORDS)
    srclib.configure(s, after, commit=False)
    srclib.soft_commit(s, "after_commit")
    s.read(caplib.A_CAP_PTR, "after_commit_ptr")
    s.read(caplib.A_CAP_SEQ, "after_commit_seq")
    s.read(caplib.A_SPAD_STATUS, "after_commit_status")
    s.add("require", "%04x" % caplib.A_COMMIT, "4", "0", "after_commit_applied")
    srclib.start(s, after, RUN_BUDGET)
    srclib.settle(s, after)
    expected = {"case": args.case, "live": False, "runs": [small, after], "nets": {0: net},
                "budget": RUN_BUDGET}
    srclib.save(args.out, s, expected)


def fit_wide(setup, k1, step, seed, frames=6):
    """One-layer network of K1 inputs and STEP outputs fitted on a training waveform."""
    fmt = setup.fmt
    cfg = chain.ChainConfig(lanes=setup.lanes, sps=setup.sps, beta=setup.beta, fmt=fmt,
                            qshift=setup.qshift, k1=k1, lead=LIVE_LEAD, step=step)
    channel = waveform.Channel(esn0_db=22.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, [n % 4 for n in range(frames)], setup.sps, setup.beta, seed,
                             channel=channel, symbol_ppm=40.0, timing_offset=0.2)
    wave["period"] = setup.sps / (1.0 + 40e-6)
    wave["timing_offset"] = 0.2
    model = chain.run(wave, cfg)
    keep = model["complete"].copy()
    keep[:fmt.frame_len // step] = False
    inputs = model["windows"][keep]
    targets = chain.training_targets(wave, cfg)[keep]
    power = float(np.mean(np.abs(inputs) ** 2))
    return network.linear_network(inputs, targets, ridge=1e-2), power


def live_case(args, case):
    started = time.time()
    lanes = args.lanes
    k1, step = case["k1"], case["step"]
    fmt = waveform.FrameFormat(**caplib.LIVE_FORMAT)
    setup = caplib.Setup(lanes, caplib.LIVE_SPS, fmt)
    length = capture.record_length(step)
    ring = (RING_BASE, case["size"])
    after_ring = (AFTER_BASE, AFTER_RECORDS * length)

    print("gen: fitting a network of %d inputs and %d outputs" % (k1, step), flush=True)
    net, power = fit_wide(setup, k1, step, args.seed + 100)
    caplib.write_memory(args.out, [(IMAGE, net)])
    modes = [n % 4 for n in range(LIVE_FRAMES)]
    channel = waveform.Channel(esn0_db=28.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, modes, caplib.LIVE_SPS, 0.25, args.seed, channel=channel,
                             symbol_ppm=40.0, timing_offset=0.3)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    pwr_lo, pwr_hi = max(1, int(power / 16)), min(0xFFFF, int(power * 16))
    print("gen: %d frames, %d ADC clocks, records of %d bytes in a ring of %d bytes"
          % (LIVE_FRAMES, clocks, length, ring[1]), flush=True)

    # Chain, geometry with capture off, and the one bank
    s = caplib.Script()
    s.add("memory", "mem.hex")
    caplib.configure_chain(s, setup)
    s.say("SEQ group: K1 %d, LEAD %d, STEP %d, capture off" % (k1, LIVE_LEAD, step))
    s.seq("QSHIFT", setup.qshift)
    s.seq("PWR_LO", pwr_lo)
    s.seq("PWR_HI", pwr_hi)
    s.seq("K1", k1)
    s.seq("LEAD", LIVE_LEAD)
    s.seq("STEP", step)
    s.spad("CAP_MODE", capture.MODE_OFF)
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.add("load", "%x" % IMAGE, 0, caplib.LOAD_OK)

    # Output capture into the small ring while the frames play
    s.say("live run with output capture into a ring of %d bytes" % ring[1])
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.spad("CAP_BASE", ring[0])
    s.spad("CAP_SIZE", ring[1])
    s.spad("CAP_MODE", capture.MODE_OUTPUT)
    s.write(caplib.A_CAP_RD, 0)
    s.commit(caplib.SEQ)
    s.read(caplib.A_CST, "ring_commit_cst")
    s.read(caplib.A_IRQ_STATUS, "ring_commit_irq")
    # Clear a refusal code, which an accepted commit leaves in place
    s.write(caplib.A_CST, 0xF << srclib.ERR_SEQ_LSB)
    s.counters("live_before")
    s.add("capture", "%x" % ring[0], "%x" % ring[1], "%x" % length)
    s.add("poll", 200)
    s.add("backpressure", 100, 512)
    s.add("memtiming", 12, 85, 85)
    s.add("play", "adc.hex")
    s.add("drain", 20000)
    s.add("serve")
    s.read(caplib.A_SPAD_STATUS, "live_status")
    s.read(caplib.A_IRQ_STATUS, "live_irq")
    s.read(caplib.A_CAP_PTR, "live_ptr")
    s.read(caplib.A_CAP_SEQ, "live_seq")
    s.counters("live")
    s.add("wait_bit", "%04x" % caplib.A_SEQ_STATUS, 0, 1, 200000, "sequencer_idle")

    # A SEQ commit to a ring of several records after the run
    s.say("SEQ commit to a ring of %d records" % AFTER_RECORDS)
    s.spad("CAP_BASE", after_ring[0])
    s.spad("CAP_SIZE", after_ring[1])
    s.write(caplib.A_CAP_RD, 0)
    srclib.soft_commit(s, "after_commit")
    s.read(caplib.A_CAP_PTR, "after_commit_ptr")
    s.read(caplib.A_CAP_SEQ, "after_commit_seq")
    s.read(caplib.A_SPAD_STATUS, "after_commit_status")
    expected = {"case": args.case, "live": True, "lanes": lanes, "fmt": caplib.LIVE_FORMAT,
                "step": step, "ring": ring, "length": length,
                "sent": caplib.sent_labels(fmt, wave)}
    srclib.save(args.out, s, expected)
    print("gen: generated in %.1f s" % (time.time() - started), flush=True)


def main():
    args = srclib.arguments(__doc__)
    if args.case not in CASES:
        print("gen: unknown case %s" % args.case)
        return 1
    case = CASES[args.case]
    if case["live"]:
        live_case(args, case)
    else:
        source_case(args, case)
    return 0


if __name__ == "__main__":
    sys.exit(main())
