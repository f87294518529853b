#!/usr/bin/env python3
"""Check of the late backup frequency test: for every acquisition the rejection of the planted
candidate, the acquisition of the word after it, the lock frame, and FREQ from the lock on."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402

# Largest loop frequency error from the lock frame on, in turns per pilot period (Fine frequency in
# the frame sync interface). The interface gives no bound for PILOT_LEN 0.
FREQ_LIMIT = 1.0 / 16
# Bit error rate of the unerased decisions of a lock frame that the loop derotates right, well
# under 1e-2 at 10 dB
BER_LIMIT = 2e-2
STATE_SEARCH, STATE_CONFIRM, STATE_LOCK = 0, 1, 2
FSC_FINE = 1 << 2
POLL_HALF = 32
# Symbols before the end of a unique word from which a state change seen at a poll is taken as
# that word's, for errors of the measured latency
UW_SLACK = 40
# Fields of a poll: clock, ADC clocks, STATUS, OVERFLOW_SEG, STAT, FREQ, UW_UNCONFIRMED
POLL_STAT, POLL_FREQ, POLL_UNCONFIRMED = 4, 5, 6


def signed(word):
    return word - (1 << 32) if word >> 31 else word


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    folder = os.path.abspath(args.out)
    stop_faults = []
    trace = toplib.caplib.read_trace(os.path.join(folder, "trace.txt"), stop_faults)
    trace["counters"] = trace["counters"].get("", {})
    failures = ["input stop at the end of the file: " + fault for fault in stop_faults]
    lanes = setup["lanes"]
    build = "small" if lanes == 1 else "large"
    frame_len = setup["frame_len"]
    period = setup["period"]
    pilot_period = setup["pilot_period"]
    # The stage ends within frame 1 of the acquisition, before the lock frame, when a frame holds
    # 2^FINE_PILOT + 1 complete blocks or has no pilots (Fine frequency)
    promised = setup["pilot_len"] == 0 or setup["complete_blocks"] >= 3
    frame_samples = frame_len * period
    end = trace["stops"][0]["clock"] if trace["stops"] else None
    polls = [p for p in trace["polls"] if end is None or p[0] < end]
    acquisitions = setup["acquisitions"]
    print("%s [%s]: %.4f samples per symbol, PILOT_LEN %d, PILOT_SPACING %d, %d complete pilot "
          "blocks a frame, %d acquisitions at %.0f dB Es/N0, lock frame %s" % (
              setup["case"], build, setup["sps"], setup["pilot_len"], setup["pilot_spacing"],
              setup["complete_blocks"], len(acquisitions), setup["esn0_db"],
              "judged" if promised else "not judged, because the fine stage still runs in it"),
          flush=True)
    if not polls or len(polls[0]) <= POLL_UNCONFIRMED:
        return toplib.fail("%s: the polls hold no FREQ or UW_UNCONFIRMED word" % setup["case"])

    def start_sample(index):
        return (setup["lead"] + index * frame_len + setup["timing_offset"]) * period

    # Measure the clocks from a frame start at the ADC to the flywheel's frame count
    phases = []
    for before, after in zip(polls, polls[1:]):
        if after[POLL_STAT] & 0x3 == STATE_LOCK and before[POLL_STAT] & 0x3 == STATE_LOCK and \
                (after[POLL_STAT] >> 16) != (before[POLL_STAT] >> 16):
            phases.append(((after[1] - POLL_HALF) * lanes - start_sample(0))
                          % frame_samples / lanes)
    latency = float(np.median(phases)) if phases else float(setup["latency"])
    print("flywheel frame starts %.0f ADC clocks after the frame starts at the ADC (median of %d), "
          "%d expected from the chain latency" % (latency, len(phases), setup["latency"]),
          flush=True)

    def uw_frame(poll):
        """Frame whose unique word ends just before the symbol the frame unit handles at a poll."""
        symbol = ((poll[1] - latency) * lanes) / period - setup["lead"] - setup["timing_offset"]
        return int(np.floor((symbol - setup["uw_len"] + UW_SLACK) / frame_len))

    # Assemble and place the frames
    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.place_frames(frames, sent, setup["bits"])
    toplib.infer_indices(frames, polls, frame_samples / lanes)
    toplib.judge_symbols(frames, sent, setup["bits"])
    print("%d frames received, %d LLR beats" % (len(frames), len(trace["beats"])), flush=True)
    toplib.check_shape(frames, sent.shape[1], lanes, failures)
    received = {}
    for frame in frames:
        if frame["index"] >= 0:
            received.setdefault(frame["index"], frame)

    # Judge every acquisition from its RELOCK to the next dropout
    errors = []
    off = switched = undecided = 0
    for number, item in enumerate(acquisitions):
        window = item["window"]
        until = item["until"]
        before = [p for p in polls if p[1] < item["relock"]]
        after = [p for p in polls if p[1] >= item["relock"]]
        prefix = "acquisition %d" % number
        if not before or not before[-1][2] & toplib.STATUS_TIMING_LOCK:
            failures.append("%s: timing lock low at the poll before the RELOCK" % prefix)
        leaving = next((n for n, p in enumerate(after) if p[POLL_STAT] & 0x3 != STATE_LOCK), None)
        start = None if leaving is None else next(
            (leaving + n for n, p in enumerate(after[leaving:])
             if p[POLL_STAT] & 0x3 == STATE_LOCK), None)
        if start is None or (until is not None and after[start][1] * lanes >= until):
            failures.append("%s: no lock after the RELOCK" % prefix)
            print("%s [%s]: offset %+.5f turn per symbol, no lock" % (
                prefix, build, item["offset"]), flush=True)
            errors.append(None)
            continue
        lock_poll = after[start]
        episode = [p for p in after[start:] if until is None or p[1] * lanes < until]
        searched = [p for p in after[leaving:start] if p[POLL_STAT] & 0x3 == STATE_SEARCH]
        confirmed = [p for p in after[leaving:start] if p[POLL_STAT] & 0x3 == STATE_CONFIRM]
        returned = any(a[POLL_STAT] & 0x3 == STATE_CONFIRM and b[POLL_STAT] & 0x3 == STATE_SEARCH
                       for a, b in zip(after[leaving:start], after[leaving + 1:start]))

        # The planted candidate must be rejected and the word taken as its backup
        rise = lock_poll[POLL_UNCONFIRMED] - before[-1][POLL_UNCONFIRMED] if before else None
        lock_frame = uw_frame(lock_poll)
        wanted = item["queue"]["false"]
        taken = rise == wanted and lock_frame == item["lock_frame"] and not returned
        switched += taken
        if rise != wanted:
            failures.append("%s: UW_UNCONFIRMED rose by %s from the RELOCK to the lock, expected "
                            "%d for the planted candidate" % (prefix, rise, wanted))
        if lock_frame != item["lock_frame"]:
            failures.append("%s: lock declared in sent frame %d, expected %d from the word of "
                            "frame %d" % (prefix, lock_frame, item["lock_frame"],
                                          item["word_frame"]))
        if returned:
            failures.append("%s: frame sync returned to search before the lock" % prefix)

        # The lock frame must be delivered with its header decided and its unerased data right.
        # A frame whose header is not decided carries the mode of the last decided header, here
        # that of one of the three frames before it, whose modes all differ from its own. The
        # carrier check of the data segments may still erase segments, or the whole frame.
        # Without pilots the loop keeps the error of the first fine step, for which the interface
        # gives no bound, so only the header of the lock frame is judged.
        frame = received.get(item["lock_frame"])
        mode = setup["modes"][item["lock_frame"]]
        if frame is None:
            verdict = "not delivered"
            decided = False
        else:
            decided = frame["mode"] == mode
            whole = bool(frame["erased"].all())
            verdict = "%s, %s" % (
                "header decided" if decided else "mode %d of an earlier header, not its own %d" % (
                    frame["mode"], mode),
                "erased whole" if whole else "%d erased, %d of %d unerased bits wrong%s" % (
                    int(np.count_nonzero(frame["erased"])), frame["errors"], frame["checked"],
                    ", placed at %s" % (frame["place"],) if frame["place"] is None or
                    frame["place"][:2] != (item["lock_frame"], 0) else ""))
        undecided += not decided
        if promised and not decided:
            failures.append("%s: lock frame (sent frame %d) %s" % (prefix, item["lock_frame"],
                                                                   verdict))
        elif promised and pilot_period and not whole:
            if frame["place"] is None or frame["place"][:2] != (item["lock_frame"], 0) or \
                    frame["shifts"]:
                failures.append("%s: lock frame (sent frame %d) misplaced (%s)" % (
                    prefix, item["lock_frame"], frame["place"]))
            elif frame["errors"] > BER_LIMIT * frame["checked"]:
                failures.append("%s: lock frame (sent frame %d) has %d of %d unerased bits "
                                "wrong" % (prefix, item["lock_frame"], frame["errors"],
                                           frame["checked"]))

        # Report the frames after the lock frame up to the frame of the next dropout
        last = item["last_frame"]
        later = [received.get(index) for index in range(item["lock_frame"] + 1, last + 1)]
        delivered = [f for f in later if f is not None]
        later_text = "sent frames %d to %d: %d delivered, %d erased whole, %d erased symbols, " \
            "%d of %d unerased bits wrong" % (
                item["lock_frame"] + 1, last, len(delivered),
                sum(bool(f["erased"].all()) for f in delivered),
                sum(int(np.count_nonzero(f["erased"])) for f in delivered),
                sum(f["errors"] for f in delivered), sum(f["checked"] for f in delivered))

        # FREQ against the offset at every poll from the lock to the next dropout
        lost = [p for p in episode if p[POLL_STAT] & 0x3 != STATE_LOCK]
        if lost:
            failures.append("%s: frame sync left lock at the poll of clock %d" % (prefix,
                                                                                lost[0][0]))
        error = np.array([signed(p[POLL_FREQ]) / 2.0 ** 32 - item["offset"] for p in episode])
        scaled = error * pilot_period if pilot_period else error
        worst = int(np.argmax(np.abs(scaled)))
        fine = [p for p in episode if p[POLL_STAT] & FSC_FINE]
        fine_frames = ((fine[-1][POLL_STAT] >> 16) - (lock_poll[POLL_STAT] >> 16)) % 65536 \
            if fine else None
        beyond = bool(pilot_period) and abs(scaled[worst]) > FREQ_LIMIT
        off += beyond
        errors.append(float(scaled[worst]))
        print("%s [%s]: offset %+.5f turn per symbol, window %d symbols before the word of frame "
              "%d (%.2f turn per symbol), %d search and %d confirm polls, UW_UNCONFIRMED +%s, "
              "lock declared in sent frame %d (expected %d), %s; lock frame %s; %s; FREQ over %d "
              "polls off by %+.3g to %+.3g %s, worst %+.4f at clock %d%s, %+.4f at the last poll, "
              "FINE %s%s" % (
                  prefix, build, item["offset"], window["distance"], item["word_frame"],
                  window["turn"], len(searched), len(confirmed), rise, lock_frame,
                  item["lock_frame"],
                  "word taken as the backup" if taken else "WORD NOT TAKEN AS THE BACKUP",
                  verdict, later_text, len(episode), scaled.min(), scaled.max(),
                  "turn per pilot period" if pilot_period else "turn per symbol",
                  scaled[worst], episode[worst][0],
                  " (limit %.4f)" % FREQ_LIMIT if pilot_period else " (no bound)", scaled[-1],
                  "seen until %d frames after the lock" % fine_frames if fine else
                  "not seen in lock", ", BEYOND THE BOUND" if beyond else ""), flush=True)
        if beyond:
            failures.append("%s: FREQ %+.4f turn per pilot period off at the poll of clock %d, "
                            "lock declared at clock %d" % (prefix, scaled[worst],
                                                           episode[worst][0], lock_poll[0]))

    # Report the spread of the worst errors
    judged = [e for e in errors if e is not None]
    if pilot_period:
        summary = "%d of %d acquisitions within %.4f turn per pilot period from the lock on" % (
            len(judged) - off, len(acquisitions), FREQ_LIMIT)
    else:
        summary = "FREQ not judged, because the frame sync interface gives no bound for " \
            "PILOT_LEN 0"
    lock_text = "%d of %d lock frames missing or without their header" % (
        undecided, len(acquisitions)) if promised else "lock frames not judged"
    print("RESULT %s [%s]: %s; word taken as the backup in %d of %d; %s; worst errors %s" % (
        setup["case"], build, summary, switched, len(acquisitions), lock_text,
        " ".join("%+.3g" % e for e in judged)), flush=True)

    # Counters, overflow and the flushed frame
    counters = trace["counters"]
    if toplib.check_stream_counters(counters, frames, failures,
                                    ("UW_UNCONFIRMED", "DROPOUT", "CYCLE_SLIP", "SEG_ERASE",
                                     "OVERFLOW_SEG")):
        toplib.check_overflow(trace["polls"], counters["OVERFLOW_SEG"], failures, [])
    for fault in toplib.check_flush_tails(trace, folder, counters.get("OVERFLOW_SEG", 0)):
        failures.append("frame completed by the idle flush: " + fault)
    for failure in failures:
        print("  %s" % failure)
    if failures:
        return toplib.fail("%s: %d checks failed, %s, %s" % (
            setup["case"], len(failures), "%d of %d acquisitions off the frequency bound" % (
                off, len(acquisitions)) if pilot_period else "FREQ not judged", lock_text))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
