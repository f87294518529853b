"""Linear equalizer network, least-squares fit and bank image"""

import dataclasses
import os

import numpy as np

from . import mxe, pp

MAGIC = 0x31424B50
IMAGE_BEATS = 1280
BEAT_BYTES = 16
BEAT_W = 128
WEIGHT_BEAT = 256
PARAM_BEAT = 16
TABLE_BEAT = 8
ROWS = 32
MAX_LAYERS = 4
MAX_K = 64
MAX_N = 32
WEIGHT_MAX = 127
SCALE_MAX = (1 << 16) - 1
SHIFT_MAX = 31


@dataclasses.dataclass
class Layer:
    """One layer: complex INT8 weights [N, K] and per-row parameters."""
    weights: np.ndarray
    bias_i: np.ndarray
    bias_q: np.ndarray
    scale: np.ndarray
    shift: int
    act: int = pp.ACT_NONE
    first: int = 0

    @property
    def k(self):
        return self.weights.shape[1]

    @property
    def n(self):
        return self.weights.shape[0]


@dataclasses.dataclass
class Network:
    layers: list
    table: np.ndarray = dataclasses.field(default_factory=lambda: np.zeros(64, np.int64))


# Least-squares fit

def fit_linear(inputs, targets, ridge=1e-3):
    """Complex matrix W [N, K] minimizing |inputs @ W.T - targets|^2.

    inputs is [M, K] complex, targets [M, N] complex. A small ridge term
    relative to the input power keeps unused taps near zero.
    """
    x = np.asarray(inputs, dtype=complex)
    y = np.asarray(targets, dtype=complex)
    power = np.mean(np.abs(x) ** 2)
    k = x.shape[1]
    gram = x.conj().T @ x + ridge * power * len(x) * np.eye(k)
    cross = x.conj().T @ y
    return np.linalg.solve(gram, cross).T


def quantize_layer(weights, first=0):
    """INT8 weights, unit scale factor and shift for a float layer.

    The integer layer gives y = round((W_int x) * scale / 2^shift), which
    approximates weights @ x for INT8 x.
    """
    w = np.asarray(weights, dtype=complex)
    peak = max(np.max(np.abs(w.real)), np.max(np.abs(w.imag)), 1e-12)
    gain = WEIGHT_MAX / peak
    w_int = np.round(w.real * gain) + 1j * np.round(w.imag * gain)
    shift = SHIFT_MAX
    while shift > 0 and round((1 << shift) / gain) > SCALE_MAX:
        shift -= 1
    scale = int(round((1 << shift) / gain))
    n = w.shape[0]
    return Layer(weights=w_int, bias_i=np.zeros(n, np.int64), bias_q=np.zeros(n, np.int64),
                 scale=np.full(n, scale, np.int64), shift=shift, first=first)


def linear_network(inputs, targets, ridge=1e-3):
    """One-layer network fitted to INT8 windows and INT8 targets."""
    return Network(layers=[quantize_layer(fit_linear(inputs, targets, ridge))])


# Integer forward pass, engine then post-processing

def forward(network, windows):
    """Outputs [windows, N] complex INT8 of the network for INT8 windows [windows, K1]."""
    acts = np.asarray(windows)
    for layer in network.layers:
        rows = np.zeros((layer.k, ROWS), dtype=complex)
        rows[:, :layer.n] = layer.weights.T
        real, imag = mxe.dot(rows, acts.T)
        out = np.zeros((layer.n, acts.shape[0]), dtype=complex)
        for r in range(layer.n):
            out[r] = pp.row(real[r], imag[r], layer.bias_i[r], layer.bias_q[r], layer.scale[r],
                            layer.shift, layer.act, network.table)
        acts = out.T
    return acts


def float_forward(weights, windows):
    return np.asarray(windows) @ np.asarray(weights).T


# Bank image

def _byte(value):
    return int(value) & 0xFF


def image(network):
    """The 1,280 beats of a bank image as 128-bit integers."""
    layers = network.layers
    if not 1 <= len(layers) <= MAX_LAYERS:
        raise ValueError("1 to 4 layers")
    beats = [0] * IMAGE_BEATS
    beats[0] = MAGIC | (len(layers) << 32)
    first = 0
    for index, layer in enumerate(layers):
        if not (1 <= layer.k <= MAX_K and 1 <= layer.n <= MAX_N):
            raise ValueError("layer %d is %d x %d" % (index, layer.n, layer.k))
        layer.first = first
        beats[1 + index] = (layer.k | (layer.n << 8) | (layer.act << 16) | (layer.shift << 24)
                            | (first << 32))
        for r in range(layer.n):
            beats[PARAM_BEAT + ROWS * index + r] = (
                (int(layer.bias_i[r]) & 0xFFFFFFFF) | ((int(layer.bias_q[r]) & 0xFFFFFFFF) << 32)
                | ((int(layer.scale[r]) & 0xFFFF) << 64))
        for k in range(layer.k):
            word = 0
            for r in range(layer.n):
                weight = layer.weights[r, k]
                word |= (_byte(weight.real) | (_byte(weight.imag) << 8)) << (16 * r)
            for part in range(4):
                beats[WEIGHT_BEAT + 4 * (first + k) + part] = (word >> (BEAT_W * part)) & ((1 << BEAT_W) - 1)
        first += layer.k
    for entry in range(64):
        beats[TABLE_BEAT + entry // 8] |= (int(network.table[entry]) & 0xFFFF) << (16 * (entry % 8))
    if first > (IMAGE_BEATS - WEIGHT_BEAT) // 4:
        raise ValueError("weights do not fit the bank")
    return beats


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def parse_image(beats):
    """Network from a bank image, the inverse of image()."""
    if beats[0] & 0xFFFFFFFF != MAGIC:
        raise ValueError("bad magic number")
    count = (beats[0] >> 32) & 7
    layers = []
    for index in range(count):
        desc = beats[1 + index]
        k, n = desc & 0x7F, (desc >> 8) & 0x3F
        act, shift, first = (desc >> 16) & 3, (desc >> 24) & 0x1F, (desc >> 32) & 0xFF
        weights = np.zeros((n, k), dtype=complex)
        for step in range(k):
            word = 0
            for part in range(4):
                word |= beats[WEIGHT_BEAT + 4 * (first + step) + part] << (BEAT_W * part)
            for r in range(n):
                cell = (word >> (16 * r)) & 0xFFFF
                weights[r, step] = _signed(cell, 8) + 1j * _signed(cell >> 8, 8)
        params = [beats[PARAM_BEAT + ROWS * index + r] for r in range(n)]
        layers.append(Layer(weights=weights,
                            bias_i=np.array([_signed(p, 32) for p in params], np.int64),
                            bias_q=np.array([_signed(p >> 32, 32) for p in params], np.int64),
                            scale=np.array([(p >> 64) & 0xFFFF for p in params], np.int64),
                            shift=shift, act=act, first=first))
    table = np.array([(beats[TABLE_BEAT + e // 8] >> (16 * (e % 8))) & 0xFFFF for e in range(64)],
                     np.int64)
    return Network(layers=layers, table=table)


def write_memfile(path, beats, base):
    """Write beats as a $readmemh file of 128-bit words, @ lines in beat addresses."""
    if base % 64:
        raise ValueError("bank image base must be 64-byte aligned")
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "a") as handle:
        handle.write("@%x\n" % (base // BEAT_BYTES))
        for beat in beats:
            handle.write("%032x\n" % beat)


def read_memfile(path):
    """Beat address to word map of a memory file."""
    memory = {}
    address = 0
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line.startswith("@"):
                address = int(line[1:], 16)
            else:
                memory[address] = int(line, 16)
                address += 1
    return memory


def _unit_layer(n, k, taps, unit=64):
    """Layer whose row r copies input taps[r] exactly (weight 64, shift 6)."""
    weights = np.zeros((n, k), dtype=complex)
    for row, tap in enumerate(taps):
        weights[row, tap] = unit
    shift = int(np.log2(unit))
    return Layer(weights=weights, bias_i=np.zeros(n, np.int64), bias_q=np.zeros(n, np.int64),
                 scale=np.ones(n, np.int64), shift=shift)


def reference_network(gain, k1=48, lead=8, step=16, hidden=32):
    """Three layers of K1, hidden, hidden and STEP outputs that pass the on-time samples through.

    Layer 1 row r takes the on-time sample of output symbol r (rows below STEP) or the midpoint of
    symbol r - STEP, times the complex factor 1 / gain, so an input of gain times a symbol leaves as
    the symbol at unit amplitude (64). Layers 2 and 3 copy their inputs unchanged.
    """
    factor = 64.0 / complex(gain)
    weight = WEIGHT_MAX * np.exp(1j * np.angle(factor))
    weight = np.round(weight.real) + 1j * np.round(weight.imag)
    magnitude = abs(factor) / abs(weight)
    shift = SHIFT_MAX
    while shift > 0 and round(magnitude * (1 << shift)) > SCALE_MAX:
        shift -= 1
    scale = int(round(magnitude * (1 << shift)))
    first = np.zeros((hidden, k1), dtype=complex)
    for row in range(hidden):
        symbol = row % step
        tap = lead + 2 * symbol + (row >= step)
        if tap < k1:
            first[row, tap] = weight
    layer1 = Layer(weights=first, bias_i=np.zeros(hidden, np.int64),
                   bias_q=np.zeros(hidden, np.int64), scale=np.full(hidden, scale, np.int64),
                   shift=shift)
    layer2 = _unit_layer(hidden, hidden, range(hidden))
    layer3 = _unit_layer(step, hidden, range(step))
    return Network(layers=[layer1, layer2, layer3])
