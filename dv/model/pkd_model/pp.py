"""Post-processing model"""

import numpy as np

ACT_NONE = 0
ACT_RELU = 1
ACT_TABLE = 2
WRITE_OFFSET = 10


def requantize(acc, bias, scale, shift):
    """Bias, scale, shift with round half to even, saturate to INT8."""
    acc = np.asarray(acc, dtype=object)
    s = acc + int(bias)
    p = s * int(scale)
    out = []
    for value in np.ravel(p):
        value = int(value)
        if shift == 0:
            t = value
        else:
            q = value >> shift
            rest = value - (q << shift)
            half = 1 << (shift - 1)
            t = q + 1 if rest > half or (rest == half and q & 1) else q
        out.append(max(-128, min(127, t)))
    return np.array(out, dtype=np.int64).reshape(np.shape(acc))


def table_entry(table, index):
    entry = int(table[index])
    base = entry & 0xFF
    slope = (entry >> 8) & 0xFF
    base -= 256 * (base > 127)
    slope -= 256 * (slope > 127)
    return base, slope


def activate(y, code, table=None):
    y = np.asarray(y, dtype=np.int64)
    if code == ACT_RELU:
        return np.maximum(y, 0)
    if code == ACT_TABLE:
        out = []
        for value in np.ravel(y):
            base, slope = table_entry(table, (int(value) + 128) >> 2)
            out.append(max(-128, min(127, base + ((slope * (int(value) & 3)) >> 2))))
        return np.array(out, dtype=np.int64).reshape(y.shape)
    return y


def row(acc_i, acc_q, bias_i, bias_q, scale, shift, code, table=None):
    """One drained row, every window, to complex INT8."""
    real = activate(requantize(acc_i, bias_i, scale, shift), code, table)
    imag = activate(requantize(acc_q, bias_q, scale, shift), code, table)
    return real + 1j * imag


def beats(symbols, windows, count, lanes):
    """Read order of a closed batch: (window, first symbol, items) per beat."""
    out = []
    for window in range(windows):
        for first in range(0, count, lanes):
            out.append((window, first, min(lanes, count - first)))
    return out
