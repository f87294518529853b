#!/usr/bin/env python3
"""Vectors and script of the late backup recovery test: false unique-word candidates just before
the first clean unique word after a dropout, in layouts that give them no pilot verdict before
their check a frame later."""

import importlib.util
import json
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_common"))

import toplib  # noqa: E402
from toplib import frame_model, network, waveform  # noqa: E402


def load_generator(folder, name):
    """Generator of another recovery test, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        name, os.path.join(HERE, "..", folder, "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


false_uw = load_generator("top_recovery_false_uw", "recovery_false_uw_gen")
lock = false_uw.lock

ESN0_DB = 40.0
PHASE = 0.4
MODES = false_uw.MODES
# The dropout ends 10 ADC samples before the start of frame DROP_FRAME, so that its erasure reaches
# that frame's unique word and the first unique word received clean is that of the next frame
DROP_FRAME = 14
DROP_END_SAMPLES = -10
WORD_FRAME = DROP_FRAME + 1
FRAMES = DROP_FRAME + 10
UW_LEN = 32
PROBE_LAYOUT = dict(pilot_len=8, pilot_spacing=100)
# Pilot pairs summed before the pilot test gives a verdict (Frame lock and the first frame)
PILOT_TEST_PAIRS = 12

# Each case: ADC samples per symbol, pilot length and spacing, carrier offset in turns per symbol,
# frame unit fields that differ from reset, and the planted windows as (distance, turn), where
# distance is the number of symbols from the last symbol of a window to the last symbol of the
# unique word of frame WORD_FRAME and turn the rotation per symbol of the window's points
ADJACENT = UW_LEN
# A layout of two pilot blocks a frame takes FINE_PILOT 0, so that the fine frequency stage can end
# within the frame after the acquisition's (Fine frequency in the frame sync interface)
TWO_BLOCKS = dict(FINE_PILOT=0)
CASES = {
    "p4s140_adj": dict(sps=2.30, pilots=(4, 140), windows=[(ADJACENT, 0.0)]),
    "p0_adj": dict(sps=2.42, pilots=(0, 140), windows=[(ADJACENT, 0.0)]),
    "p0_d28_freq": dict(sps=2.18, pilots=(0, 140), freq=0.002, windows=[(28, 0.0)]),
    "p2b3_d24": dict(sps=2.26, pilots=(2, 150), windows=[(24, 0.0)]),
    "p2b3_d36": dict(sps=2.58, pilots=(2, 150), windows=[(36, 0.0)]),
    "p4s140_d40": dict(sps=2.70, pilots=(4, 140), windows=[(40, 0.0)]),
    "p4s140_rot": dict(sps=2.34, pilots=(4, 140), windows=[(ADJACENT, 0.25)]),
    "p4s140_freq": dict(sps=2.22, pilots=(4, 140), freq=0.002, windows=[(ADJACENT, 0.0)]),
    "p4s140_four": dict(sps=2.38, pilots=(4, 140),
                        windows=[(400, 0.0), (300, 0.25), (180, 0.0), (ADJACENT, 0.0)]),
    "p2b3_three_rot": dict(sps=2.54, pilots=(2, 150),
                           windows=[(350, 0.0), (200, 0.0), (ADJACENT, 0.25)]),
    "p0_two_d40": dict(sps=2.66, pilots=(0, 140), windows=[(250, 0.25), (40, 0.0)]),
    "p4b2_d40_fp0": dict(sps=2.18, pilots=(4, 200), fields=TWO_BLOCKS, windows=[(40, 0.0)]),
    "p2b2_d36_rot_freq_fp0": dict(sps=2.46, pilots=(2, 200), fields=TWO_BLOCKS, freq=0.002,
                                  windows=[(36, 0.25)]),
    # Farther windows, which leave the word's next frame less than 27 clocks after the check only
    # at the symbol rates of the large build
    "p4s140_d48": dict(sps=2.74, pilots=(4, 140), windows=[(48, 0.0)]),
    "p0_d56": dict(sps=2.50, pilots=(0, 140), windows=[(56, 0.0)]),
    "p2b3_d60_two": dict(sps=2.42, pilots=(2, 150), windows=[(300, 0.0), (60, 0.0)]),
    "p4s140_d64_rot": dict(sps=2.30, pilots=(4, 140), windows=[(64, 0.25)]),
    "p4s140_d68": dict(sps=2.26, pilots=(4, 140), windows=[(68, 0.0)]),
    "p2b3_d72_freq": dict(sps=2.18, pilots=(2, 150), freq=0.002, windows=[(72, 0.0)]),
    # One or two pilot blocks a frame at the reset FINE_PILOT of 1, with which the fine frequency
    # stage cannot end before the lock frame
    "p2b1_adj": dict(sps=2.50, pilots=(2, 300), windows=[(ADJACENT, 0.0)]),
    "p4b1_d36": dict(sps=2.74, pilots=(4, 300), windows=[(36, 0.0)]),
    "p4b2_d40": dict(sps=2.18, pilots=(4, 200), windows=[(40, 0.0)]),
    "p2b2_d36_rot_freq": dict(sps=2.46, pilots=(2, 200), freq=0.002, windows=[(36, 0.25)]),
}


def planted_windows(fmt, case):
    """First and last symbol, counted from frame 0, and the rotation of every planted window."""
    word_end = WORD_FRAME * fmt.frame_len + fmt.uw_len - 1
    out = []
    for distance, turn in case["windows"]:
        last = word_end - distance
        first = last - fmt.uw_len + 1
        out.append(dict(frame=first // fmt.frame_len, first=first % fmt.frame_len,
                        last=first % fmt.frame_len + fmt.uw_len - 1, distance=distance,
                        turn=turn, start=first, end=last))
    return out


def planter(fmt, windows):
    """Edit that puts the data symbols of every window on one QPSK point and its negation in the
    sign pattern of the unique word, turned by the window's rotation per symbol, and leaves the
    known symbols inside a window as they are."""
    points = waveform.constellation(waveform.MOD_QPSK)
    signs = fmt.uw_symbols()
    layout = fmt.layout()

    def edit(frames):
        for window in windows:
            for k in range(fmt.uw_len):
                index = window["start"] + k
                if layout[index % fmt.frame_len] != waveform.TYPE_DATA:
                    continue
                wanted = points[0] * signs[k] * np.exp(2j * np.pi * window["turn"] * k)
                chosen = int(np.argmin(np.abs(points - wanted)))
                frames["symbols"][index] = points[chosen]
                frames["labels"][index] = chosen
    return edit


def pilot_pairs(fmt):
    """Pilot pairs and pilot blocks of one frame of the layout."""
    layout = fmt.layout()
    pilot = layout == waveform.TYPE_PILOT
    pairs = int(np.count_nonzero(pilot[1:] & pilot[:-1]))
    blocks = int(np.count_nonzero(pilot[1:] & ~pilot[:-1]))
    return pairs, blocks


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    case = CASES[args.case]
    sps = case["sps"]
    pilot_len, pilot_spacing = case["pilots"]
    freq = case.get("freq", 0.0)
    draw = np.random.default_rng(5000 + args.seed)
    timing_offset = float(draw.uniform(0.0, 1.0))
    pattern = lock.RESET_PATTERN
    layout_fields = dict(frame_len=512, hdr_rep=3, pilot_len=pilot_len,
                         pilot_spacing=pilot_spacing)
    fmt = waveform.FrameFormat(uw_len=UW_LEN, uw_pattern=pattern,
                               mode_table=waveform.FrameFormat().mode_table, **layout_fields)
    fields = case.get("fields", {})
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=lock.BETA, fmt=fmt, fsc_fields=fields)
    period = sps / (1.0 + lock.SYMBOL_PPM * 1e-6)
    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    windows = planted_windows(fmt, case)
    pairs, blocks = pilot_pairs(fmt)
    print("%s: %.1f Mbaud, %.4f samples per symbol, %d frames of %d symbols (%d data), unique word "
          "%d, pilot blocks of %d every %d data symbols (%d blocks, %d pilot pairs a "
          "frame), carrier offset %.4f turn per symbol, frame sync settings %s, QPSK at %.0f dB"
          % (args.case, toplib.symbol_rate(sps, args.lanes), sps, FRAMES, fmt.frame_len,
             fmt.data_count(), fmt.uw_len, pilot_len, pilot_spacing, blocks, pairs, freq,
             ", ".join("%s %d" % item for item in fields.items()) or "at reset", ESN0_DB),
          flush=True)
    if pairs >= PILOT_TEST_PAIRS:
        return toplib.fail("the layout gives %d pilot pairs a frame, so a false candidate has a "
                           "pilot verdict before its check" % pairs)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP, on a
    # layout with pilots, because the chain's gain does not depend on the layout
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe_fmt = waveform.FrameFormat(uw_len=UW_LEN, uw_pattern=pattern,
                                     mode_table=fmt.mode_table,
                                     **dict(layout_fields, **PROBE_LAYOUT))
    probe_setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=lock.BETA, fmt=probe_fmt)
    channel = dict(esn0_db=ESN0_DB, freq=freq / sps, phase=PHASE)
    probe = waveform.generate(probe_fmt, modes[:8], sps, lock.BETA, args.seed + 50,
                              channel=waveform.Channel(**channel), symbol_ppm=lock.SYMBOL_PPM,
                              timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, probe_setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Place the dropout against the start of frame DROP_FRAME
    frame_start = (lock.LEAD + DROP_FRAME * fmt.frame_len + timing_offset) * period
    clean = int(round(frame_start)) + DROP_END_SAMPLES
    length = int(round(lock.EVENT_SYMBOLS * period))
    event = dict(name="dropout1", kind="dropout", frame=DROP_FRAME,
                 offset=(clean - frame_start) / period, start=clean - length, clean=clean,
                 length=length)
    dropped = waveform.Channel(**channel, dropouts=((clean - length, length),))

    # Build the waveform with the windows planted
    wave = waveform.generate(fmt, modes, sps, lock.BETA, args.seed, channel=dropped,
                             lead_symbols=lock.LEAD, symbol_ppm=lock.SYMBOL_PPM,
                             timing_offset=timing_offset, edit=planter(fmt, windows))
    wave["period"] = period
    wave["timing_offset"] = timing_offset
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    hit = toplib.affected_symbols(wave, fmt, event["start"], event["length"], toplib.FILTER_REACH)
    event["affected"] = [[int(f), int(p)] for f, p in hit]
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)
    print("  dropout: ADC samples %d to %d, frame symbols %d.%d to %d.%d, first clean sample %d, "
          "%+d ADC samples (%+.2f symbols) from the start of frame %d at sample %.1f" % (
              event["start"], clean - 1, hit[0][0], hit[0][1], hit[-1][0], hit[-1][1], clean,
              clean - int(round(frame_start)), event["offset"], DROP_FRAME, frame_start),
          flush=True)

    # Judge every window with the correlator rule on the chain model's items
    print("correlator test on the chain model's on-time items", flush=True)
    scan = false_uw.correlator_scan(wave, setup, fmt, FRAMES)
    cfg = frame_model.Config(uw_pattern=pattern, uw_len=fmt.uw_len,
                             accept_frac=false_uw.ACCEPT_FRAC, corr_shift=false_uw.CORR_SHIFT)
    failures = []
    uw_end = DROP_FRAME * fmt.frame_len + fmt.uw_len - 1
    word_end = uw_end + fmt.frame_len
    last_erased = int(np.flatnonzero(scan["erased"][:word_end])[-1])
    print("  last erased item at frame %d position %d, unique word of frame %d %s" % (
        last_erased // fmt.frame_len, last_erased % fmt.frame_len, DROP_FRAME,
        "reached by the erasure" if not scan["whole"][uw_end] else "whole"), flush=True)
    if scan["whole"][uw_end]:
        failures.append("the erasure of the dropout does not reach the unique word of frame %d"
                        % DROP_FRAME)
    for window in windows:
        end = window["end"]
        span = slice(end - fmt.uw_len + 1, end + 1)
        model = frame_model.uw_accepted(cfg, scan["raw_i"][span], scan["raw_q"][span])
        window["ratio"] = float(scan["ratio"][end])
        print("  planted window frame %d positions %d to %d (%d symbols before the end of the "
              "word, %.2f turn per symbol): |C|^2/E^2 %.3f against %.3f, %s, correlator rule %s, "
              "model %s" % (
                  window["frame"], window["first"], window["last"], window["distance"],
                  window["turn"], window["ratio"], false_uw.ACCEPT_FRAC / 65536.0,
                  "whole" if scan["whole"][end] else "erased",
                  "accepts" if scan["accepted"][end] else "rejects",
                  "accepts" if model else "rejects"), flush=True)
        if not (scan["whole"][end] and scan["accepted"][end] and model):
            failures.append("the planted window ending at frame %d position %d is not accepted"
                            % (end // fmt.frame_len, end % fmt.frame_len))

    # List the other accepted windows from the end of the erasure on
    planted = {w["end"] for w in windows}
    others = [int(n) for n in np.flatnonzero(scan["accepted"]) if n > last_erased
              and n not in planted and n % fmt.frame_len != fmt.uw_len - 1]
    for n in others:
        print("  window accepted in the data at frame %d position %d, |C|^2/E^2 %.3f" % (
            n // fmt.frame_len, n % fmt.frame_len, scan["ratio"][n]), flush=True)
    if not scan["accepted"][word_end]:
        failures.append("the unique word of frame %d is not accepted" % WORD_FRAME)
    queue = false_uw.queued_candidates(scan, fmt, last_erased, word_end, planted)
    print("  %d false candidates before the unique word of frame %d (%s), %d of them planted, "
          "%s" % (queue["false"], WORD_FRAME, ", ".join(queue["ends"]) or "none",
                  queue["planted"], "so the acquisition and the rise of UW_UNCONFIRMED are exact"
                  if queue["exact"] else "not exact: " + ", ".join(queue["reasons"])),
          flush=True)

    # The frame sync rules must fix the order of the candidates
    if not queue["exact"]:
        failures.append("the candidates before the word are not fixed by the rules: %s"
                        % ", ".join(queue["reasons"]))
    if failures:
        for failure in failures:
            print("  %s" % failure)
        return toplib.fail("the stimulus does not hold the case: %s" % failures[0])

    # Write the script
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, lock.BACKPRESSURE_RUN[args.lanes])
    script.add("watch", "%04x" % lock.A_FSC_STAT)
    script.add("poll", lock.POLL_CLOCKS)
    script.add("play", "adc.hex")
    script.at(event["start"] // args.lanes, "dropout1_start")
    script.counters("dropout")
    script.at(clean // args.lanes, "dropout1_end")
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    latency = lock.FSC_LATENCY[args.lanes]
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(case=args.case, lanes=args.lanes, sps=sps, stages=0, dec_stages=0,
                       uw_len=fmt.uw_len, confirm=2, idle=16, frames=FRAMES,
                       frame_len=fmt.frame_len, modes=[int(m) for m in modes], bits=5,
                       lead=lock.LEAD, period=period, timing_offset=timing_offset, events=[event],
                       latency=latency, layout=[int(t) for t in fmt.layout()], clocks=clocks,
                       windows=windows, word_frame=WORD_FRAME, queue=queue,
                       confirm_only=False), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
