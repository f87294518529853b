#!/usr/bin/env python3
"""Checks of the carrier test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import JUMP_FRAME, JUMP_POS, SNR_POINTS, TRACK_FRAMES  # noqa: E402

CONFIRM_N = 2
UW_LEN = 64
TRACK_BOUND = 8.0
TRACK_RMS = 4.0
SNR_TOL = 1.0
INT8_SCALE = fsclib.AMP / 256.0


def pilot_blocks(res, truth, lo, hi):
    select = np.arange(lo, hi)
    select = select[(truth["kind"][select] == 2) & (truth["mid"][select] == 0)]
    return np.degrees(fsclib.block_phase_errors(res, truth, select))


def check_track(res, truth, events):
    first = fsclib.check_lock_start("track", res, truth, CONFIRM_N, UW_LEN)
    lo, hi = fsclib.frame_range(truth, CONFIRM_N + 2, JUMP_FRAME - 1)
    before = pilot_blocks(res, truth, lo, hi)
    lo2, hi2 = fsclib.frame_range(truth, JUMP_FRAME + 1, TRACK_FRAMES - 1)
    after = pilot_blocks(res, truth, lo2, hi2)
    print("track: %d pilot blocks before the jump, largest error %.2f degrees"
          % (len(before), np.max(np.abs(before))), flush=True)
    print("track: %d pilot blocks a frame after the jump, largest error %.2f degrees"
          % (len(after), np.max(np.abs(after))), flush=True)
    both = np.concatenate([before, after])
    rms = np.sqrt(np.mean(both ** 2))
    print("track: pilot block phase error %.2f degrees rms" % rms, flush=True)
    if np.max(np.abs(both)) > TRACK_BOUND or rms > TRACK_RMS:
        fsclib.fail("track: pilot block phase error above %.1f degrees or %.1f rms"
                    % (TRACK_BOUND, TRACK_RMS))
    jump_item = np.nonzero((truth["frame"] == JUMP_FRAME) & (truth["pos"] == JUMP_POS))[0][0]
    lock_cycle = res["cycle"][first]
    jump_cycle = res["cycle"][jump_item]
    slips = [c for c, name, _ in events if name == "slip"]
    early = [c for c in slips if lock_cycle <= c < jump_cycle]
    late = [c for c in slips if c >= jump_cycle]
    if early:
        fsclib.fail("track: %d cycle slips reported before the jump" % len(early))
    if not late:
        fsclib.fail("track: no cycle slip reported after the jump")
    print("track: no cycle slip in lock before the jump, %d after it" % len(late), flush=True)
    if np.any(res["lock"][first:] == 0):
        fsclib.fail("track: lock dropped")


def check_snr(label, esn0, res, truth, events):
    fsclib.check_lock_start(label, res, truth, CONFIRM_N, UW_LEN)
    lock_cycle = [c for c, name, _ in events if name == "lock"][0]
    est = [v for c, name, v in events if name == "nvar" and c > lock_cycle]
    if len(est) < 2:
        fsclib.fail("%s: only %d estimates in lock" % (label, len(est)))
    sig = np.mean([v[1] for v in est])
    noise = np.mean([v[2] for v in est])
    snr = 10 * np.log10(sig / noise)
    want = 10 ** (-esn0 / 10) * INT8_SCALE ** 2 + 1.0 / 6.0
    print("%s: %d estimates, SNR %.2f dB, noise %.2f INT8^2 against %.2f"
          % (label, len(est), snr, noise, want), flush=True)
    if abs(snr - esn0) > SNR_TOL:
        fsclib.fail("%s: SNR estimate %.2f dB, sent %.1f dB" % (label, snr, esn0))
    if abs(10 * np.log10(noise / want)) > SNR_TOL:
        fsclib.fail("%s: noise variance %.2f, expected %.2f" % (label, noise, want))


def main():
    args = fsclib.parse_args()
    fsclib.check_rotator(args.out)
    parts = fsclib.segments(args.out)
    check_track(*parts[0])
    for esn0, part in zip(SNR_POINTS, parts[1:]):
        check_snr("snr %.0f dB" % esn0, esn0, *part)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
