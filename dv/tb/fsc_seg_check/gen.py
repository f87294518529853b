#!/usr/bin/env python3
"""Carrier phase steps, cycle slips and frequency steps at positions between pilot blocks."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (ACCEPT_FRAC, CHECK_FROM, CLEAN_FRAMES, CONFIRM_N, EVENT_FRAMES, FRAME_LEN,  # noqa: E402
                    FREQ_STEP_MAX, FREQ_STEP_MIN, HDR_REP, LEAD, OFFSET_MAX, OFFSET_STRIDE,
                    PHASE_STEP_MAX, PHASE_STEP_MIN, PILOT_LEN, PILOT_SPACING, SEG_THRESH,
                    UW_LEN, UW_PATTERN)

KINDS = ("phase", "slip", "freq")


def data_runs():
    """Start and length of each data run of a frame, the last one running into the next frame."""
    head = UW_LEN + 4 * HDR_REP
    period = PILOT_SPACING + PILOT_LEN
    runs = []
    start = head
    while start < FRAME_LEN:
        end = min(start + PILOT_SPACING, FRAME_LEN)
        runs.append((start, end - start))
        start = end + PILOT_LEN
    last_start, last_len = runs[-1]
    runs[-1] = (last_start, last_len + head)
    assert period == PILOT_SPACING + PILOT_LEN
    return runs


def main(whole_turn=False):
    args = fsclib.parse_args()
    esn0 = float(args.case.replace("db", "")) if args.case else 20.0
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, uw_pattern=UW_PATTERN,
                                hdr_rep=HDR_REP, pilot_len=PILOT_LEN,
                                pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N, accept_frac=ACCEPT_FRAC, fine_en=1,
                     seg_thresh=SEG_THRESH)
    stream = fsclib.Stream()
    frames = CHECK_FROM + CLEAN_FRAMES + EVENT_FRAMES + 1
    count = LEAD + frames * FRAME_LEN
    offset = rng.uniform(-OFFSET_MAX, OFFSET_MAX)

    # Place one event per frame, cycling through the kinds, the data runs and the offsets
    runs = data_runs()
    steps = np.zeros(count + 1)
    freq_steps = np.zeros(count + 1)
    freq_now = 0.0
    events = []
    for k in range(0 if whole_turn else EVENT_FRAMES):
        frame = CHECK_FROM + CLEAN_FRAMES + k
        kind = KINDS[k % len(KINDS)]
        run_start, run_len = runs[(k // len(KINDS)) % len(runs)]
        where = run_start + (k * OFFSET_STRIDE) % run_len
        symbol = LEAD + frame * FRAME_LEN + where
        sign = rng.choice([-1.0, 1.0])
        if kind == "phase":
            value = sign * np.radians(rng.uniform(PHASE_STEP_MIN, PHASE_STEP_MAX))
            steps[symbol:] += value
        elif kind == "slip":
            value = sign * np.pi / 2
            steps[symbol:] += value
        else:
            # Step back towards zero when a step is standing
            if freq_now:
                sign = -np.sign(freq_now)
            value = sign * rng.uniform(FREQ_STEP_MIN, FREQ_STEP_MAX)
            freq_now += value
            freq_steps[symbol:] += value
        events.append((frame, where, kind, value))
    # Step the frequency by a whole turn per pilot period at the middle of a pilot block, which
    # leaves every later block in phase
    if whole_turn:
        frame = CHECK_FROM + CLEAN_FRAMES
        where = UW_LEN + 4 * HDR_REP + PILOT_SPACING + PILOT_LEN // 2
        value = 1.0 / (PILOT_SPACING + PILOT_LEN)
        freq_steps[LEAD + frame * FRAME_LEN + where:] += value
        events.append((frame, where, "freq", value))
    ramp = 2 * np.pi * np.cumsum(np.concatenate([[0.0], freq_steps[:-1]]))
    extra = steps + ramp
    print("%.0f dB, offset %+.5f turn per symbol, %d clean frames, %d events"
          % (esn0, offset, CHECK_FROM + CLEAN_FRAMES, len(events)), flush=True)
    with open(os.path.join(args.out, "events_in.txt"), "w") as handle:
        for frame, where, kind, value in events:
            handle.write("%d %d %s %.9f\n" % (frame, where, kind, value))
    fsclib.add_segment(stream, fmt, [0] * frames, rng, esn0_db=esn0, freq=offset, lead=LEAD,
                       phase0=rng.uniform(-np.pi, np.pi), extra_phase=extra)
    np.savez(os.path.join(args.out, "stim_iq.npz"), i=np.array(stream.i), q=np.array(stream.q))
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
