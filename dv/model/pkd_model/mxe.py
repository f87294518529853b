"""Matrix engine model"""

import numpy as np

ACC_W = 32
READ_LATENCY = 2
SHADOW_LOAD = 5
DRAIN_HEADER = 3
DRAIN_DATA = 6
PP_WRITE = 11

# Job descriptor fields (bit, width)
JOB_FIELDS = {
    "SLOT": (0, 1), "LAYER": (1, 2), "BANK": (3, 1), "K": (4, 7), "N": (11, 6),
    "SRC_HID": (17, 1), "SRC_BUF": (18, 1), "DST_BUF": (19, 1), "LAST": (20, 1),
    "CLOSE": (21, 1), "WCNT": (22, 5), "WMASK": (27, 16), "WBASE": (43, 8),
}
JOB_W = 51


def pack_job(**fields):
    word = 0
    for name, value in fields.items():
        lsb, width = JOB_FIELDS[name]
        assert 0 <= value < (1 << width), name
        word |= value << lsb
    return word


def job_field(word, name):
    lsb, width = JOB_FIELDS[name]
    return (word >> lsb) & ((1 << width) - 1)


def three_mult(a, b, c, d):
    """Product (a + jb)(c + jd) the way each PE forms it."""
    p1 = a * (c + d)
    p2 = d * (a + b)
    p3 = c * (b - a)
    return p1 - p2, p1 + p3


def dot(weights, acts):
    """Accumulators of one job.

    weights is a complex integer array [K, ROWS], acts [K, COLS]. Returns the
    real and imaginary 32-bit accumulators [ROWS, COLS].
    """
    w = np.asarray(weights)
    x = np.asarray(acts)
    a = w.real.astype(np.int64)
    b = w.imag.astype(np.int64)
    c = x.real.astype(np.int64)
    d = x.imag.astype(np.int64)
    real = a.T @ c - b.T @ d
    imag = a.T @ d + b.T @ c
    bound = 1 << (ACC_W - 1)
    assert np.all(np.abs(real) < bound) and np.all(np.abs(imag) < bound)
    return real, imag


def first_step(taken, previous_last, previous_rows, steps):
    """Clock of a job's first step from its take clock and the job before it."""
    first = taken + 2
    if previous_last is not None:
        first = max(first, previous_last + 1, previous_last + previous_rows - steps + 1)
    return first


def schedule(jobs):
    """Step and drain clocks for jobs given as (taken, K, N)."""
    out = []
    last = rows = None
    for taken, steps, count in jobs:
        first = first_step(taken, last, rows, steps)
        last = first + steps - 1
        out.append({"first": first, "last": last,
                    "headers": [last + DRAIN_HEADER + r for r in range(count)],
                    "drained": first + steps + count + 4,
                    "written": first + steps + count + PP_WRITE})
        rows = count
    return out


def bound(steps, count):
    """Clocks from the take by an idle engine to the last post-processing write."""
    return steps + count + 13


def pack_complex(values, part_w=8):
    """Complex INT8 vector to the 16-bit-per-item word, real part in the low byte."""
    word = 0
    mask = (1 << part_w) - 1
    for index, value in enumerate(values):
        word |= ((int(value.real) & mask) | ((int(value.imag) & mask) << part_w)) << (16 * index)
    return word
