#!/usr/bin/env python3
"""Check the lock frame recovery test: the lock frame of every recovery delivered whole and
clean, its acquisition a clean unique word, the first clean frame within 4 frame lengths of the
first clean ADC sample, rejections counted, and every unerased decision right."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import waveform  # noqa: E402

RECOVERY_FRAMES = 4.0
# Tag tail after the last dropout sample (two detector blocks and GUARD_POST) and after the last
# clipped sample (GUARD_POST), in ADC samples
TAG_TAIL = dict(dropout=40, clip=8, stop=0)
ERASE_MARGIN = 32
STOP_MARGIN = 6 * 16 + 90
STATE_SEARCH, STATE_CONFIRM, STATE_LOCK = 0, 1, 2
MODULATION_BITS = (2, 3, 4, 5)
# Half the poll period of the script, in clocks
POLL_HALF = 32
# Symbols before the end of a unique word from which a state change seen at a poll is taken as
# that word's, for errors of the measured latency
UW_SLACK = 40


def main(extra=None, named=False):
    """Run the check. Extra, when given, is called with the run's context and the lists of failures
    and notes before the verdict, and named puts the case name in the verdict."""
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    folder = os.path.abspath(args.out)
    failures, notes = [], []
    stop_faults = []
    trace = toplib.caplib.read_trace(os.path.join(folder, "trace.txt"), stop_faults)
    trace["counters"] = trace["counters"].get("", {})
    failures += ["input stop at the end of the file: " + fault for fault in stop_faults]
    lanes = setup["lanes"]
    count = sent.shape[1]
    bits = setup["bits"]
    frame_len = setup["frame_len"]
    period = setup["period"]
    uw_len = setup["uw_len"]
    confirm = setup["confirm"]
    layout = np.array(setup["layout"])
    data = np.flatnonzero(layout == waveform.TYPE_DATA)
    build = "small" if lanes == 1 else "large"
    end = trace["stops"][0]["clock"] if trace["stops"] else None
    polls = [p for p in trace["polls"] if end is None or p[0] < end]
    frame_samples = frame_len * period
    reach = toplib.FILTER_REACH << setup["stages"]
    print("%s [%s]: %.4f samples per symbol, %d halfband stages, unique word %d, CONFIRM_N %d, "
          "IDLE_TIMEOUT %d, %d data symbols per frame" % (
              setup["case"], build, setup["sps"], setup["stages"], uw_len, confirm,
              setup["idle"], count), flush=True)

    def start_sample(index):
        return (setup["lead"] + index * frame_len + setup["timing_offset"]) * period

    # Measure the clocks from a frame start at the ADC to the flywheel's frame count, over every
    # change of FRAME_NUM while the flywheel runs, half a poll taken off
    phases = []
    for before, after in zip(polls, polls[1:]):
        if after[4] & 0x3 and before[4] & 0x3 and (after[4] >> 16) != (before[4] >> 16):
            phases.append(((after[1] - POLL_HALF) * lanes - start_sample(0))
                          % frame_samples / lanes)
    latency = float(np.median(phases)) if phases else float(setup["latency"])
    print("flywheel frame starts %.0f ADC clocks after the frame starts at the ADC (median of %d, "
          "spread %.0f), %d expected from the chain latency" % (
              latency, len(phases), np.ptp(phases) if phases else 0, setup["latency"]), flush=True)

    def poll_symbol(poll):
        """Sent symbol, counted from frame 0, that the frame unit handles at a poll."""
        return ((poll[1] - latency) * lanes) / period - setup["lead"] - setup["timing_offset"]

    def uw_frame(symbol):
        """Frame whose unique word ends just before a symbol the frame unit handles."""
        return int(np.floor((symbol - uw_len + UW_SLACK) / frame_len))

    # Bench clocks of every event
    events = setup["events"]
    marks = [m for m in trace["marks"] if m[1].startswith("pause")]
    stops = [e for e in events if e["kind"] == "stop"]
    if len(marks) != len(stops):
        return toplib.fail("%d pauses in the trace, %d planned" % (len(marks), len(stops)))
    for event, (clock, text) in zip(stops, marks):
        event["bench"], event["bench_end"] = clock, clock + event["length"]
        event["start"] = event["clean"] = int(text.split()[1]) * lanes
        event["offset"] = event["clean"] / period - setup["lead"] - setup["timing_offset"] - \
            event["frame"] * frame_len
    for event in events:
        if event["kind"] == "stop":
            event["first_frame"] = event["last_frame"] = int(
                (event["clean"] / period - setup["lead"] - setup["timing_offset"]) // frame_len)
            continue
        event["first_frame"] = event["affected"][0][0]
        event["last_frame"] = event["affected"][-1][0]
        starts = [p for p in trace["polls"] if p[1] * lanes >= event["start"]]
        ends = [p for p in trace["polls"] if p[1] * lanes >= event["clean"]]
        if not starts or not ends:
            return toplib.fail("no STATUS poll after %s" % event["name"])
        event["bench"], event["bench_end"] = starts[0][0], ends[0][0]

    # Assemble, place and judge every frame
    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.place_frames(frames, sent, bits)
    toplib.infer_indices(frames, polls, frame_samples / lanes)
    toplib.judge_symbols(frames, sent, bits)
    print("%d frames received, %d LLR beats" % (len(frames), len(trace["beats"])), flush=True)
    for number, frame in enumerate(frames):
        print(toplib.describe_frame(number, frame, count, lanes), flush=True)
    if not frames:
        return toplib.fail("no frame received")
    toplib.check_shape(frames, count, lanes, failures)
    toplib.check_placement(frames, failures)
    toplib.check_order(frames, polls, failures)
    received = {}
    for number, frame in enumerate(frames):
        if frame["index"] < 0:
            failures.append("frame %d at clock %d matches no sent frame" % (number,
                                                                             frame["clock"]))
            continue
        if frame["index"] in received:
            failures.append("sent frame %d delivered twice" % frame["index"])
        received[frame["index"]] = frame
        if frame["index"] < setup["frames"] and frame["mode"] != setup["modes"][frame["index"]] \
                and not frame["erased"].all():
            failures.append("frame %d carried mode %d, sent frame %d has mode %d" % (
                number, frame["mode"], frame["index"], setup["modes"][frame["index"]]))

    # Every unerased decision against its own sent symbol. An LLR of 0 decides nothing, so a bit
    # is wrong only when its LLR is nonzero and of the wrong sign.
    wrong_total = ties_total = checked = 0
    for number, frame in enumerate(frames):
        frame["strict"] = []
        if frame["index"] < 0 or frame["index"] >= sent.shape[0]:
            continue
        used = MODULATION_BITS[setup["modes"][frame["index"]] % 4]
        for symbol in np.flatnonzero(~frame["erased"]):
            word = frame["words"][symbol]
            llrs = [((word >> (6 * b)) & 63) - (64 if (word >> (6 * b + 5)) & 1 else 0)
                    for b in range(used)]
            truth = [(int(sent[frame["index"]][symbol]) >> b) & 1 for b in range(used)]
            if any(v != 0 and (v < 0) != bool(t) for v, t in zip(llrs, truth)):
                frame["strict"].append(int(symbol))
            ties_total += any(v == 0 for v in llrs)
            checked += 1
        wrong_total += len(frame["strict"])
        if frame["strict"]:
            failures.append("frame %d (sent frame %d): %d unerased decisions wrong, the first at "
                            "data symbol %d" % (number, frame["index"], len(frame["strict"]),
                                                frame["strict"][0]))
    print("unerased decisions: %d of %d wrong, %d with an LLR of 0" % (wrong_total, checked,
                                                                      ties_total), flush=True)

    # Every affected symbol that is delivered must be erased
    for event in events:
        if event["kind"] != "stop":
            affected = [(f, p) for f, p in event["affected"] if layout[p] == waveform.TYPE_DATA]
        else:
            index = event["first_frame"]
            centre = np.array([start_sample(index) + p * period for p in data])
            affected = [(index, int(p)) for p, c in zip(data, centre)
                        if c + reach >= event["clean"]]
        delivered = [(f, p) for f, p in affected if f in received]
        missed = [(f, p) for f, p in delivered
                  if not received[f]["erased"][int(np.searchsorted(data, p))]]
        print("%s: %d affected data symbols, %d delivered, %d of them not erased" % (
            event["name"], len(affected), len(delivered), len(missed)), flush=True)
        if missed:
            failures.append("%s: %d affected data symbols left unerased, the first in sent frame "
                            "%d at position %d" % (event["name"], len(missed), missed[0][0],
                                                   missed[0][1]))

    # Frame sync state along the run, from the polls of the frame unit's STAT word
    def transitions(first_clock, last_clock):
        out = []
        before = None
        for poll in polls:
            if poll[0] < first_clock or poll[0] >= last_clock:
                continue
            state = poll[4] & 0x3
            if before is not None and state != before:
                out.append((poll, before, state))
            before = state
        return out

    def first_word(event):
        """Earliest sent frame whose unique word the unit can acquire clean after an event. A
        dropout or a burst tags samples, so that is the first word that its tags and the filter
        no longer reach. A stop loses no sample, and every word after the loss of lock is clean,
        but the unit searches only from the input-idle flag, which follows every item of the
        samples before the stop except those held in the decimation and filter buffers, so that
        is the first word that ends in those held samples or after them."""
        if event["kind"] == "start":
            return 0
        if event["kind"] != "stop":
            return untouched_word(event)
        first = event["clean"] - (toplib.FILTER_BLOCK - 1 + toplib.FILTER_REACH
                                  + toplib.STROBE_REACH) * (1 << setup["stages"])
        index = event["first_frame"] - 1
        while start_sample(index) + (uw_len - 1) * period < first:
            index += 1
        return index

    def untouched_word(event):
        """First sent frame whose unique word begins after the tags and the filter reach of an
        event."""
        tail = event["clean"] + TAG_TAIL[event["kind"]] + reach + toplib.STROBE_REACH
        return int(np.ceil((tail / period - setup["lead"] - setup["timing_offset"] + 0.5)
                           / frame_len))

    def history(first_clock, last_clock):
        """STATE and FRAME_NUM at every poll that changes either, as printed text."""
        out = []
        before = None
        for poll in polls:
            if poll[0] < first_clock or poll[0] > last_clock:
                continue
            value = (poll[4] & 0x3, poll[4] >> 16)
            if value != before:
                out.append("%s %d at %d" % (("search", "confirm", "lock", "state 3")[value[0]],
                                            value[1], poll[0]))
            before = value
        return ", ".join(out)

    # Judge every lock: the first of the run and one after every event. Lock is declared in frame
    # CONFIRM_N of the acquisition, so the acquisition is the lock frame less CONFIRM_N, and it
    # must be a true unique word that the unit received clean.
    windows = [dict(name="start", kind="start", clean=0, bench_end=0, last_frame=0,
                    first_frame=0)] + events
    recovered = {}
    seen_total = 0
    search_total = 0.0
    for number, event in enumerate(windows):
        last_clock = windows[number + 1]["bench"] if number + 1 < len(windows) else 1 << 62
        steps = transitions(event["bench_end"], last_clock)
        locks = [s for s in steps if s[2] == STATE_LOCK]
        if not locks:
            failures.append("%s: frame lock not declared again" % event["name"])
            continue
        lock_poll = locks[0][0]
        lock_frame = uw_frame(poll_symbol(lock_poll))
        acquisition = lock_frame - confirm
        entries = [s for s in steps if s[1] == STATE_SEARCH and s[2] == STATE_CONFIRM
                   and s[0][0] < lock_poll[0]]
        rejected = [s for s in steps if s[1] == STATE_CONFIRM and s[2] == STATE_SEARCH
                    and s[0][0] < lock_poll[0]]
        searched = [uw_frame(poll_symbol(s[0])) for s in entries]
        seen_total += len(rejected)
        lowest = first_word(event)
        highest = untouched_word(event) if event["kind"] != "start" else None
        event.update(lock_frame=lock_frame, acquisition=acquisition, rejected=len(rejected),
                     entered=searched[-1] if searched else None, lowest=lowest,
                     highest=highest)
        if acquisition < lowest:
            failures.append("%s: lock declared in sent frame %d, so the acquisition is in sent "
                            "frame %d, before sent frame %d, the first unique word received clean"
                            % (event["name"], lock_frame, acquisition, lowest))

        # Time spent searching with timing lock high, in frame lengths
        searching = 0
        for before, after in zip(polls, polls[1:]):
            if event["bench_end"] <= before[0] < lock_poll[0] and before[4] & 0x3 == 0 and \
                    before[2] & toplib.STATUS_TIMING_LOCK:
                searching += (after[1] - before[1]) * lanes
        search_total += searching / frame_samples
        print("%s: %d entries into confirm before the lock (in sent frames %s), %d returns to "
              "search, lock declared at the poll of clock %d in sent frame %d (position %.0f), "
              "acquisition in sent frame %d, first clean unique word in sent frame %d" % (
                  event["name"], len(entries), searched, len(rejected), lock_poll[0], lock_frame,
                  poll_symbol(lock_poll) - lock_frame * frame_len, acquisition, lowest),
              flush=True)
        first_entry = entries[0][0][0] if entries else lock_poll[0]
        print("%s: STATE and FRAME_NUM from the first entry into confirm to the lock: %s" % (
            event["name"], history(first_entry, lock_poll[0])), flush=True)

        # The lock frame must be the first frame of the episode, whole and correct
        frame = received.get(lock_frame)
        first = min((f["index"] for f in frames if f["index"] > event["last_frame"]
                     and f["clock"] > event["bench_end"]), default=None)
        if frame is None:
            failures.append("%s: the lock frame (sent frame %d) was not delivered, the first "
                            "frame after the lock is sent frame %s" % (event["name"], lock_frame,
                                                                      first))
        else:
            problems = []
            if len(frame["labels"]) != count or frame["beats"] != -(-count // lanes):
                problems.append("%d symbols in %d beats" % (len(frame["labels"]), frame["beats"]))
            # Below 2^FINE_UW + 1 the fine stage still runs in the lock frame, whose header is
            # then not trusted, so the frame may leave wholly erased
            whole = frame["erased"].all() and confirm < 2
            if not whole and (frame["place"] is None or frame["place"][:2] != (lock_frame, 0)
                              or frame["shifts"]):
                problems.append("misplaced (%s)" % (frame["place"],))
            if np.any(frame["erased"]) and not whole:
                problems.append("%d erased symbols" % int(np.count_nonzero(frame["erased"])))
            if frame["strict"]:
                problems.append("%d wrong unerased decisions" % len(frame["strict"]))
            print("%s: lock frame (sent frame %d) delivered, %d erased, %d wrong%s" % (
                event["name"], lock_frame, int(np.count_nonzero(frame["erased"])),
                len(frame["strict"]), "" if not problems else ": " + ", ".join(problems)),
                flush=True)
            if problems:
                failures.append("%s: lock frame (sent frame %d): %s" % (
                    event["name"], lock_frame, ", ".join(problems)))
        earliest = min(searched + [acquisition])
        early = [f["index"] for f in frames if f["index"] >= 0 and
                 earliest <= f["index"] < lock_frame and not f["erased"].all()]
        if early:
            failures.append("%s: sent frames %s before the lock frame delivered" % (
                event["name"], early))
        if event["kind"] == "start":
            recovered[event["name"]] = lock_frame
            continue

        # Recovery figure from the first clean ADC sample
        clean = None
        for index in range(event["last_frame"], setup["frames"] - 1):
            frame = received.get(index)
            if frame is None or frame["place"] is None or frame["place"][:2] != (index, 0) or \
                    frame["shifts"] or np.any(frame["erased"]) or frame["strict"]:
                continue
            clean = index
            break
        if clean is None:
            failures.append("%s: no clean frame after it" % event["name"])
            continue
        recovered[event["name"]] = clean
        figure = (start_sample(clean) - event["clean"]) / frame_samples
        event.update(clean_frame=clean, figure=figure)
        print("%s [%s]: RECOVERY %.2f frame lengths from the first clean ADC sample (%+.0f symbols "
              "from sent frame %d) to the start of the first clean frame (sent frame %d), lock "
              "frame %d, acquisition in sent frame %d, first untouched unique word in sent frame "
              "%d, %d returns to search" % (
                  event["name"], build, figure, event["offset"], event["frame"], clean,
                  lock_frame, acquisition, highest, len(rejected)), flush=True)
        if clean != lock_frame and confirm >= 2:
            failures.append("%s: the first clean frame is sent frame %d, not the lock frame %d" % (
                event["name"], clean, lock_frame))

        # Above CONFIRM_N 2 the frame sync section's own bound of CONFIRM_N + 1 frame lengths from
        # the first clean symbol can pass 4 frame lengths, so the figure is only reported there
        if figure > RECOVERY_FRAMES:
            text = "%s: the first clean frame (sent frame %d) starts %.3f frame lengths after " \
                "the first clean ADC sample, limit %.0f" % (event["name"], clean, figure,
                                                            RECOVERY_FRAMES)
            if confirm > 2:
                notes.append(text + ", at CONFIRM_N %d" % confirm)
            else:
                failures.append(text)

    # Erasures and gaps only around the events and up to their lock frames
    allowed = set()
    for event in events:
        if event["kind"] != "stop":
            frame, position = event["affected"][0]
            first = frame * frame_len + position - ERASE_MARGIN
            if position < uw_len + ERASE_MARGIN:
                first = min(first, (frame - 1) * frame_len)
        else:
            margin = 16 * 4 * lanes + STOP_MARGIN
            first = int(event["clean"] / period - setup["lead"] - setup["timing_offset"]) - margin
        allowed.update(range(max(first, 0) // frame_len,
                             recovered.get(event["name"], event["last_frame"]) + 1))
    for number, frame in enumerate(frames):
        if frame["index"] >= 0 and np.any(frame["erased"]) and frame["index"] not in allowed \
                and not (confirm < 2 and frame["index"] in recovered.values()):
            failures.append("frame %d (sent frame %d) has %d erased symbols away from an event" % (
                number, frame["index"], int(np.count_nonzero(frame["erased"]))))
    indices = [f["index"] for f in frames if f["index"] >= 0]
    for index in range(min(indices), setup["frames"] - 1):
        if index not in received and index not in allowed:
            failures.append("sent frame %d was not delivered" % index)

    # Counters against the stream and the events
    counters = trace["counters"]
    names = ("DROPOUT", "INPUT_IDLE", "UW_UNCONFIRMED", "FRAME_DROP", "OVERFLOW_SEG")
    if toplib.check_stream_counters(counters, frames, failures, names):
        wanted = dict(FRAME_LOST=len(events), FRAME_LOCK=len(events) + 1, FRAME_DROP=0,
                      INPUT_IDLE=len(stops))
        for name, value in wanted.items():
            if counters[name] != value:
                failures.append("%s %d, expected %d" % (name, counters[name], value))
        # Every return to search seen in the polls follows a rejection
        if counters["UW_UNCONFIRMED"] < seen_total:
            failures.append("UW_UNCONFIRMED %d, %d returns to search seen in the polls" % (
                counters["UW_UNCONFIRMED"], seen_total))

        # When every rejection of the run returned to search, no backup was taken, so each
        # acquisition is the last entry into confirm before its lock, and a recovery without a
        # rejection takes the first untouched unique word or an earlier clean one
        if counters["UW_UNCONFIRMED"] == seen_total:
            for event in windows:
                if "acquisition" not in event:
                    continue
                if event["entered"] != event["acquisition"]:
                    failures.append("%s: lock declared in sent frame %d, %d frames after the "
                                    "entry into confirm in sent frame %s, CONFIRM_N %d, with no "
                                    "backup taken in the run" % (
                                        event["name"], event["lock_frame"],
                                        event["lock_frame"] - (event["entered"] or 0),
                                        event["entered"], confirm))
                if event["highest"] is not None and not event["rejected"] and \
                        event["acquisition"] > event["highest"]:
                    failures.append("%s: acquisition in sent frame %d, after the first untouched "
                                    "unique word in sent frame %d, with no candidate rejected" % (
                                        event["name"], event["acquisition"], event["highest"]))
        else:
            print("%d rejections and %d returns to search, so backups were taken and the "
                  "acquisitions are bounded from below only" % (counters["UW_UNCONFIRMED"],
                                                                seen_total), flush=True)
        over = []
        toplib.check_overflow(trace["polls"], counters["OVERFLOW_SEG"], failures, over)
        notes += over
    for fault in toplib.check_flush_tails(trace, folder, counters.get("OVERFLOW_SEG", 0)):
        failures.append("frame completed by the idle flush: " + fault)

    if extra is not None:
        extra(dict(setup=setup, folder=folder, events=events, frames=frames, received=received,
                   counters=counters, polls=polls, windows=windows, poll_symbol=poll_symbol),
              failures, notes)
    print("returns to search before a lock: %d over %d locks and %.2f frame lengths of search "
          "with timing lock" % (seen_total, len(windows), search_total), flush=True)
    for note in notes:
        print("note: %s" % note)
    for failure in failures:
        print("  %s" % failure)
    if failures:
        prefix = "%s: " % setup["case"] if named else ""
        return toplib.fail("%s%d checks failed" % (prefix, len(failures)))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
