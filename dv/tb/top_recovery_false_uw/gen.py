#!/usr/bin/env python3
"""Vectors and script of the false unique-word test."""

import importlib.util
import json
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_common"))

import toplib  # noqa: E402
from toplib import chain, frame_model, network, waveform  # noqa: E402


def load_lock_generator():
    """The lock frame test's generator, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        "recovery_lock_gen", os.path.join(HERE, "..", "top_recovery_lock", "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


lock = load_lock_generator()

ESN0_DB = 40.0
CHANNEL = dict(esn0_db=ESN0_DB, freq=1.0e-4, phase=0.4)
# QPSK entries of the reset mode table, so the header still numbers the frames
MODES = (0, 4, 8, 12)
# The dropout ends in or just before the unique word of frame DROP_FRAME
DROP_FRAME = 14
FRAMES = DROP_FRAME + 10
# Reset correlator settings
ACCEPT_FRAC = 0x4000
CORR_SHIFT = 7
# Backups held by the frame unit, and the least distance in symbols of a backup's window from
# the accepted window before it (Backup candidates in the frame sync design)
BACKUP_N = 4
BACKUP_GAP = 4
# Items of the matched filter output whose tag window covers one input sample, and the Farrow
# taps of an item around the base sample
TAG_WINDOW = 128
FARROW_TAPS = (-1, 0, 1, 2)

# Each case: ADC samples per symbol, unique word, end of the dropout against the start of frame
# DROP_FRAME (in ADC samples or in symbols), runs as (frames after DROP_FRAME, "data" or
# "position", first data symbol or first frame position of the window)
LATE = dict(uw=32, end=("samples", -10), runs=[(0, "data", 100)])
EARLY = dict(uw=32, end=("symbols", 16), runs=[(0, "data", 10)])
TWO = dict(LATE, runs=[(0, "data", 100), (0, "data", 300)])
# Windows in the two confirm frames of the acquisition, one ending UW_LEN symbols after the end of
# the unique word (over the header) and one ending at the last symbol before the next unique word
AFTER = dict(LATE, runs=[(1, "position", 32), (2, "position", 32)], confirm_only=True)
BEFORE = dict(LATE, runs=[(1, "position", 480), (2, "position", 480)], confirm_only=True)
CASES = {
    "late_218": dict(LATE, sps=2.18),
    "late_230": dict(LATE, sps=2.30),
    "late_242": dict(LATE, sps=2.42),
    "early_218": dict(EARLY, sps=2.18),
    "early_226": dict(EARLY, sps=2.26),
    "early_234": dict(EARLY, sps=2.34),
    "early_242": dict(EARLY, sps=2.42),
    "two32_222": dict(TWO, sps=2.22),
    "two32_238": dict(TWO, sps=2.38),
    "two64_230": dict(TWO, sps=2.30, uw=64),
    "two64_218": dict(TWO, sps=2.18, uw=64),
    # A 512-symbol frame holds only 348 data symbols with a 128-symbol word, so these windows start
    # at data symbols 0 and 200 and each spans a pilot block, which keeps its pilots
    "two128_238": dict(TWO, sps=2.38, uw=128, runs=[(0, "data", 0), (0, "data", 200)]),
    "two128_226": dict(TWO, sps=2.26, uw=128, runs=[(0, "data", 0), (0, "data", 200)]),
    "after_226": dict(AFTER, sps=2.26),
    "after_242": dict(AFTER, sps=2.42),
    "before_234": dict(BEFORE, sps=2.34),
    "before_218": dict(BEFORE, sps=2.18),
}


def run_windows(fmt, case):
    """Sent frame and first and last position of every planted window."""
    layout = fmt.layout()
    data = np.flatnonzero(layout == waveform.TYPE_DATA)
    out = []
    for offset, kind, value in case["runs"]:
        first = int(data[value]) if kind == "data" else int(value)
        last = first + fmt.uw_len - 1
        if last >= fmt.frame_len:
            raise ValueError("run at %s %d passes the frame end" % (kind, value))
        out.append(dict(frame=DROP_FRAME + offset, first=first, last=last))
    return out


def planter(fmt, windows):
    """Edit that puts the data symbols of every window on one QPSK point and its negation in the
    sign pattern of the unique word, leaving the known symbols inside a window as they are."""
    points = waveform.constellation(waveform.MOD_QPSK)
    label = 0
    negation = int(np.argmin(np.abs(points + points[label])))
    signs = fmt.uw_symbols()
    layout = fmt.layout()

    def edit(frames):
        for window in windows:
            for k in range(fmt.uw_len):
                position = window["first"] + k
                if layout[position] != waveform.TYPE_DATA:
                    continue
                index = window["frame"] * fmt.frame_len + position
                chosen = label if signs[k] > 0 else negation
                frames["symbols"][index] = points[chosen]
                frames["labels"][index] = chosen
    return edit


def spec_accepted(c_r, c_i, energy, accept_frac):
    """Peak test of the correlator as the frame sync design gives it, normalizing shift included."""
    if energy == 0:
        return False
    shift = energy.bit_length() - 15
    if shift >= 0:
        norm, c_r, c_i = energy >> shift, c_r >> shift, c_i >> shift
    else:
        norm, c_r, c_i = energy << -shift, c_r << -shift, c_i << -shift
    c_r = max(-32768, min(32767, c_r))
    c_i = max(-32768, min(32767, c_i))
    return 4 * (c_r * c_r + c_i * c_i) > accept_frac * ((norm * norm) >> 14)


def correlator_scan(wave, setup, fmt, frames):
    """On-time items of the chain model with their erasure, and the correlator sums and test of the
    window that ends at every symbol."""
    cfg = setup.chain_config()
    t2, _ = chain.receive_items(wave, cfg, frames)
    (_, _, tags), _ = chain.front(wave["adc_i"], wave["adc_q"], cfg)
    times = chain.strobe_times(frames * fmt.frame_len, wave["period"], wave["timing_offset"],
                               wave["lead_symbols"], chain.front_delay(cfg.dec_stages))[0::2]
    count = np.concatenate([[0], np.cumsum(tags.astype(np.int64))])
    filtered = np.arange(len(tags))
    filter_tag = count[filtered + 1] - count[np.maximum(filtered - TAG_WINDOW, 0)] > 0
    base = np.floor(times).astype(np.int64)
    erased = np.zeros(len(times), dtype=bool)
    for tap in FARROW_TAPS:
        index = base + tap
        outside = (index < 0) | (index >= len(filter_tag))
        erased |= outside | filter_tag[np.clip(index, 0, len(filter_tag) - 1)]

    # Reduce every item as the correlator does, erased items to zero
    on_time = t2[0::2]
    raw_i = np.round(on_time.real).astype(np.int64)
    raw_q = np.round(on_time.imag).astype(np.int64)
    half = 1 << (CORR_SHIFT - 1)
    s_i = np.where(erased, 0, np.clip((raw_i + half) >> CORR_SHIFT, -127, 127))
    s_q = np.where(erased, 0, np.clip((raw_q + half) >> CORR_SHIFT, -127, 127))
    d_r = np.zeros(len(s_i), dtype=np.int64)
    d_i = np.zeros(len(s_i), dtype=np.int64)
    d_r[1:] = (s_i[1:] * s_i[:-1] + s_q[1:] * s_q[:-1]) >> 4
    d_i[1:] = (s_q[1:] * s_i[:-1] - s_i[1:] * s_q[:-1]) >> 4
    e = (s_i * s_i + s_q * s_q) >> 4

    # Sum every window of UW_LEN symbols against the pattern
    length = fmt.uw_len
    signs = fmt.uw_symbols().astype(np.int64)
    weights = signs[1:] * signs[:-1]
    c_r = np.zeros(len(e), dtype=np.int64)
    c_i = np.zeros(len(e), dtype=np.int64)
    energy = np.zeros(len(e), dtype=np.int64)
    whole = np.zeros(len(e), dtype=bool)
    c_r[length - 1:] = np.correlate(d_r[1:], weights, mode="valid")
    c_i[length - 1:] = np.correlate(d_i[1:], weights, mode="valid")
    energy[length - 1:] = np.convolve(e, np.ones(length, dtype=np.int64), mode="valid")
    whole[length - 1:] = np.convolve(erased, np.ones(length), mode="valid") == 0
    ratio = (c_r.astype(float) ** 2 + c_i.astype(float) ** 2) / np.maximum(energy, 1) ** 2
    accepted = np.zeros(len(e), dtype=bool)
    for n in np.flatnonzero(whole & (ratio > 0.8 * ACCEPT_FRAC / 65536.0)):
        accepted[n] = spec_accepted(int(c_r[n]), int(c_i[n]), int(energy[n]), ACCEPT_FRAC)
    return dict(raw_i=raw_i, raw_q=raw_q, erased=erased, whole=whole, ratio=ratio,
                accepted=accepted)


def queued_candidates(scan, fmt, last_erased, word_end, planted):
    """False candidates that the unit takes before the unique word ending at word_end, by the
    rules of Backup candidates in the frame sync design. Every accepted window from the end of
    the erasure on is the acquisition or a backup when it ends at least 4 symbols past the
    accepted window before it. Each false candidate is then rejected exactly once, so the rise
    of UW_UNCONFIRMED and the acquisition of the word are exact, as long as the word leads its
    own group of windows, at most BACKUP_N false candidates come before it and none of them is
    accepted again at its check a frame later."""
    accepted = [int(n) for n in np.flatnonzero(scan["accepted"]) if last_erased < n <= word_end]
    leads = [n for number, n in enumerate(accepted)
             if number == 0 or n - accepted[number - 1] >= BACKUP_GAP]
    false = [n for n in leads if n < word_end]
    reasons = []
    if word_end not in leads:
        reasons.append("the word ends fewer than %d symbols past another accepted window"
                       % BACKUP_GAP)
    if len(false) > BACKUP_N:
        reasons.append("%d false candidates before the word" % len(false))
    checked = [n for n in false if scan["accepted"][n + fmt.frame_len]
               or scan["accepted"][n + fmt.frame_len + 1]]
    if checked:
        reasons.append("the check window of the candidate ending at frame %d position %d is "
                       "accepted" % (checked[0] // fmt.frame_len, checked[0] % fmt.frame_len))
    return dict(false=len(false), planted=len([n for n in planted if n < word_end]),
                ends=["frame %d position %d" % (n // fmt.frame_len, n % fmt.frame_len)
                      for n in false], exact=not reasons, reasons=reasons)


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    case = CASES[args.case]
    sps = case["sps"]
    draw = np.random.default_rng(4000 + args.seed)
    timing_offset = float(draw.uniform(0.0, 1.0))
    pattern = lock.RESET_PATTERN | (lock.UW_PAT2 << 64) | (lock.UW_PAT3 << 96)
    fmt = waveform.FrameFormat(uw_len=case["uw"], uw_pattern=pattern,
                               mode_table=waveform.FrameFormat().mode_table, **lock.LAYOUT)
    fields = dict(UW_PAT2=lock.UW_PAT2, UW_PAT3=lock.UW_PAT3) if case["uw"] > 64 else {}
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=lock.BETA, fmt=fmt, fsc_fields=fields)
    period = sps / (1.0 + lock.SYMBOL_PPM * 1e-6)
    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    windows = run_windows(fmt, case)
    print("%s: %.1f Mbaud, %.4f samples per symbol, %d frames of %d symbols (%d data), unique word "
          "%d, reset frame sync settings, QPSK at %.0f dB" % (
              args.case, toplib.symbol_rate(sps, args.lanes), sps, FRAMES, fmt.frame_len,
              fmt.data_count(), fmt.uw_len, ESN0_DB), flush=True)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe = waveform.generate(fmt, modes[:8], sps, lock.BETA, args.seed + 50,
                              channel=waveform.Channel(**CHANNEL), symbol_ppm=lock.SYMBOL_PPM,
                              timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Place the dropout against the start of frame DROP_FRAME
    frame_start = (lock.LEAD + DROP_FRAME * fmt.frame_len + timing_offset) * period
    unit, amount = case["end"]
    if unit == "samples":
        clean = int(round(frame_start)) + amount
    else:
        clean = int(round(frame_start + amount * period))
    length = int(round(lock.EVENT_SYMBOLS * period))
    event = dict(name="dropout1", kind="dropout", frame=DROP_FRAME,
                 offset=(clean - frame_start) / period, start=clean - length, clean=clean,
                 length=length)
    channel = waveform.Channel(**CHANNEL, dropouts=((clean - length, length),))

    # Build the waveform with the runs planted
    wave = waveform.generate(fmt, modes, sps, lock.BETA, args.seed, channel=channel,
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
    scan = correlator_scan(wave, setup, fmt, FRAMES)
    cfg = frame_model.Config(uw_pattern=pattern, uw_len=fmt.uw_len, accept_frac=ACCEPT_FRAC,
                             corr_shift=CORR_SHIFT)
    failures = []
    uw_end = DROP_FRAME * fmt.frame_len + fmt.uw_len - 1
    last_erased = int(np.flatnonzero(scan["erased"][:uw_end + fmt.frame_len])[-1])
    print("  last erased item at frame %d position %d, unique word of frame %d %s" % (
        last_erased // fmt.frame_len, last_erased % fmt.frame_len, DROP_FRAME,
        "reached by the erasure" if not scan["whole"][uw_end] else "whole"), flush=True)
    if scan["whole"][uw_end]:
        failures.append("the erasure of the dropout does not reach the unique word of frame %d"
                        % DROP_FRAME)
    for window in windows:
        end = window["frame"] * fmt.frame_len + window["last"]
        span = slice(end - fmt.uw_len + 1, end + 1)
        model = frame_model.uw_accepted(cfg, scan["raw_i"][span], scan["raw_q"][span])
        window["ratio"] = float(scan["ratio"][end])
        print("  planted window frame %d positions %d to %d: |C|^2/E^2 %.3f against %.3f, %s, "
              "correlator rule %s, model %s" % (
                  window["frame"], window["first"], window["last"], window["ratio"],
                  ACCEPT_FRAC / 65536.0, "whole" if scan["whole"][end] else "erased",
                  "accepts" if scan["accepted"][end] else "rejects",
                  "accepts" if model else "rejects"), flush=True)
        if not (scan["whole"][end] and scan["accepted"][end] and model):
            failures.append("the planted window ending at frame %d position %d is not accepted"
                            % (window["frame"], window["last"]))

    # List the other accepted windows from the end of the erasure on
    planted = {w["frame"] * fmt.frame_len + w["last"] for w in windows}
    others = [int(n) for n in np.flatnonzero(scan["accepted"]) if n > last_erased
              and n not in planted and n % fmt.frame_len != fmt.uw_len - 1]
    for n in others:
        print("  window accepted in the data at frame %d position %d, |C|^2/E^2 %.3f" % (
            n // fmt.frame_len, n % fmt.frame_len, scan["ratio"][n]), flush=True)
    # The first candidate after the erasure must be the planted one, or the acquisition word in a
    # case whose runs lie in its confirm frames
    first_after = min(planted) if not case.get("confirm_only") else uw_end + fmt.frame_len
    early = [n for n in others if n < first_after]
    if early:
        failures.append("a window of the random data at frame %d position %d is accepted before "
                        "the planned candidate" % (early[0] // fmt.frame_len,
                                                   early[0] % fmt.frame_len))
    if not scan["accepted"][uw_end + fmt.frame_len]:
        failures.append("the unique word of frame %d is not accepted" % (DROP_FRAME + 1))
    queue = queued_candidates(scan, fmt, last_erased, uw_end + fmt.frame_len, planted)
    print("  %d false candidates before the unique word of frame %d (%s), %d of them planted, "
          "%s" % (queue["false"], DROP_FRAME + 1, ", ".join(queue["ends"]) or "none",
                  queue["planted"], "so the acquisition and the rise of UW_UNCONFIRMED are exact"
                  if queue["exact"] else "not exact: " + ", ".join(queue["reasons"])),
          flush=True)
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
                       windows=windows, word_frame=DROP_FRAME + 1, queue=queue,
                       confirm_only=bool(case.get("confirm_only"))), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
