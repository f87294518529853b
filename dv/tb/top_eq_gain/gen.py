#!/usr/bin/env python3
"""Stimulus and the two scripts of the top-level equalizer gain test"""

import argparse
import os
import pickle
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "cap_common"))

import caplib  # noqa: E402
from caplib import capture, network, waveform  # noqa: E402
from pkd_model import amp, train  # noqa: E402

CASES = os.path.join(HERE, "..", "..", "tests", "cases", "equalizer")
IMAGE = (0x0001_0000, 0x0002_0000)
RING = (0x0008_0000, 64 * 256)
# Frames before the measured ones, for timing and frame lock and the loops to settle
LOCK_FRAMES = 5
MEASURED_FRAMES = 3
POLL_CLOCKS = 200
# Folder of the input-capture run, which the check runs on the same model
INPUT_RUN = "inputs"


def load(name):
    beats = network.read_memfile(os.path.join(CASES, name + ".hex"))
    return network.parse_image([beats.get(b, 0) for b in range(network.IMAGE_BEATS)])


def layout_frames():
    """Sent frames of the two measured runs, neural first, then the same payload on linear."""
    neural = list(range(LOCK_FRAMES, LOCK_FRAMES + MEASURED_FRAMES))
    linear = [n + MEASURED_FRAMES + 1 for n in neural]
    return neural, linear


def model_evm(wave, fmt, nets, frames):
    """EVM of both banks on the data symbols of the given frames through the chain model."""
    t2 = amp.receive_int8(wave, fmt)
    per_frame = fmt.frame_len // 16
    windows = amp.frame_windows(t2, len(wave["modes"]) * per_frame)
    sent = 64.0 * wave["symbols"][:len(windows) * 16].reshape(-1, 16)
    data = wave["types"][:len(windows) * 16].reshape(-1, 16) == waveform.TYPE_DATA
    pick = np.concatenate([np.arange(f * per_frame, (f + 1) * per_frame) for f in frames])
    level = float(np.sqrt(np.mean(np.abs(windows[pick]) ** 2)))
    out = {}
    for bank, net in nets.items():
        symbols = network.forward(net, windows[pick])
        out[bank] = amp.evm_db(symbols[data[pick]], sent[pick][data[pick]])
    return out, level


def run_script(setup, mode, swap_clock, prefix):
    """Script of one run: configure, load both banks, no fallback, capture in the given mode."""
    count = 16 if mode == capture.MODE_OUTPUT else 48
    s = caplib.Script()
    s.add("memory", prefix + "mem.hex")
    s.add("expected", prefix + "expected.txt")
    caplib.configure_chain(s, setup)
    s.say("SEQ group: quantization, capture mode %d" % mode)
    s.seq("QSHIFT", setup.qshift)
    s.spad("CAP_BASE", RING[0])
    s.spad("CAP_SIZE", RING[1])
    s.spad("CAP_MODE", mode)
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.say("bank loads: neural into bank 0, linear into bank 1")
    s.add("load", "%x" % IMAGE[0], 0, caplib.LOAD_OK)
    s.add("load", "%x" % IMAGE[1], 1, caplib.LOAD_OK)
    s.expect(caplib.A_STATUS, 0x18, 0x38, "both_banks_valid")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)

    # Run on the neural bank, swap in the guard frame, then run the payload again on the linear bank
    s.say("live run, neural bank")
    s.add("capture", "%x" % RING[0], "%x" % RING[1], "%x" % capture.record_length(count))
    s.add("poll", POLL_CLOCKS)
    s.add("play", prefix + "adc.hex")
    s.at(swap_clock, "swap_to_linear")
    s.write(caplib.A_SEQ_CTL, 0x1)
    s.read(caplib.A_SEQ_STATUS, "seq_status_swap")
    s.say("live run, linear bank")
    s.add("drain", 20000)
    s.add("serve")
    s.read(caplib.A_CAP_SEQ, "cap_seq_end")
    s.counters("end")
    return s


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    lanes = args.lanes
    fmt = waveform.FrameFormat()
    channel = train.channel()
    setup = caplib.Setup(lanes, amp.CHAIN_SPS, fmt, beta=amp.CHAIN_BETA, qshift=amp.CHAIN_QSHIFT,
                         fe_fields={"AGC_TARGET": amp.CHAIN_AGC_TARGET})

    # Put the trained network in bank 0 and the linear fallback in bank 1
    nets = {0: load("neural"), 1: load("linear")}
    caplib.write_memory(args.out, [(IMAGE[0], nets[0]), (IMAGE[1], nets[1])])
    print("gen: neural bank layers %s, linear bank layers %s"
          % ([(l.k, l.n) for l in nets[0].layers], [(l.k, l.n) for l in nets[1].layers]),
          flush=True)

    # Send 32APSK frames through the transponder, the measured payload twice
    rng = np.random.default_rng(args.seed)
    head = amp.frames_32apsk(fmt, LOCK_FRAMES, rng)
    payload = amp.frames_32apsk(fmt, MEASURED_FRAMES, rng)
    guard = amp.frames_32apsk(fmt, 1, rng)
    tail = amp.frames_32apsk(fmt, 1, rng)
    frames = amp.join_frames(head, payload, guard, payload, tail)
    wave = amp.adc_wave(frames, channel, rng)
    neural_frames, linear_frames = layout_frames()
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    print("gen: %d frames of %d symbols at %d samples per symbol (%.0f Mbaud), input back-off "
          "%.1f dB, Es/N0 %.0f dB, %d ADC clocks"
          % (len(wave["modes"]), fmt.frame_len, amp.CHAIN_SPS, 320.0 * lanes / amp.CHAIN_SPS,
             channel.input_backoff_db, channel.esn0_db, clocks), flush=True)

    # Measure the same frames in the chain model
    evm, level = model_evm(wave, fmt, nets, neural_frames)
    print("gen: chain model on the measured frames: INT8 input rms %.1f, EVM neural %.2f dB, "
          "linear %.2f dB" % (level, evm[0], evm[1]), flush=True)

    # Write the expected frames for the FEC model
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        layout = fmt.layout()
        count = int(np.count_nonzero(layout == waveform.TYPE_DATA))
        for frame, mode in enumerate(wave["modes"]):
            labels = wave["labels"][frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
            handle.write("frame %d %d %d\n" % (mode, count, waveform.MOD_BITS[waveform.MOD_32APSK]))
            for label in labels[layout == waveform.TYPE_DATA]:
                handle.write("%x\n" % label)

    # Write the two scripts, identical but for the capture mode
    frame_clocks = fmt.frame_len * amp.CHAIN_SPS / lanes
    lead_clocks = wave["lead_symbols"] * amp.CHAIN_SPS / lanes
    swap_clock = int(lead_clocks + (neural_frames[-1] + 1.5) * frame_clocks)
    s = run_script(setup, capture.MODE_OUTPUT, swap_clock, "")
    s.save(os.path.join(args.out, "script.txt"))
    os.makedirs(os.path.join(args.out, INPUT_RUN), exist_ok=True)
    run_script(setup, capture.MODE_INPUT, swap_clock, "../").save(
        os.path.join(args.out, INPUT_RUN, "script.txt"))

    expected = {"lanes": lanes, "frame_len": fmt.frame_len, "symbols": wave["symbols"],
                "types": wave["types"], "frames": len(wave["modes"]), "neural": neural_frames,
                "linear": linear_frames, "model": evm, "level": level,
                "backoff": channel.input_backoff_db, "nets": nets, "input_run": INPUT_RUN}
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: two scripts of %d lines, generated in %.1f s"
          % (len(s.lines), time.time() - started))
    return 0


if __name__ == "__main__":
    sys.exit(main())
