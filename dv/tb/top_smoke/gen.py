#!/usr/bin/env python3
"""ADC vectors for the top-level smoke test."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from pkd_model import waveform  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    # Build one short QPSK frame at 4 samples per symbol with one clip burst
    fmt = waveform.FrameFormat(frame_len=512, pilot_spacing=128)
    channel = waveform.Channel(esn0_db=20.0, clip_bursts=((1000, 24, 8.0),))
    print("generating %d-lane smoke vectors, seed %d" % (args.lanes, args.seed), flush=True)
    wave = waveform.generate(fmt, [0], sps=4.0, beta=0.25, seed=args.seed, channel=channel)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    print("wrote %d clocks of ADC samples" % clocks, flush=True)


if __name__ == "__main__":
    main()
