"""Fixed-point helpers"""

import numpy as np

ROUND_FLOOR = "floor"
ROUND_ZERO = "zero"
ROUND_HALF_UP = "half_up"
ROUND_HALF_AWAY = "half_away"
ROUND_HALF_EVEN = "half_even"

ROUNDING_MODES = (ROUND_FLOOR, ROUND_ZERO, ROUND_HALF_UP, ROUND_HALF_AWAY,
                  ROUND_HALF_EVEN)


def _as_int(value):
    array = np.asarray(value)
    if array.dtype.kind not in "iub":
        raise TypeError("fixed-point helpers take integers, got %s" % array.dtype)
    return array.astype(np.int64)


def _like(result, value):
    if np.ndim(value) == 0 and not isinstance(value, np.ndarray):
        return int(result)
    return result


def int_min(bits):
    return -(1 << (bits - 1))


def int_max(bits):
    return (1 << (bits - 1)) - 1


def wrap(value, bits):
    """Two's-complement wrap to a signed word of the given width."""
    data = _as_int(value)
    mask = (1 << bits) - 1
    data = data & mask
    data = np.where(data >= (1 << (bits - 1)), data - (1 << bits), data)
    return _like(data, value)


def wrap_unsigned(value, bits):
    data = _as_int(value) & ((1 << bits) - 1)
    return _like(data, value)


def saturate(value, bits):
    """Clamp to the signed range of the given width."""
    data = np.clip(_as_int(value), int_min(bits), int_max(bits))
    return _like(data, value)


def saturate_symmetric(value, bits):
    """Clamp to the symmetric range, so the most negative code never appears."""
    limit = int_max(bits)
    data = np.clip(_as_int(value), -limit, limit)
    return _like(data, value)


def saturate_unsigned(value, bits):
    data = np.clip(_as_int(value), 0, (1 << bits) - 1)
    return _like(data, value)


def shift_right(value, shift, mode=ROUND_FLOOR):
    """Arithmetic right shift by a constant with the given rounding."""
    data = _as_int(value)
    if shift < 0:
        raise ValueError("negative shift")
    if shift == 0:
        return _like(data, value)
    floor = data >> shift
    remainder = data - (floor << shift)
    half = 1 << (shift - 1)
    if mode == ROUND_FLOOR:
        result = floor
    elif mode == ROUND_ZERO:
        result = np.where((data < 0) & (remainder != 0), floor + 1, floor)
    elif mode == ROUND_HALF_UP:
        result = (data + half) >> shift
    elif mode == ROUND_HALF_AWAY:
        up = (remainder > half) | ((remainder == half) & (data >= 0))
        result = np.where(up, floor + 1, floor)
    elif mode == ROUND_HALF_EVEN:
        up = (remainder > half) | ((remainder == half) & ((floor & 1) == 1))
        result = np.where(up, floor + 1, floor)
    else:
        raise ValueError("unknown rounding mode %r" % mode)
    return _like(result, value)


def requantize(value, shift, bits, mode=ROUND_HALF_EVEN):
    """Shift with rounding, then saturate to a signed word."""
    return saturate(shift_right(value, shift, mode), bits)


def to_unsigned(value, bits):
    """Bit pattern of a signed word, for vector files."""
    return wrap_unsigned(value, bits)


def from_unsigned(value, bits):
    return wrap(value, bits)


def pack_lanes(values, bits):
    """Pack a sequence of signed words into one integer, element 0 lowest."""
    word = 0
    for index, item in enumerate(values):
        word |= (int(item) & ((1 << bits) - 1)) << (bits * index)
    return word


def unpack_lanes(word, bits, count):
    return [wrap((int(word) >> (bits * index)) & ((1 << bits) - 1), bits)
            for index in range(count)]


def hex_digits(bits):
    return (bits + 3) // 4


def to_hex(value, bits):
    return "%0*x" % (hex_digits(bits), int(value) & ((1 << bits) - 1))


def clog2(value):
    """Ceiling log2, as Verilog's $clog2 (0 for 0 and 1)."""
    result = 0
    while (1 << result) < value:
        result += 1
    return result


def cnt_width(lanes):
    return max(1, clog2(lanes + 1))
