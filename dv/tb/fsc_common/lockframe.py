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
