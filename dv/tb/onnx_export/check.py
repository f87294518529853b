#!/usr/bin/env python3
"""Networks in onnxruntime against the model's integer forward pass."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from pkd_model import network, pp, qlinear  # noqa: E402

WINDOWS = 4096


def random_layer(rng, k, n, act, shift):
    weights = rng.integers(-127, 128, (n, k)) + 1j * rng.integers(-127, 128, (n, k))
    return network.Layer(weights=weights,
                         bias_i=rng.integers(-(1 << 15), 1 << 15, n),
                         bias_q=rng.integers(-(1 << 15), 1 << 15, n),
                         scale=rng.integers(1, 1 << 16, n), shift=shift, act=act)


def random_table(rng):
    base = rng.integers(-128, 128, 64) & 0xFF
    slope = rng.integers(-128, 128, 64) & 0xFF
    return (base | (slope << 8)).astype(np.int64)


def reference(rng):
    """48 inputs, layers of 32, 32 and 16, ReLU then the table then none."""
    return network.Network(layers=[random_layer(rng, 48, 32, pp.ACT_RELU, 27),
                                   random_layer(rng, 32, 32, pp.ACT_TABLE, 26),
                                   random_layer(rng, 32, 16, pp.ACT_NONE, 25)],
                           table=random_table(rng))


def maximum(rng):
    """Four layers of the largest sizes, 64 inputs and 32 outputs each."""
    acts = [pp.ACT_TABLE, pp.ACT_RELU, pp.ACT_NONE, pp.ACT_TABLE]
    return network.Network(layers=[random_layer(rng, 64 if index == 0 else 32, 32, act, 26)
                                   for index, act in enumerate(acts)],
                           table=random_table(rng))


def fallback(rng):
    """One 48 x 16 layer fitted by least squares to on-time samples."""
    windows = rng.integers(-100, 101, (2048, 48)) + 1j * rng.integers(-100, 101, (2048, 48))
    targets = windows[:, 8:40:2]
    return network.linear_network(windows, targets)


def ties_layer(rng):
    """Small shift and scale 1, so half-way results and saturation occur often."""
    layer = random_layer(rng, 16, 8, pp.ACT_NONE, 2)
    layer.weights = rng.integers(-3, 4, (8, 16)) + 1j * rng.integers(-3, 4, (8, 16))
    layer.scale = np.ones(8, np.int64)
    layer.bias_i = rng.integers(-4, 5, 8)
    layer.bias_q = rng.integers(-4, 5, 8)
    return network.Network(layers=[layer])


def windows_for(rng, k):
    full = rng.integers(-128, 128, (WINDOWS, k)) + 1j * rng.integers(-128, 128, (WINDOWS, k))
    small = rng.integers(-12, 13, (WINDOWS, k)) + 1j * rng.integers(-12, 13, (WINDOWS, k))
    return np.concatenate([full, small])


def half_way_count(net, windows):
    layer = net.layers[0]
    acc = windows @ layer.weights.T
    value = (acc.real + layer.bias_i[None, :]) * layer.scale[None, :]
    return int(np.count_nonzero((value.astype(np.int64) & ((1 << layer.shift) - 1))
                                == (1 << (layer.shift - 1))))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cases = [("reference", reference(rng)), ("fallback", fallback(rng)),
             ("maximum", maximum(rng)), ("ties", ties_layer(rng))]
    trained = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests",
                           "cases", "equalizer")
    for bank in ("neural", "linear"):
        path = os.path.join(trained, bank + ".hex")
        if os.path.exists(path):
            beats = network.read_memfile(path)
            base = min(beats)
            cases.append(("trained " + bank, network.parse_image(
                [beats.get(base + b, 0) for b in range(network.IMAGE_BEATS)])))
    failed = 0
    for name, net in cases:
        windows = windows_for(rng, net.layers[0].k)
        peak = qlinear.exact_bound(net, windows)
        if peak >= qlinear.EXACT_LIMIT:
            print("[onnx] %s: |acc + bias| * scale reaches %d, past the float64 limit" % (name, peak))
            failed += 1
            continue
        expected = network.forward(net, windows)
        seen = qlinear.run(qlinear.build(net), windows)
        wrong = int(np.count_nonzero(expected != seen))
        saturated = int(np.count_nonzero((np.abs(expected.real) >= 127) | (np.abs(expected.imag) >= 127)))
        print("[onnx] %s: %d layers, %d windows, %d outputs, %d saturated, %d half-way in layer 0, "
              "%d differ" % (name, len(net.layers), len(windows), expected.size, saturated,
                             half_way_count(net, windows), wrong), flush=True)
        if wrong:
            index = np.argwhere(expected != seen)[0]
            print("[onnx] %s: first difference at window %d output %d, model %s, onnxruntime %s"
                  % (name, index[0], index[1], expected[tuple(index)], seen[tuple(index)]))
            failed += 1
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
