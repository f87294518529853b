"""Scratchpad and loader model"""

import dataclasses

import numpy as np

MAGIC = 0x31424B50
BEATS = 1280
BEAT_BYTES = 16
BEAT_MASK = (1 << 128) - 1
HEADER_BEAT = 0
DESC_BEAT = 1
TABLE_BEAT = 8
ROW_BEAT = 16
WEIGHT_BEAT = 256
WORDS = 256
LAYERS_MAX = 4
ROWS_MAX = 32
TABLE_N = 64
BURST_BOUNDARY = 256
PAGE = 4096
ALIGN = 64

# LOAD_RESULT codes
RESULT_NONE = 0
RESULT_DONE = 1
RESULT_READ_ERROR = 2
RESULT_BAD_MAGIC = 3
RESULT_BAD_LAYERS = 4
RESULT_REFUSED_PRIMARY = 5
RESULT_REFUSED_BUSY = 6

ACT_NONE = 0
ACT_RELU = 1
ACT_TABLE = 2


@dataclasses.dataclass
class LayerImage:
    """One layer as the image holds it: INT8 weights [K, ROWS] and row parameters."""
    k: int
    n: int
    act: int
    shift: int
    first: int
    weights: np.ndarray
    bias_i: list
    bias_q: list
    scale: list


@dataclasses.dataclass
class BankImage:
    layers: list
    table: list
    count: int = None
    magic: int = MAGIC

    @property
    def layer_count(self):
        return len(self.layers) if self.count is None else self.count


def _field(value, lsb, width):
    return (int(value) & ((1 << width) - 1)) << lsb


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def descriptor(layer):
    """Bits 39 to 0 of a layer descriptor beat."""
    return (_field(layer.k, 0, 7) | _field(layer.n, 8, 6) | _field(layer.act, 16, 2)
            | _field(layer.shift, 24, 5) | _field(layer.first, 32, 8))


def write(image):
    """The 1,280 beats of a bank image as 128-bit integers."""
    beats = [0] * BEATS
    beats[HEADER_BEAT] = (image.magic & 0xFFFFFFFF) | _field(image.layer_count, 32, 3)
    for index, layer in enumerate(image.layers):
        beats[DESC_BEAT + index] = descriptor(layer)
        for r in range(min(layer.n, ROWS_MAX)):
            beats[ROW_BEAT + ROWS_MAX * index + r] = (
                _field(layer.bias_i[r], 0, 32) | _field(layer.bias_q[r], 32, 32)
                | _field(layer.scale[r], 64, 16))
        for k in range(layer.k):
            word = 0
            for r in range(min(layer.n, ROWS_MAX)):
                cell = layer.weights[k][r]
                word |= (_field(int(cell.real), 0, 8) | _field(int(cell.imag), 8, 8)) << (16 * r)
            address = (layer.first + k) % WORDS
            for part in range(4):
                beats[WEIGHT_BEAT + 4 * address + part] = (word >> (128 * part)) & BEAT_MASK
    for entry in range(TABLE_N):
        beats[TABLE_BEAT + entry // 8] |= _field(image.table[entry], 16 * (entry % 8), 16)
    return beats


def weight_word(beats, address):
    """512-bit weight word ``address`` of an image."""
    word = 0
    for part in range(4):
        word |= beats[WEIGHT_BEAT + 4 * address + part] << (128 * part)
    return word


def parse(beats):
    """Bank image from its beats, the inverse of write()."""
    count = (beats[HEADER_BEAT] >> 32) & 7
    layers = []
    for index in range(min(count, LAYERS_MAX)):
        desc = beats[DESC_BEAT + index]
        k, n = desc & 0x7F, (desc >> 8) & 0x3F
        act, shift, first = (desc >> 16) & 3, (desc >> 24) & 0x1F, (desc >> 32) & 0xFF
        weights = np.zeros((k, ROWS_MAX), dtype=complex)
        for step in range(k):
            word = weight_word(beats, (first + step) % WORDS)
            for r in range(ROWS_MAX):
                cell = (word >> (16 * r)) & 0xFFFF
                weights[step, r] = _signed(cell, 8) + 1j * _signed(cell >> 8, 8)
        rows = [beats[ROW_BEAT + ROWS_MAX * index + r] for r in range(ROWS_MAX)]
        layers.append(LayerImage(k=k, n=n, act=act, shift=shift, first=first, weights=weights,
                                 bias_i=[_signed(p, 32) for p in rows],
                                 bias_q=[_signed(p >> 32, 32) for p in rows],
                                 scale=[(p >> 64) & 0xFFFF for p in rows]))
    table = [(beats[TABLE_BEAT + e // 8] >> (16 * (e % 8))) & 0xFFFF for e in range(TABLE_N)]
    return BankImage(layers=layers, table=table, count=count,
                     magic=beats[HEADER_BEAT] & 0xFFFFFFFF)


def check(beats, k1, step, rows=ROWS_MAX, read_error=False):
    """LOAD_RESULT of a completed load of these beats."""
    if read_error:
        return RESULT_READ_ERROR
    if beats[HEADER_BEAT] & 0xFFFFFFFF != MAGIC:
        return RESULT_BAD_MAGIC
    count = (beats[HEADER_BEAT] >> 32) & 7
    if not 1 <= count <= LAYERS_MAX:
        return RESULT_BAD_LAYERS
    previous_n = None
    for index in range(count):
        desc = beats[DESC_BEAT + index]
        k, n, first = desc & 0x7F, (desc >> 8) & 0x3F, (desc >> 32) & 0xFF
        if not 1 <= k <= 64 or not 1 <= n <= rows or first + k > WORDS:
            return RESULT_BAD_LAYERS
        if index == 0 and k != k1:
            return RESULT_BAD_LAYERS
        if index > 0 and k != previous_n:
            return RESULT_BAD_LAYERS
        previous_n = n
    if previous_n != step:
        return RESULT_BAD_LAYERS
    return RESULT_DONE


def request_result(bank, primary, busy):
    """Immediate outcome of a load request, or None when it is accepted."""
    if busy:
        return RESULT_REFUSED_BUSY
    if bank == primary:
        return RESULT_REFUSED_PRIMARY
    return None


def bursts(base, beats=BEATS):
    """INCR bursts (address, beat count) of a load, each ending at a 256-byte boundary."""
    if base % ALIGN:
        raise ValueError("image base must be 64-byte aligned")
    out = []
    address = base
    end = base + beats * BEAT_BYTES
    while address < end:
        stop = min(end, (address // BURST_BOUNDARY + 1) * BURST_BOUNDARY)
        count = (stop - address) // BEAT_BYTES
        assert address // PAGE == (stop - 1) // PAGE
        assert 1 <= count <= 16
        out.append((address, count))
        address = stop
    return out


def error_burst(burst_list, beat):
    """Index of the burst that holds image beat ``beat``."""
    seen = 0
    for index, (_, count) in enumerate(burst_list):
        if beat < seen + count:
            return index
        seen += count
    raise ValueError("beat outside the image")


def random_image(rng, k1, step, layers=1, hidden=(32, 32, 32), act=None):
    """Valid image with random weights, parameters and table for the given geometry."""
    counts = [k1] + list(hidden[:layers - 1]) + [step]
    out = []
    first = 0
    for index in range(layers):
        k, n = counts[index], counts[index + 1]
        weights = np.zeros((k, ROWS_MAX), dtype=complex)
        weights[:, :n] = (rng.integers(-127, 128, (k, n)) + 1j * rng.integers(-127, 128, (k, n)))
        out.append(LayerImage(k=k, n=n, act=int(rng.integers(0, 3)) if act is None else act,
                              shift=int(rng.integers(0, 32)), first=first, weights=weights,
                              bias_i=[int(v) for v in rng.integers(-2**31, 2**31, ROWS_MAX)],
                              bias_q=[int(v) for v in rng.integers(-2**31, 2**31, ROWS_MAX)],
                              scale=[int(v) for v in rng.integers(0, 1 << 16, ROWS_MAX)]))
        first += k
    table = [int(v) for v in rng.integers(0, 1 << 16, TABLE_N)]
    return BankImage(layers=out, table=table)


def to_network(image):
    """Network of the integer forward model (pkd_model.network) for a valid image."""
    from . import network
    layers = []
    for layer in image.layers:
        layers.append(network.Layer(weights=np.asarray(layer.weights)[:, :layer.n].T.copy(),
                                    bias_i=np.array(layer.bias_i[:layer.n], np.int64),
                                    bias_q=np.array(layer.bias_q[:layer.n], np.int64),
                                    scale=np.array(layer.scale[:layer.n], np.int64),
                                    shift=layer.shift, act=layer.act, first=layer.first))
    return network.Network(layers=layers, table=np.array(image.table, np.int64))


def memfile_lines(beats, base):
    """$readmemh lines placing an image at a byte address, one 128-bit beat per line."""
    lines = ["@%x" % (base // BEAT_BYTES)]
    lines += ["%032x" % beat for beat in beats]
    return lines
