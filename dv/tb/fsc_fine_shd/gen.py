#!/usr/bin/env python3
"""Three runs of one stimulus in which a false candidate hands over to its backup after the
backup's next frame has begun, with the answer of the backup's own measurement of that frame."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CONFIRM_N, COPY_AT, COPY_PILOTS, ERASE_LEN, ESN0, FINE_UW, FRAME_LEN,  # noqa: E402
                    FRAMES, FREQ, HDR_REP, LATE, LEAD, MODE, PILOT_LEN, PILOT_SPACING, RELOAD,
                    SEGMENTS, SHD_ERROR, SHD_FRAME, UW_LEN)


def answer(fmt, stream, phase0, error):
    """Sums of the unique word, its halves, the header and the word's +1 symbols of frame
    SHD_FRAME, derotated at the offset plus an error and rounded as the rotator rounds, and the
    derotation phase at the centre of the word in 2^-16 turn."""
    base = LEAD + SHD_FRAME * FRAME_LEN
    on = [k for k in range(len(stream.i)) if not stream.mid[k]]
    header = UW_LEN + 4 * HDR_REP
    items = np.array([stream.i[on[base + p]] + 1j * stream.q[on[base + p]] for p in range(header)])
    index = base + np.arange(header)
    turns = phase0 / (2 * np.pi) + (FREQ + error) * index
    y = items * np.exp(-2j * np.pi * turns)
    y = np.round(y.real) + 1j * np.round(y.imag)
    uw = fmt.uw_symbols()
    half = 16
    sums = [np.sum(uw * y[:UW_LEN]), np.sum(uw[:half] * y[:half]),
            np.sum(uw[half:2 * half] * y[half:2 * half]),
            np.sum(fmt.header_symbols(MODE) * y[UW_LEN:header]),
            np.sum(y[:UW_LEN][uw > 0])]
    centre = phase0 / (2 * np.pi) + (FREQ + error) * (base + (UW_LEN - 1) / 2.0)
    phase = int(np.round(centre * 65536)) & 0xFFFF
    return [int(v) for s in sums for v in (s.real, s.imag)], phase


def main():
    args = fsclib.parse_args()
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    # One configuration block per FINE_UW value, the second loaded at the reset before its segment
    fine_uws = sorted(set(FINE_UW.values()))
    fsclib.write_cfgs(args.out, [(fmt, None, dict(confirm_n=CONFIRM_N, fine_en=1, fine_uw=value,
                                                  fine_pilot=1)) for value in fine_uws])
    copy = np.exp(3j * np.pi / 4) * fmt.uw_symbols()
    overwrite = [(LEAD + COPY_AT, copy)]
    overwrite += [(LEAD + FRAME_LEN + at, np.ones(PILOT_LEN)) for at in COPY_PILOTS]
    stream = fsclib.Stream()
    phase0 = 0.7
    for number, (name, forced, ok) in enumerate(SEGMENTS):
        if number:
            changed = FINE_UW[name] != FINE_UW[SEGMENTS[number - 1][0]]
            stream.mark_op(fsclib.OP_RESET | (fsclib.OP_CFG_NEXT if changed else 0))
        # Every segment draws the same symbols and noise, so that their runs can be compared
        rng = np.random.default_rng(args.seed)
        fsclib.add_segment(stream, fmt, [MODE] * FRAMES, rng, esn0_db=ESN0, freq=FREQ,
                           phase0=phase0, lead=LEAD, erase=[(0, ERASE_LEN)], overwrite=overwrite,
                           dense=True)
        print("segment %d (%s): FINE_UW %d, answer %s%s%s"
              % (number, name, FINE_UW[name], "forced" if forced else "not forced",
                 ", ok %d" % ok if forced else "",
                 " after the first pilot block of its frame" if name in LATE else ""), flush=True)
    sums, phase = answer(fmt, stream, phase0, SHD_ERROR)
    stale = answer(fmt, stream, phase0, -SHD_ERROR)[0]
    with open(os.path.join(args.out, "shd.txt"), "w") as handle:
        for name, forced, ok in SEGMENTS:
            handle.write("%x %x %s %x %x %x %s\n"
                         % (forced, ok, " ".join("%x" % (v & 0xFFFFFF) for v in sums), phase,
                            int(name in LATE), int(name in RELOAD),
                            " ".join("%x" % (v & 0xFFFFFF) for v in stale)))
    print("answer sums %s, phase %d, sums of the answer before a reload %s" % (sums, phase, stale),
          flush=True)
    fsclib.write_stim(args.out, stream, args.lanes, np.random.default_rng(args.seed))


if __name__ == "__main__":
    main()
