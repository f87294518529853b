#!/usr/bin/env python3
"""Acquisitions from reset with a timing skip on or next to a centre symbol of the unique-word
pair of the frame that completes the fine stage."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (ACCEPT_FRAC, ACCEPT_MARGIN, CONFIRM_N, ESN0, FRAME_LEN, FRAMES,  # noqa: E402
                    FREQ, HDR_REP, LEAD, PILOT_LEN, PILOT_SPACING, SEGMENTS, SKIP_FRAME, SPS,
                    UW_LEN)
from pkd_model import fsc as model  # noqa: E402


def word_accepted(fmt, stream, start):
    """Whether the correlator window of frame SKIP_FRAME's unique word passes the model's rule
    with a margin on the threshold."""
    on = [k for k in range(start, len(stream.i)) if not stream.mid[k]]
    last = [k for k in on if stream.frame[k] == SKIP_FRAME and stream.pos[k] == UW_LEN - 1][0]
    window = on[on.index(last) - UW_LEN + 1:on.index(last) + 1]
    cfg = model.Config(uw_pattern=fmt.uw_pattern, uw_len=UW_LEN,
                       accept_frac=int(ACCEPT_FRAC * ACCEPT_MARGIN))
    return model.uw_accepted(cfg, [stream.i[k] for k in window], [stream.q[k] for k in window])


def main():
    args = fsclib.parse_args()
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N, fine_en=1, fine_uw=0, fine_pilot=1,
                     accept_frac=ACCEPT_FRAC)
    stream = fsclib.Stream()
    rng = np.random.default_rng(args.seed + 7 * args.lanes)
    rate = 2.0 * args.lanes / SPS
    for number, (name, pos) in enumerate(SEGMENTS):
        if number:
            stream.mark_op(fsclib.OP_RESET)
        start = len(stream.i)
        skip = LEAD + SKIP_FRAME * FRAME_LEN + pos
        # Erase the lead, so that the unique word of frame 0 is the first candidate
        fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=ESN0, freq=FREQ,
                           phase0=rng.uniform(-np.pi, np.pi), lead=LEAD, erase=[(0, LEAD)],
                           slips=[(skip, "skip")], rate=rate)
        if not word_accepted(fmt, stream, start):
            fsclib.fail("%s: the unique word of frame %d is not accepted with margin"
                        % (name, SKIP_FRAME))
        print("segment %d (%s): skip over position %d of frame %d, %.0f dB, %+.4f turn per "
              "symbol, the model accepts the unique word of that frame with margin"
              % (number, name, pos, SKIP_FRAME, ESN0, FREQ), flush=True)
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
