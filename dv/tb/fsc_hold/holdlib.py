"""Timed item streams and the coverage check of the frame unit's loop hold decisions.

The bench stands in for the chain: the front end passes LANES samples a clock, symbol k is centred
on front-end sample CENTRE0 + k * SAMPLES, its items reach the unit LATENCY clocks after its last
sample, and the timing position of each clock's first on-time item is given with the decimation map
of no halfband stage (front-end index = filter output index - 64).
"""

import os

import numpy as np

SAMPLES = 8
CENTRE0 = 64
LATENCY = 200
MF_CENTRE = 64
REF_HOLD_BIT = 30
REF_GUARD_LSB = 24
# Allowed shortfall of the hold against the guard at either end, in symbols
TOLERANCE = 0.25


def hold_words(words, guard):
    words = list(words)
    words[4] |= 1 << REF_HOLD_BIT
    words[5] |= guard << REF_GUARD_LSB
    return words


def write_words(path, words):
    with open(path, "w") as handle:
        handle.write("".join("%08x\n" % word for word in words))


def write_timed(out, stream, lanes, burst_period=0, samples=SAMPLES, latency=LATENCY):
    """stim.txt and at.txt, every item sent once it is ready and, with a burst period, only in
    bursts that start every burst_period clocks."""
    total = len(stream.i)
    symbol = np.cumsum([0] + [0 if m else 1 for m in stream.mid[:-1]])
    ready = [int(np.ceil((CENTRE0 + (k + 0.5) * samples) / lanes)) + latency for k in symbol]
    stim, at = [], []
    index = 0
    clock = 0
    bursting = False
    while index < total:
        if burst_period:
            if clock % burst_period == 0:
                bursting = True
            limit = index
            while bursting and limit < total and ready[limit] <= clock:
                limit += 1
        else:
            limit = index
            while limit < total and ready[limit] <= clock:
                limit += 1
        stop = min(index + lanes, limit)
        if burst_period and stop == index:
            bursting = False
        op = 0
        for j in range(index, stop):
            op |= stream.ops.get(j, 0)
        fields, first = [], None
        for j in range(index, stop):
            flag = stream.tag[j] | (stream.mid[j] << 1) | (stream.slip[j] << 2)
            fields.append("%x %x %x" % (stream.i[j] & 0xFFFF, stream.q[j] & 0xFFFF, flag))
            if first is None and not stream.mid[j]:
                first = j
        fields += ["0 0 0"] * (lanes - len(fields))
        stim.append(" ".join(["%x %x" % (op, stop - index)] + fields))
        centre = CENTRE0 + symbol[first] * samples if first is not None else 0
        at.append("%x %x" % (((centre + MF_CENTRE) << 8) & 0xFFFFFF, clock & 0xFFFF))
        index = stop
        clock += 1
    with open(os.path.join(out, "stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(out, "at.txt"), "w") as handle:
        handle.write("\n".join(at) + "\n")
    starts = [int(symbol[j]) for j in range(total)
              if not stream.mid[j] and stream.pos[j] == 0 and stream.frame[j] >= 0]
    np.save(os.path.join(out, "frame_starts.npy"), np.array(list(enumerate(starts))))
    print("wrote %d clocks of %d items%s" % (
        clock, total, ", in bursts every %d clocks" % burst_period if burst_period else ""),
        flush=True)


def ranges(fmt, guard):
    """Held symbol ranges of a frame, guard included, in frame positions."""
    head = fmt.uw_len + 4 * fmt.hdr_rep
    out = [(-guard, head + guard)]
    start = head + fmt.pilot_spacing
    while fmt.pilot_len and start < fmt.frame_len:
        out.append((start - guard, min(start + fmt.pilot_len, fmt.frame_len) + guard))
        start += fmt.pilot_len + fmt.pilot_spacing
    return out


def expected(out, layouts, guard, samples=SAMPLES):
    """Sample intervals of the held ranges of every frame, with the frame each belongs to.

    layouts maps a frame to its format, the format of the highest frame number not above it.
    """
    starts = [tuple(row) for row in np.load(os.path.join(out, "frame_starts.npy"))]
    # The frames before the first and after the last are held as their neighbours, because the unit
    # predicts them from the flywheel
    last = layouts[max(layouts)]
    starts = ([(-1, starts[0][1] - layouts[0].frame_len)] + starts +
              [(starts[-1][0] + 1, starts[-1][1] + last.frame_len)])
    result = []
    for frame, first in starts:
        fmt = layouts[max([f for f in layouts if f <= frame] or [0])]
        for low, high in ranges(fmt, guard):
            result.append((int(frame), CENTRE0 + (first + low - 0.5) * samples,
                           CENTRE0 + (first + high - 0.5) * samples))
    return merge(result)


def merge(intervals):
    """Overlapping intervals joined, each kept with the frame of its first part."""
    joined = []
    for frame, low, high in sorted(intervals, key=lambda item: item[1]):
        if joined and low <= joined[-1][2]:
            joined[-1] = (joined[-1][0], joined[-1][1], max(high, joined[-1][2]))
        else:
            joined.append((frame, low, high))
    return joined


def held_runs(out, lanes):
    """Decided groups from hold.txt (front-end count, group, hold, then any layout columns),
    as runs of held front-end samples and the clock of each decision."""
    rows = np.loadtxt(os.path.join(out, "hold.txt"), dtype=np.int64, ndmin=2)
    # Unwrap the 16-bit front-end count
    rows[:, 0] += 65536 * np.cumsum(np.concatenate([[0], np.diff(rows[:, 0]) < 0]))
    decided = {}
    for clock, row in enumerate(rows):
        count, group, hold = int(row[0]), int(row[1]), int(row[2])
        full = count + ((group - count) & 0xFF)
        decided[full] = (bool(hold), clock)
    groups = sorted(decided)
    runs = []
    for g in groups:
        if decided[g][0]:
            if runs and runs[-1][1] == g:
                runs[-1][1] = g + 1
            else:
                runs.append([g, g + 1])
    return [(a * lanes, b * lanes) for a, b in runs], decided, rows


def within(run, low, high, lanes, samples, widen):
    """True when a held run holds every sample whose symbol lies more than TOLERANCE inside the range
    and starts and ends no further out than the group and widening allow."""
    must_start = np.ceil(low + TOLERANCE * samples)
    must_end = np.ceil(high - TOLERANCE * samples)
    may_start = np.floor(low - (widen + TOLERANCE) * samples) - lanes
    may_end = np.ceil(high + TOLERANCE * samples) + lanes
    return may_start <= run[0] <= must_start and must_end <= run[1] <= may_end


def measure(intervals, runs, lanes, skip=(), samples=SAMPLES):
    """Margins of every interval between the first and last run, and the failures."""
    failures = []
    starts, ends = [], []
    if not runs:
        return ["no group was held"], starts, ends
    first, last = runs[0][0], runs[-1][1]
    widen = lanes // 2 + lanes / samples
    for frame, low, high in intervals:
        if low < first or high > last or (frame, low) in skip:
            continue
        cover = [r for r in runs if r[1] > low and r[0] < high]
        if len(cover) != 1:
            failures.append("frame %d range %.1f to %.1f held in %d runs" % (
                frame, low / samples, high / samples, len(cover)))
            continue
        start = (low - cover[0][0]) / samples
        end = (cover[0][1] - high) / samples
        starts.append(start)
        ends.append(end)
        if not within(cover[0], low, high, lanes, samples, widen):
            failures.append("frame %d range %.1f to %.1f: starts %.2f early, ends %.2f late" % (
                frame, low / samples, high / samples, start, end))
    for run in runs[1:-1]:
        if not any(run[1] > low and run[0] < high for _, low, high in intervals):
            failures.append("held run %.1f to %.1f covers no range" % (
                run[0] / samples, run[1] / samples))
    return failures, starts, ends
