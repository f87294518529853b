"""Checks of the frame in which lock is declared after the fine frequency stage."""

import numpy as np

CHUNK = 32
# Loop frequency bound of the fine frequency stage, in turns per pilot period, and data chunk phase
FREQ_BOUND_TURNS = 1.0 / 16
CHUNK_BOUND_DEG = 30.0

TYPE_DATA = 3
FINE_BIT = 4


def fine_trace(events):
    """Clocks at which the FINE status bit changed, with its new value."""
    trace = []
    value = 0
    for cycle, name, v in events:
        if name == "stat" and bool(v[0] & FINE_BIT) != bool(value):
            value = v[0] & FINE_BIT
            trace.append((cycle, int(bool(value))))
    return trace


def fine_at(trace, cycle):
    value = 0
    for when, v in trace:
        if when > cycle:
            break
        value = v
    return value


def chunk_phases(res, truth, pick):
    y = (res["i"][pick] + 1j * res["q"][pick]) * np.conj(truth["sym"][pick])
    count = len(y) // CHUNK
    sums = y[:count * CHUNK].reshape(count, CHUNK).sum(axis=1)
    return np.degrees(np.angle(sums))


def fine_checks(label, res, truth, events, lock_frame, last_frame, freq, per, until=1 << 62,
                strict=True):
    """Failures of one lock: FINE still set when the lock frame leaves, an erased data symbol or a
    loop frequency beyond its bound from that frame to last_frame, and when strict is set, a failed
    segment bound or a data chunk phase beyond its bound. Events are judged up to the clock
    until."""
    failures = []
    frames = truth["frame"][:len(res["cycle"])]
    start = np.nonzero((frames == lock_frame) & (truth["pos"][:len(frames)] == 0))[0]
    if len(start) == 0:
        return ["%s: frame %d did not leave the unit" % (label, lock_frame)]
    first = int(start[0])
    begin = int(res["cycle"][first])
    trace = fine_trace(events)
    falls = [c for c, v in trace if v == 0 and c <= begin]
    late = [c for c, v in trace if c > begin and c < until]
    if fine_at(trace, begin) or late:
        failures.append("%s: FINE set when frame %d leaves the unit or later (changes at clocks %s)"
                        % (label, lock_frame, [c for c, _ in trace][-4:]))
    else:
        fall = falls[-1] if falls else None
        where = ""
        if fall is not None:
            k = int(np.searchsorted(res["cycle"], fall))
            if k < len(frames):
                where = " as frame %d position %d leaves" % (frames[k], truth["pos"][k])
        print("%s: FINE fell at clock %s%s, %s clocks before frame %d leaves"
              % (label, fall, where, None if fall is None else begin - fall, lock_frame),
              flush=True)

    # Every data symbol of the lock frame and the frames after it leaves unerased
    keep = ((frames >= lock_frame) & (frames <= last_frame)
            & (truth["kind"][:len(frames)] == TYPE_DATA) & (truth["mid"][:len(frames)] == 0))
    pick = np.nonzero(keep)[0]
    erased = int(np.count_nonzero(res["tag"][pick]))
    unlocked = int(np.count_nonzero(res["lock"][pick] == 0))
    first_frame = (int(frames[pick[np.nonzero(res["tag"][pick])[0][0]]])
                   if erased else None)
    print("%s: frames %d to %d, %d of %d data symbols erased, %d unlocked"
          % (label, lock_frame, last_frame, erased, len(pick), unlocked), flush=True)
    if erased:
        failures.append("%s: %d data symbols of frames %d to %d erased, the first in frame %d"
                        % (label, erased, lock_frame, last_frame, first_frame))

    # Every segment entry of the lock frame and the frames after it has no failed bound. The
    # entries are told by the unit's frame number, which the descriptor of each item carries.
    number = int(res["dtab"][first]) & 0xFFFF
    closes = [(c, v) for c, name, v in events
              if name == "segclose" and c < until and ((v[1] - number) & 0xFFFF) < 0x8000]
    bad = [c for c, v in closes if v[5]]
    if not strict:
        print("%s: %d of %d segment entries closed from frame %d on with a failed bound, not judged"
              % (label, len(bad), len(closes), lock_frame), flush=True)
    elif bad:
        failures.append("%s: %d of %d segment entries closed from frame %d on with a failed bound, "
                        "the first at clock %d" % (label, len(bad), len(closes), lock_frame, bad[0]))

    # Loop frequency and data chunk phase from the lock frame on
    omegas = np.array([v[1] for c, name, v in events if name == "loop" and begin <= c < until])
    if len(omegas) == 0:
        failures.append("%s: no loop update from frame %d on" % (label, lock_frame))
        return failures
    error = float(np.max(np.abs(omegas / 2.0 ** 32 - freq)) * per)
    phases = chunk_phases(res, truth, pick)
    peak = float(np.max(np.abs(phases))) if len(phases) else 0.0
    print("%s: loop frequency error up to %.4f turn per pilot period (bound %.4f), data chunk "
          "phase up to %.1f degrees (%s)"
          % (label, error, FREQ_BOUND_TURNS, peak,
             "bound %.0f" % CHUNK_BOUND_DEG if strict else "not judged"), flush=True)
    if error > FREQ_BOUND_TURNS:
        failures.append("%s: loop frequency %.4f turn per pilot period off" % (label, error))
    if strict and peak > CHUNK_BOUND_DEG:
        failures.append("%s: data chunk phase %.1f degrees" % (label, peak))
    return failures


# The phase that the rotator applied to an item is read from its input and output, whose rounding
# and the 16-bit phase of each item allow a few 2^-16 turn
LAND_TOL_TURNS = 4.0 / 65536
TYPE_PILOT = 2
# Reset SEG_THRESH in degrees
SEG_THRESH_DEG = 0x0C00 * 360.0 / 65536


def _turns(z):
    return np.angle(z) / (2 * np.pi)


def _wrap(x):
    return (x + 0.5) % 1.0 - 0.5


def pilot_blocks(truth, count, frame):
    """Item indices of the on-time symbols of each pilot block of a frame."""
    pick = np.nonzero((truth["frame"][:count] == frame) & (truth["kind"][:count] == TYPE_PILOT)
                      & (truth["mid"][:count] == 0))[0]
    if len(pick) == 0:
        return []
    return np.split(pick, np.nonzero(np.diff(pick) > 2)[0] + 1)


def freq_at(events, cycle):
    """Loop frequency that the FREQ status shows at a clock, in turns per symbol."""
    value = 0
    for when, name, v in events:
        if when > cycle:
            break
        if name == "stat":
            value = v[1] - (1 << 32) if v[1] >= 1 << 31 else v[1]
    return value / 2.0 ** 32


def landing_check(label, res, truth, events, lock_frame, frame_len, pilot_len):
    """Failures of the landing of the second fine step, which completes at the last complete pilot
    block of the frame before the lock frame. The unique word and header of the lock frame must be
    derotated with the completing block's applied centre phase plus its measured angle, advanced at
    the loop frequency after the step, when both phase steps of the block came before the hold of
    that word. That word then updates the loop. Otherwise the word leaves the loop alone, and the
    same rule holds at the first pilot block of the lock frame. Only the completing block's own
    loop update may lie between it and the items judged."""
    count = len(res["cycle"])
    before = [b for b in pilot_blocks(truth, count, lock_frame - 1) if len(b) == pilot_len]
    after = pilot_blocks(truth, count, lock_frame)
    word = np.nonzero((truth["frame"][:count] == lock_frame) & (truth["kind"][:count] < TYPE_PILOT)
                      & (truth["mid"][:count] == 0))[0]
    if not before or not after or len(word) == 0:
        return ["%s: no complete pilot block in frame %d or no unique word or pilot block in "
                "frame %d" % (label, lock_frame - 1, lock_frame)]
    block = before[-1]
    applied = _turns((truth["in_i"][:count] + 1j * truth["in_q"][:count])
                     * np.conj(res["i"] + 1j * res["q"]))
    symbol = truth["frame"][:count] * frame_len + truth["pos"][:count]
    start = int(res["cycle"][block[-1]])
    phases = applied[block]
    centre_phase = float(np.mean(phases[0] + _wrap(phases - phases[0])))
    centre = float(np.mean(symbol[block]))
    angle = float(_turns(np.sum(res["i"][block] + 1j * res["q"][block])))
    old = freq_at(events, start)
    results = []
    for name, first in (("unique word", word), ("first pilot block", after[0])):
        end = int(res["cycle"][first[0]])
        updates = [c for c, kind, _ in events if kind == "loop" and start < c < end]
        new = freq_at(events, end)
        residual = _wrap(applied[first] - (centre_phase + angle + new * (symbol[first] - centre)))
        tol = abs(new - old) + LAND_TOL_TURNS
        results.append((name, len(updates), float(np.mean(residual)),
                        float(np.max(np.abs(residual))), tol, new - old))
    landed = results[0][3] <= results[0][4]
    name, updates, off, peak, tol, step = results[0] if landed else results[1]
    print("%s: second step %+.3e turn per symbol, %s of frame %d derotated %+.6f turn "
          "(%+.2f symbols of the step) off the completing block's phase at the new frequency, "
          "tolerance %.6f" % (label, step, name, lock_frame, off, off / step if step else 0.0, tol),
          flush=True)
    if updates != 1:
        return ["%s: %d loop updates between the completing block and the %s of frame %d, "
                "expected only the completing block's own" % (label, updates, name, lock_frame)]
    if landed and results[1][1] != 2:
        return ["%s: the unique word of frame %d was derotated with the landed phase but gave no "
                "loop update" % (label, lock_frame)]
    if peak > tol:
        return ["%s: %s of frame %d derotated %.6f turn off the landing rule"
                % (label, name, lock_frame, off)]
    return []


def lock_block_checks(label, res, truth, events, lock_frame, strict=True):
    """Failures of the lock frame at the carrier check of the data segments: the phase error of its
    first pilot block beyond the reset SEG_THRESH or a failed bound in its segment entry. When
    strict is not set they are only reported. Returns the failures and the phase error in
    degrees."""
    count = len(res["cycle"])
    blocks = pilot_blocks(truth, count, lock_frame)
    if not blocks:
        return ["%s: no pilot block in frame %d" % (label, lock_frame)], None
    first = blocks[0]
    error = float(np.degrees(np.angle(np.sum((res["i"][first] + 1j * res["q"][first])
                                             * np.conj(truth["sym"][first])))))
    start = np.nonzero((truth["frame"][:count] == lock_frame) & (truth["pos"][:count] == 0))[0]
    number = int(res["dtab"][start[0]]) & 0xFFFF
    closes = [v for _, name, v in events if name == "segclose" and v[1] == number]
    bad = [v for v in closes if v[5]]
    print("%s: first pilot block of frame %d %+.1f degrees off (SEG_THRESH %.1f), its segment "
          "entry %s%s" % (label, lock_frame, error, SEG_THRESH_DEG,
                          "not closed" if not closes else
                          "failed from bound %d" % bad[0][3] if bad else "clean",
                          "" if strict else ", not judged"), flush=True)
    failures = []
    if not closes:
        failures.append("%s: the segment entry of frame %d did not close" % (label, lock_frame))
    if strict and bad:
        failures.append("%s: frame %d erased from segment bound %d" % (label, lock_frame,
                                                                      bad[0][3]))
    if strict and abs(error) > SEG_THRESH_DEG:
        failures.append("%s: first pilot block of frame %d %.1f degrees off" % (label, lock_frame,
                                                                               error))
    return failures, error
