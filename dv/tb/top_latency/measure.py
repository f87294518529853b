"""Read the latency probe's log against the waveform of the top-level latency test."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import fsc as frame_model  # noqa: E402

TYPE_DATA = 3
GUARD_PRE = 32
BLOCK = 128
STEP = 16
COLS = {1: 4, 4: 16}
# Segments after a window's own that it waits for, at K1 48 and LEAD 8
READY_AHEAD = 1


def load(out):
    """The test's settings and the probe's events, by event letter."""
    with open(os.path.join(out, "setup.json")) as handle:
        setup = json.load(handle)
    events = {}
    with open(os.path.join(out, "probe.txt")) as handle:
        for line in handle:
            words = line.split()
            # The third field of a beat (tuser) and of a control write (value) is hexadecimal
            hex_field = 3 if words[0] in ("B", "C") else None
            events.setdefault(words[0], []).append(
                [int(w, 16) if k == hex_field else int(w) for k, w in enumerate(words[1:], 1)])
    return setup, events


def measure(out):
    """Every latency the test states, as a dictionary of lists and values."""
    setup, ev = load(out)
    lanes, sps, frame_len = setup["lanes"], setup["sps"], setup["frame_len"]
    lead = setup["lead"]
    first = ev["A"][0][0]
    result = {"lanes": lanes, "setup": setup}

    def arrival(sample):
        """Clock in which the ADC group holding file sample 'sample' is taken."""
        return first + int(np.floor(sample)) // lanes

    def symbol_sample(k):
        return k * sps

    # Frame starts on the frame unit output, in lock or tentative, and their frames of the file
    starts = []
    for clock, items, lock, groups in ev.get("P", []):
        frame = int(np.floor((groups * lanes / sps - lead) / frame_len))
        starts.append((clock, frame, lock))
    locked = [(c, f) for c, f, lock in starts if lock]
    result["fsc_out"] = [c - arrival(symbol_sample(lead + f * frame_len)) for c, f in locked]

    # Frame unit delay from the item counts at its input and output
    str_at = {}
    for clock, count in ev.get("s", []):
        str_at[count] = clock
    delays = set()
    for clock, count, _, _ in ev.get("f", []):
        if count in str_at:
            delays.add(clock - str_at[count])
    result["fsc_delay"] = sorted(delays)
    delay = min(delays)

    # Flywheel frame starts against the arrival of symbol 0 at the frame unit input
    wraps = [c for c, _ in ev.get("G", [])]
    gaps = []
    for clock, frame in locked:
        entry = clock - delay
        after = [w - entry for w in wraps if -4 <= w - entry <= 200]
        if after:
            gaps.append(min(after))
    result["frame_start"] = gaps
    result["frame_start_adc"] = [min(w for w in wraps if w >= c - 30) - arrival(
        symbol_sample(lead + f * frame_len)) for c, f in locked if wraps[-1] >= c - 30]

    # Window assignment against the arrival of the sample that makes the window ready. The episode
    # begins on the tentative frame, whose early windows wait for the rise of fsc_lock, so every
    # assignment is also given after that rise.
    fall = min([c for c, _, v in ev.get("L", []) if v == 0] + [10 ** 12])
    rise = min([c for c, _, v in ev.get("L", []) if v == 1] + [10 ** 12])
    episode = lead + locked[0][1] * frame_len
    assign = []
    for clock, groups, window, primary in ev.get("W", []):
        if clock >= fall:
            break
        ready = episode + STEP * (window + READY_AHEAD + 1) - 1
        assign.append((clock, clock - arrival(symbol_sample(ready + 0.5)), clock - rise))
    result["assign_all"] = assign
    result["first_tentative"] = [lock for _, _, lock in starts if lock][:1] == [2]

    # Swap: first window on the new primary against the write strobe
    swap = [c for c, _ in ev.get("D", [])]
    windows = [w for w in ev.get("W", []) if w[0] < fall]
    if swap:
        strobe = swap[-1]
        before = [w for w in windows if w[0] <= strobe]
        after = [w for w in windows if w[0] > strobe]
        result["swap_strobe"] = strobe
        result["swap"] = dict(strobe=strobe, last_old=before[-1][0] - strobe if before else None,
                              old_primary=before[-1][3] if before else None,
                              first_new=after[0][0] - strobe if after else None,
                              new_primary=after[0][3] if after else None)

    # Injected steps: the marked symbol's ADC sample against the control strobe
    marks = []
    for clock, groups, value in ev.get("C", []):
        if not value & 6:
            continue
        code = 1 if value & 2 else 2
        later = [q for q in ev.get("Q", []) if q[0] > clock and q[2] == code]
        kmarks = [k for k in ev.get("K", []) if k[0] > clock and k[2] == code]
        if not later:
            continue
        q = later[0]
        # The marked item leaves the frame unit with its frame position, one frame unit latency
        # after its ADC sample arrived
        seen = q[0] - int(np.median(result["fsc_out"]))
        candidates = [lead + f * frame_len + q[4] for f in range(setup["frames"])]
        k = min(candidates, key=lambda s: abs(arrival(symbol_sample(s)) - seen))
        marks.append(dict(code=code, strobe=clock, str_out=kmarks[0][0] - clock if kmarks else None,
                          symbol_arrival=arrival(symbol_sample(k)) - clock, position=q[4]))
    result["marks"] = marks

    # Idle flush: the tail frame's first erased data symbol against the rule
    beats = ev.get("B", [])
    frames = []
    for clock, groups, user, last in beats:
        if (user >> (2 * lanes)) & 1:
            frames.append([])
        if not frames:
            continue
        for slot in range(lanes):
            if (user >> slot) & 1:
                frames[-1].append((user >> (lanes + slot)) & 1)
    tail = frames[-1]
    layout = np.array(setup["layout"])
    data = np.flatnonzero(layout == TYPE_DATA)
    first_erased = int(data[tail.index(1)]) if 1 in tail else None
    samples = setup["samples"]
    stages = setup["stages"]
    blocks = ((samples >> stages) // BLOCK) * BLOCK
    # Last strobe instant that leaves timing recovery, in ADC samples
    strobe_end = (1 << stages) * (blocks - 66) - 6 * ((1 << stages) - 1) - GUARD_PRE
    k = episode
    while (k + 1 + 0.5) * sps < strobe_end:
        k += 1
    formed = k - episode + 1
    ready = max(formed // STEP - READY_AHEAD, 0)
    kept = (ready // COLS[lanes]) * COLS[lanes] * STEP
    predicted = kept % frame_len
    # The loss of lock fails the first bound not wholly formed, which erases the segment before it
    if frame_model.layout_check_on(layout, lanes):
        first_unformed = formed % frame_len if formed % frame_len else frame_len
        predicted = min(predicted, frame_model.unjudged_segment_start(layout, first_unformed))
    stop = first + samples // lanes
    rises = [c for c, _, v in ev.get("I", []) if v == 1 and c > stop]
    falls = [c for c, _, v in ev.get("L", []) if v == 0 and c > stop]
    result["flush"] = dict(idle_rise=rises[0] - stop if rises else None,
                           lock_fall=falls[0] - stop if falls else None, samples=samples, formed=formed, ready_windows=ready, kept=kept,
                           predicted_position=predicted, first_erased_position=first_erased,
                           tail_symbols=len(tail), last_formed_position=(formed - 1) % frame_len)

    # Output stall: overflow and erased frames against the end of the longest tready-low run
    if setup["stall"]:
        runs = ev.get("H", [])
        start, end = max(runs, key=lambda r: r[1] - r[0])
        drops = [o for o in ev.get("O", [])]
        # The last frame is the one the idle flush completes at the end of the file
        checked = fec_frames(out)[:-1]
        erased_frames = [f for f, n in checked if n]
        stall_frame = int(np.floor((start - first) * lanes / sps - lead) / frame_len)
        later = [f for f, n in checked if f > stall_frame]
        clean = [f for f, n in checked if f > max(erased_frames, default=-1)]
        result["stall"] = dict(
            start=start, end=end, length=end - start, segments=sum(o[2] for o in drops),
            first_drop=drops[0][0] - start if drops else None,
            last_drop=drops[-1][0] - end if drops else None,
            erased_frames=erased_frames, stall_frame=stall_frame,
            first_clean_after=min(clean) if clean else None,
            first_clean_arrival=(arrival(symbol_sample(lead + min(clean) * frame_len)) - end
                                 if clean else None),
            last_erased_arrival=(arrival(symbol_sample(lead + max(erased_frames) * frame_len)) - end
                                 if erased_frames else None),
            frames_after=later)
    return result


def fec_frames(out):
    """Frame index and erased count of every frame the FEC model matched, in order."""
    frames = []
    with open(os.path.join(out, "run.log")) as handle:
        for line in handle:
            if line.startswith("[fec] frame ") and " symbols, " in line:
                words = line.replace(":", "").split()
                frames.append((int(words[2]), int(words[5])))
    return frames


if __name__ == "__main__":
    import sys
    out = measure(sys.argv[1])
    for key, value in out.items():
        if key == "setup":
            continue
        if isinstance(value, list) and value and not isinstance(value[0], dict):
            print(key, "min", min(value), "max", max(value), "n", len(value))
        else:
            print(key, value)
