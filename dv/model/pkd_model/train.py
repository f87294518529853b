"""Training of the reference equalizer and its linear fallback through the transponder model"""

import argparse
import os
import sys
import time

import numpy as np

from . import amp, network, pp

K1 = 48
HIDDEN = 32
STEP = 16
INPUT_BACKOFF_DB = 2.0
TRAIN_WINDOWS = 16000
TEST_WINDOWS = 4000
TRAIN_SEED = 11
TEST_SEED = 12
EPOCHS = 100
BATCH = 256
RATE = 1e-2
# Output level of the per-symbol estimates in the hidden layers, relative to the targets
HIDDEN_GAIN = 1.2
# Rotations of each symbol's estimate in the two hidden layers, in quarter turns
FIRST_ROTATIONS = (0.0, 0.5)
SECOND_ROTATIONS = (0.25, 0.75)
TABLE_LOW = -128
KNOTS = 66


class Model:
    """Float network in INT8 units with the bank's piecewise-linear table in both hidden layers.

    The weights start at the least-squares linear equalizer. Each hidden layer carries every output
    symbol's estimate at two rotations, so the split-complex table acts on each symbol along four
    directions in all, and the table itself starts as the identity and is trained with the weights.
    """

    def __init__(self, inputs, targets):
        linear = network.fit_linear(inputs, targets)
        first = np.exp(0.5j * np.pi * np.array(FIRST_ROTATIONS))
        second = np.exp(0.5j * np.pi * np.array(SECOND_ROTATIONS))
        back = np.concatenate([np.conj(r) * np.eye(STEP) / len(first) for r in first], axis=1)
        self.weights = [np.concatenate([r * linear * HIDDEN_GAIN for r in first]),
                        np.concatenate([r * back for r in second]),
                        np.concatenate([np.conj(r) * np.eye(STEP) / (HIDDEN_GAIN * len(second))
                                        for r in second], axis=1).astype(complex)]
        self.biases = [np.zeros(HIDDEN, complex), np.zeros(HIDDEN, complex), np.zeros(STEP, complex)]
        self.knots = (TABLE_LOW + 4.0 * np.arange(KNOTS)).clip(-128, 127)
        self.params = self.weights + self.biases + [self.knots]
        self.moments = [[np.zeros_like(p), np.zeros_like(p)] for p in self.params]
        self.steps = 0

    def table(self, u):
        """Table output, and what the backward pass needs, for real pre-activations in INT8 units."""
        inside = (u > TABLE_LOW) & (u < TABLE_LOW + 4 * (KNOTS - 1))
        clipped = np.clip(u, TABLE_LOW, TABLE_LOW + 4 * (KNOTS - 1) - 1e-6)
        entry = np.floor((clipped - TABLE_LOW) / 4).astype(int)
        frac = (clipped - TABLE_LOW) / 4 - entry
        low, high = self.knots[entry], self.knots[entry + 1]
        return low + (high - low) * frac, (entry, frac, (high - low) / 4 * inside)

    def layer(self, x, index):
        u = x @ self.weights[index].T + self.biases[index]
        real, real_state = self.table(u.real)
        imag, imag_state = self.table(u.imag)
        return real + 1j * imag, (real_state, imag_state)

    def forward(self, x):
        h1, s1 = self.layer(x, 0)
        h2, s2 = self.layer(h1, 1)
        return h2 @ self.weights[2].T + self.biases[2], (x, h1, s1, h2, s2)

    def _table_back(self, grad, states, knot_grad):
        parts = []
        for part, (entry, frac, slope) in zip((grad.real, grad.imag), states):
            np.add.at(knot_grad, entry.ravel(), (part * (1 - frac)).ravel())
            np.add.at(knot_grad, entry.ravel() + 1, (part * frac).ravel())
            parts.append(part * slope)
        return parts[0] + 1j * parts[1]

    def step(self, x, target, rate):
        """One Adam step of complex backpropagation on the mean squared output error."""
        out, (x, h1, s1, h2, s2) = self.forward(x)
        grad = 2.0 * (out - target) / len(x)
        knot_grad = np.zeros_like(self.knots)
        g3 = grad.T @ h2.conj()
        b3 = grad.sum(axis=0)
        grad = self._table_back(grad @ self.weights[2].conj(), s2, knot_grad)
        g2 = grad.T @ h1.conj()
        b2 = grad.sum(axis=0)
        grad = self._table_back(grad @ self.weights[1].conj(), s1, knot_grad)
        g1 = grad.T @ x.conj()
        b1 = grad.sum(axis=0)
        self.steps += 1
        for param, g, moment in zip(self.params, [g1, g2, g3, b1, b2, b3, knot_grad], self.moments):
            moment[0] = 0.9 * moment[0] + 0.1 * g
            if np.iscomplexobj(param):
                moment[1] = 0.999 * moment[1] + 0.001 * (g.real ** 2 + 1j * g.imag ** 2)
                first = moment[0] / (1 - 0.9 ** self.steps)
                second = moment[1] / (1 - 0.999 ** self.steps)
                # Scale each matrix's step to its own size, because the layers differ by orders
                size = max(np.mean(np.abs(param)), 1e-3)
                param -= rate * size * (first.real / (np.sqrt(second.real) + 1e-12)
                                        + 1j * first.imag / (np.sqrt(second.imag) + 1e-12))
            else:
                moment[1] = 0.999 * moment[1] + 0.001 * g ** 2
                first = moment[0] / (1 - 0.9 ** self.steps)
                second = moment[1] / (1 - 0.999 ** self.steps)
                param -= rate * 100.0 * first / (np.sqrt(second) + 1e-12)
                np.clip(param, -128, 127, out=param)


def activation_table(knots):
    """The bank's 64 entries from the knots, base and slope bytes over each run of four inputs."""
    table = np.zeros(64, np.int64)
    for entry in range(64):
        base = int(np.clip(np.round(knots[entry]), -128, 127))
        slope = int(np.clip(np.round(knots[entry + 1]) - base, -128, 127))
        table[entry] = (base & 0xFF) | ((slope & 0xFF) << 8)
    return table


def _quantized(weights, bias, act):
    layer = network.quantize_layer(weights)
    gain = (1 << layer.shift) / layer.scale[0]
    layer.bias_i = np.round(bias.real * gain).astype(np.int64)
    layer.bias_q = np.round(bias.imag * gain).astype(np.int64)
    layer.act = act
    return layer


def quantize(model):
    """INT8 bank network of the float model."""
    acts = (pp.ACT_TABLE, pp.ACT_TABLE, pp.ACT_NONE)
    layers = [_quantized(w, b, a) for w, b, a in zip(model.weights, model.biases, acts)]
    return network.Network(layers=layers, table=activation_table(model.knots))


def train(channel, log=print):
    rng = np.random.default_rng(TRAIN_SEED)
    inputs, targets, _ = amp.chain_windows(TRAIN_WINDOWS, channel, TRAIN_SEED)
    model = Model(inputs, targets)
    for epoch in range(EPOCHS):
        rate = RATE * 0.5 * (1.0 + np.cos(np.pi * epoch / EPOCHS))
        order = rng.permutation(len(inputs))
        for start in range(0, len(inputs), BATCH):
            pick = order[start:start + BATCH]
            model.step(inputs[pick], targets[pick], rate)
        if epoch % 20 == 19:
            log("[train] epoch %d: float EVM %.2f dB" % (epoch + 1,
                                                         amp.evm_db(model.forward(inputs)[0], targets)),
                flush=True)
    return quantize(model), network.linear_network(inputs, targets)


def evaluate(neural, linear, channel):
    """INT8 EVM of both banks on the data symbols of windows the training never saw."""
    inputs, targets, data = amp.chain_windows(TEST_WINDOWS, channel, TEST_SEED)
    return (amp.evm_db(network.forward(neural, inputs)[data], targets[data]),
            amp.evm_db(network.forward(linear, inputs)[data], targets[data]))


def channel():
    return amp.Transponder(input_backoff_db=INPUT_BACKOFF_DB)


def write(path, net, title):
    with open(path, "w") as handle:
        handle.write("// Generated by dv/model/pkd_model/train.py (%s), do not edit\n" % title)
    network.write_memfile(path, network.image(net), 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for neural.hex and linear.hex")
    args = parser.parse_args()
    began = time.time()
    neural, linear = train(channel())
    evm_neural, evm_linear = evaluate(neural, linear, channel())
    print("[train] INT8 EVM on test windows: neural %.2f dB, linear %.2f dB, difference %.2f dB, %.0f s"
          % (evm_neural, evm_linear, evm_linear - evm_neural, time.time() - began))
    os.makedirs(args.out, exist_ok=True)
    write(os.path.join(args.out, "neural.hex"), neural, "reference network 48/32/32/16")
    write(os.path.join(args.out, "linear.hex"), linear, "linear fallback 48 x 16")
    return 0


if __name__ == "__main__":
    sys.exit(main())
