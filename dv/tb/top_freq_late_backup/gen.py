#!/usr/bin/env python3
"""Vectors and script of the late backup frequency test: acquisitions at 10 dB Es/N0, each taken
from a backup just after a false candidate that is rejected only at its check, shortly before the
backup's next frame."""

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
    """Generator of another top-level test, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        name, os.path.join(HERE, "..", folder, "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


late = load_generator("top_recovery_late_backup", "recovery_late_backup_gen")
freq_pilots = load_generator("top_freq_pilots", "freq_pilots_gen")
false_uw = late.false_uw
lock = late.lock

ESN0_DB = 10.0
PHASE = 0.4
MODES = late.MODES
UW_LEN = 32
FRAME_LEN = 512
HDR_REP = 3
PROBE_LAYOUT = late.PROBE_LAYOUT
PILOT_TEST_PAIRS = late.PILOT_TEST_PAIRS
# Acquisitions per run on offsets spread evenly over +/-OFFSET_MAX turn per symbol and jittered
# within their own share of that range, on planted windows at every distance from DISTANCE_MIN to
# DISTANCE_MAX symbols before the end of the word, half of them turned by ROTATION per symbol
ACQUISITIONS = 16
OFFSET_MAX = 0.005
DISTANCE_MIN = 24
DISTANCE_MAX = 40
ROTATION = 0.25
# Frames before the first planted acquisition, which cover timing lock and the acquisition from
# reset, frames of every planted acquisition, and frames after the last one. A last RELOCK and a
# dropout from END_POSITION of the frame after the last acquisition to the end of the file leave
# no frame open at the input stop, because without pilots a frame at 10 dB can leave with so many
# wrong decisions that its flushed end cannot be told from another frame.
WARMUP_FRAMES = 8
FRAMES_PER_ACQUISITION = 8
TAIL_FRAMES = 4
END_POSITION = 128
# Each acquisition starts with a dropout whose erasure ends ERASE_GAP symbols before the planted
# window, so that no window of the random data before it can become a candidate. The RELOCK lands
# in the middle of the erasure. TAG_REACH is about the reach in ADC samples of the erasure past the
# last dropout sample (the detector blocks, GUARD_POST and the filter span), and the erasure that
# the chain model finds may end up to GAP_MAX symbols before the window.
DROPOUT_SYMBOLS = 256
ERASE_GAP = 6
GAP_MAX = 16
TAG_REACH = 88
# Clocks from an ADC sample to its item leaving timing recovery (chain latency table)
STR_LATENCY = {1: 636, 4: 227}
# Clocks after the last symbol of the false candidate's check window reaches the unit within which
# the backup's next frame must start for the fine stage to miss its unique word (Frame lock and the
# first frame)
LATE_CLOCKS = 27
POLL_CLOCKS = 64
A_UW_UNCONFIRMED = 0x1228

# Each case: ADC samples per symbol and PILOT_LEN, PILOT_SPACING
CASES = {
    "p4s140a": dict(sps=2.30, pilots=(4, 140)),
    "p4s140b": dict(sps=2.46, pilots=(4, 140)),
    "p0": dict(sps=2.42, pilots=(0, 140)),
    "p8s300": dict(sps=2.18, pilots=(8, 300)),
}


def acquisition_plan(fmt, rng):
    """Offset, planted window distance and rotation of every acquisition."""
    offsets = np.linspace(-OFFSET_MAX, OFFSET_MAX, ACQUISITIONS)
    offsets = offsets + rng.uniform(-0.4, 0.4, ACQUISITIONS) * (2 * OFFSET_MAX / ACQUISITIONS)
    offsets = rng.permutation(np.clip(offsets, -OFFSET_MAX, OFFSET_MAX))
    distances = rng.permutation(np.round(np.linspace(DISTANCE_MIN, DISTANCE_MAX,
                                                     ACQUISITIONS)).astype(int))
    turns = rng.permutation(np.arange(ACQUISITIONS) % 2) * ROTATION
    plan = []
    for index in range(ACQUISITIONS):
        base = WARMUP_FRAMES + FRAMES_PER_ACQUISITION * index
        word_frame = base + 1
        word_end = word_frame * fmt.frame_len + fmt.uw_len - 1
        last = word_end - int(distances[index])
        first = last - fmt.uw_len + 1
        window = dict(frame=first // fmt.frame_len, first=first % fmt.frame_len,
                      last=first % fmt.frame_len + fmt.uw_len - 1,
                      distance=int(distances[index]), turn=float(turns[index]), start=first,
                      end=last)
        plan.append(dict(offset=float(offsets[index]), base=base, word_frame=word_frame,
                         lock_frame=word_frame + 2, last_frame=base + FRAMES_PER_ACQUISITION - 1,
                         word_end=word_end, window=window))
    return plan


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    case = CASES[args.case]
    sps = case["sps"]
    pilot_len, pilot_spacing = case["pilots"]
    rng = np.random.default_rng(7000 + args.seed)
    timing_offset = float(rng.uniform(0.0, 1.0))
    pattern = lock.RESET_PATTERN
    layout_fields = dict(frame_len=FRAME_LEN, hdr_rep=HDR_REP, pilot_len=pilot_len,
                         pilot_spacing=pilot_spacing)
    fmt = waveform.FrameFormat(uw_len=UW_LEN, uw_pattern=pattern,
                               mode_table=waveform.FrameFormat().mode_table, **layout_fields)
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=lock.BETA, fmt=fmt)
    period = sps / (1.0 + lock.SYMBOL_PPM * 1e-6)
    layout = fmt.layout()
    pairs, blocks = late.pilot_pairs(fmt)
    complete = [b for b in frame_model.layout_runs(layout, waveform.TYPE_PILOT)
                if b[1] - b[0] == pilot_len]
    pilot_period = pilot_len + pilot_spacing if pilot_len else None
    frames = WARMUP_FRAMES + FRAMES_PER_ACQUISITION * ACQUISITIONS + TAIL_FRAMES
    print("%s: %.1f Mbaud, %.4f samples per symbol, %d acquisitions over %d frames of %d symbols "
          "(%d data), unique word %d, PILOT_LEN %d, PILOT_SPACING %d (%d blocks, %d complete, %d "
          "pilot pairs a frame), reset frame sync settings, QPSK at %.0f dB" % (
              args.case, toplib.symbol_rate(sps, args.lanes), sps, ACQUISITIONS, frames,
              fmt.frame_len, fmt.data_count(), fmt.uw_len, pilot_len, pilot_spacing, blocks,
              len(complete), pairs, ESN0_DB), flush=True)
    if pairs >= PILOT_TEST_PAIRS:
        return toplib.fail("the layout gives %d pilot pairs a frame, so a false candidate has a "
                           "pilot verdict before its check" % pairs)

    # Scale the pass-through network on a layout with pilots, because the chain's gain does not
    # depend on the layout
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    modes = [MODES[n % len(MODES)] for n in range(frames)]
    probe_fmt = waveform.FrameFormat(uw_len=UW_LEN, uw_pattern=pattern, mode_table=fmt.mode_table,
                                     **dict(layout_fields, **PROBE_LAYOUT))
    probe_setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=lock.BETA, fmt=probe_fmt)
    probe = waveform.generate(probe_fmt, modes[:8], sps, lock.BETA, args.seed + 50,
                              channel=waveform.Channel(esn0_db=30.0), symbol_ppm=lock.SYMBOL_PPM,
                              timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, probe_setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Report the fine stage of the frame sync model on acquisitions that are not late, whose errors
    # come in turns per PILOT_SPACING + PILOT_LEN symbols
    first, second = freq_pilots.model_errors(fmt, np.random.default_rng(args.seed + 3))
    if pilot_period:
        done = ~np.isnan(second)
        print("  model: after the first fine step %.3f turn per pilot period rms, %.0f%% beyond "
              "1/16; second step taken in %d of %d trials%s" % (
                  np.sqrt(np.mean(first ** 2)), 100.0 * np.mean(np.abs(first) > 1.0 / 16),
                  done.sum(), len(second), ", then %.4f rms, %d beyond 1/16" % (
                      np.sqrt(np.mean(second[done] ** 2)),
                      np.count_nonzero(np.abs(second[done]) > 1.0 / 16)) if done.any() else ""),
              flush=True)
    else:
        rms = np.sqrt(np.mean(first ** 2)) / pilot_spacing
        print("  model: after the fine stage, which has no second step without pilots, %.2e turn "
              "per symbol rms, %.3f turn over the %d data symbols of a frame" % (
                  rms, rms * fmt.data_count(), fmt.data_count()), flush=True)

    # Plan the acquisitions and place each dropout, its RELOCK and its offset
    plan = acquisition_plan(fmt, rng)

    def sample_of(symbol):
        return (lock.LEAD + symbol + timing_offset) * period

    length = int(round(DROPOUT_SYMBOLS * period))
    dropouts = []
    for index, item in enumerate(plan):
        window = item["window"]
        clean = int(round(sample_of(window["start"]) - TAG_REACH - ERASE_GAP * period))
        item.update(dropout_start=clean - length, clean=clean,
                    relock=(clean - length // 2) // args.lanes + STR_LATENCY[args.lanes],
                    late_clocks=(window["distance"] - (fmt.uw_len - 1)) * period / args.lanes)
        dropouts.append((clean - length, length))
    samples = int(np.ceil((lock.LEAD + frames * fmt.frame_len) * period))
    end_start = int(round(sample_of((plan[-1]["base"] + FRAMES_PER_ACQUISITION) * fmt.frame_len
                                    + END_POSITION)))
    end_relock = (end_start + length // 2) // args.lanes + STR_LATENCY[args.lanes]
    dropouts.append((end_start, samples - end_start))
    for index, item in enumerate(plan):
        item["until"] = plan[index + 1]["dropout_start"] if index + 1 < len(plan) else end_start

    # Shape the frames with the windows planted, then turn the carrier at a piecewise constant
    # offset that changes at every dropout
    build = waveform.build_frames(fmt, modes, np.random.default_rng(args.seed))
    late.planter(fmt, [item["window"] for item in plan])(build)
    lead_symbols = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, lock.LEAD))
    symbols = np.concatenate([lead_symbols, build["symbols"]])
    clean_wave = waveform.shape(symbols, sps, lock.BETA, samples, symbol_ppm=lock.SYMBOL_PPM,
                                timing_offset=timing_offset)
    per_sample = np.zeros(samples)
    for item in plan:
        per_sample[item["dropout_start"]:] = item["offset"] / period
    phase = 2 * np.pi * np.cumsum(per_sample) + PHASE
    adc_i, adc_q, _ = waveform.apply_channel(
        clean_wave * np.exp(1j * phase), sps,
        waveform.Channel(esn0_db=ESN0_DB, dropouts=tuple(dropouts)),
        np.random.default_rng(args.seed + 1))
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), adc_i, adc_q, args.lanes)
    wave = dict(build, adc_i=adc_i, adc_q=adc_q, lead_symbols=lock.LEAD, period=period,
                timing_offset=timing_offset)
    print("  %d ADC samples, %d clocks" % (len(adc_i), clocks), flush=True)

    # Judge every planted window and the word after it with the correlator rule
    print("correlator test on the chain model's on-time items", flush=True)
    scan = false_uw.correlator_scan(wave, setup, fmt, frames)
    cfg = frame_model.Config(uw_pattern=pattern, uw_len=fmt.uw_len,
                             accept_frac=false_uw.ACCEPT_FRAC, corr_shift=false_uw.CORR_SHIFT)
    failures = []
    for index, item in enumerate(plan):
        window = item["window"]
        end = window["end"]
        word_end = item["word_end"]
        before = np.flatnonzero(scan["erased"][:window["start"] + 1])
        last_erased = int(before[-1]) if len(before) else -1
        span = slice(end - fmt.uw_len + 1, end + 1)
        model = frame_model.uw_accepted(cfg, scan["raw_i"][span], scan["raw_q"][span])
        window["ratio"] = float(scan["ratio"][end])
        queue = false_uw.queued_candidates(scan, fmt, last_erased, word_end, {end})
        item["queue"] = queue
        item["erase_gap"] = window["start"] - last_erased - 1
        near = [int(n) for n in range(window["start"], word_end - 3)
                if scan["whole"][n] and abs(n - end) > 3]
        item["near_ratio"] = max((float(scan["ratio"][n]) for n in near), default=0.0)
        print("  acquisition %2d: offset %+.5f turn per symbol, dropout at ADC samples %d to %d, "
              "RELOCK at ADC clock %d, erasure up to frame %d position %d, planted window frame "
              "%d positions %d to %d (%d symbols before the end of the word of frame %d, %.2f "
              "turn per symbol), |C|^2/E^2 %.3f, %s, correlator rule %s, model %s, other windows "
              "up to the word at most %.3f, next frame %.1f clocks after the check, %d false "
              "candidates%s" % (
                  index, item["offset"], item["dropout_start"], item["clean"] - 1, item["relock"],
                  last_erased // fmt.frame_len, last_erased % fmt.frame_len, window["frame"],
                  window["first"], window["last"], window["distance"], item["word_frame"],
                  window["turn"], window["ratio"], "whole" if scan["whole"][end] else "erased",
                  "accepts" if scan["accepted"][end] else "rejects",
                  "accepts" if model else "rejects", item["near_ratio"], item["late_clocks"],
                  queue["false"], "" if queue["exact"] else
                  ", not exact: " + ", ".join(queue["reasons"])), flush=True)
        if not (scan["whole"][end] and scan["accepted"][end] and model):
            failures.append("acquisition %d: the planted window is not accepted" % index)
        if not scan["accepted"][word_end]:
            failures.append("acquisition %d: the unique word of frame %d is not accepted" % (
                index, item["word_frame"]))
        if not queue["exact"] or queue["planted"] != 1:
            failures.append("acquisition %d: the candidates before the word are not fixed by the "
                            "rules" % index)
        if item["late_clocks"] >= LATE_CLOCKS:
            failures.append("acquisition %d: the next frame of the word starts %.1f clocks after "
                            "the check, so the switch is not late" % (index, item["late_clocks"]))
        if not 0 <= item["erase_gap"] <= GAP_MAX:
            failures.append("acquisition %d: the erasure ends %d symbols before the planted "
                            "window" % (index, item["erase_gap"]))
    if failures:
        for failure in failures:
            print("  %s" % failure)
        return toplib.fail("the stimulus does not hold the case: %s" % failures[0])

    # Write the script, polling the frame unit's STAT and FREQ words and UW_UNCONFIRMED
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, lock.BACKPRESSURE_RUN[args.lanes])
    script.add("watch", "%04x" % lock.A_FSC_STAT)
    script.add("watch", "%04x" % (lock.A_FSC_STAT + 4))
    script.add("watch", "%04x" % A_UW_UNCONFIRMED)
    script.add("poll", POLL_CLOCKS)
    script.add("play", "adc.hex")
    for index, item in enumerate(plan):
        script.at(item["relock"], "relock_%d" % index)
        script.write(toplib.BASE_FSC + toplib.SEC_CTL, 1)
    script.at(end_relock, "relock_end")
    script.write(toplib.BASE_FSC + toplib.SEC_CTL, 1)
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(case=args.case, lanes=args.lanes, sps=sps, frames=frames,
                       frame_len=fmt.frame_len, uw_len=fmt.uw_len, bits=2, lead=lock.LEAD,
                       period=period, timing_offset=timing_offset, acquisitions=plan,
                       pilot_len=pilot_len, pilot_spacing=pilot_spacing,
                       pilot_period=pilot_period, complete_blocks=len(complete),
                       esn0_db=ESN0_DB, latency=lock.FSC_LATENCY[args.lanes],
                       layout=[int(t) for t in layout], clocks=clocks, modes=modes), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
