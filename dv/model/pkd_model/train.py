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
TRAIN_WINDOWS = 96000
TEST_WINDOWS = 4000
TRAIN_SEED = 11
TEST_SEED = 12
EPOCHS = 60
BATCH = 256
RATE = 1e-2
# Quantization-aware fine-tuning through the bank's integer forward pass
FINE_EPOCHS = 30
FINE_RATE = 3e-4
FINE_SEED = 13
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
        self._backward(out - target, x, h1, s1, h2, s2, rate, self.weights)

    def integer_layer(self, index):
        """INT8 weights [N, K], row scales, shift and biases of one layer as the bank holds it."""
        return quantize_rows(self.weights[index], self.biases[index])

    def integer_table(self):
        """Base and slope bytes of the bank's 64 activation entries."""
        base = np.clip(np.round(self.knots[:64]), -128, 127).astype(np.int64)
        slope = np.clip(np.round(self.knots[1:65]) - base, -128, 127).astype(np.int64)
        return base, slope

    def _integer_table(self, v):
        """Table output of INT8 inputs as the post-processing computes it, and the STE state."""
        base, slope = self.integer_table()
        entry = (v + 128) >> 2
        raw = base[entry] + ((slope[entry] * (v & 3)) >> 2)
        inside = (raw >= -128) & (raw <= 127)
        return np.clip(raw, -128, 127), (entry, (v & 3) / 4.0, slope[entry] / 4.0 * inside)

    def _integer_layer(self, x, index, table):
        weights, scale, shift, bias_i, bias_q = self.integer_layer(index)
        acc = x @ weights.T
        real, real_in = requantize(acc.real, bias_i, scale, shift)
        imag, imag_in = requantize(acc.imag, bias_q, scale, shift)
        if not table:
            return real + 1j * imag, (real_in, imag_in)
        real, (entry_r, frac_r, slope_r) = self._integer_table(real)
        imag, (entry_i, frac_i, slope_i) = self._integer_table(imag)
        return real + 1j * imag, ((entry_r, frac_r, slope_r * real_in),
                                  (entry_i, frac_i, slope_i * imag_in))

    def integer_forward(self, x):
        """Outputs of the bank network, bit-exact to network.forward of quantize(self)."""
        h1, s1 = self._integer_layer(x, 0, True)
        h2, s2 = self._integer_layer(h1, 1, True)
        out, inside = self._integer_layer(h2, 2, False)
        return out, (x, h1, s1, h2, s2, inside)

    def fine_step(self, x, target, rate):
        """One Adam step through the integer forward pass.

        Rounding passes the gradient straight through, saturation stops it, and the table
        passes the slope of its entry. The gradient reaches the float weights by the effective
        weights of the quantized layers.
        """
        out, (x, h1, s1, h2, s2, inside) = self.integer_forward(x)
        error = (out - target).real * inside[0] + 1j * (out - target).imag * inside[1]
        effective = []
        for index in range(len(self.weights)):
            weights, scale, shift, _, _ = self.integer_layer(index)
            effective.append(weights * (scale / float(1 << shift))[:, None])
        self._backward(error, x, h1, s1, h2, s2, rate, effective)

    def _backward(self, error, x, h1, s1, h2, s2, rate, weights):
        grad = 2.0 * error / len(x)
        knot_grad = np.zeros_like(self.knots)
        g3 = grad.T @ h2.conj()
        b3 = grad.sum(axis=0)
        grad = self._table_back(grad @ weights[2].conj(), s2, knot_grad)
        g2 = grad.T @ h1.conj()
        b2 = grad.sum(axis=0)
        grad = self._table_back(grad @ weights[1].conj(), s1, knot_grad)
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

    def restart(self):
        """Clear the Adam moments before a new phase of training."""
        self.moments = [[np.zeros_like(p), np.zeros_like(p)] for p in self.params]
        self.steps = 0


def requantize(acc, bias, scale, shift):
    """Bias, per-row scale and shift with round half to even and saturation, on [windows, rows].

    Also returns where the result was not saturated.
    """
    product = (np.round(acc).astype(np.int64) + bias) * scale
    low = product >> shift
    rest = product - (low << shift)
    half = 1 << (shift - 1)
    value = low + ((rest > half) | ((rest == half) & (low & 1 == 1)))
    return np.clip(value, -128, 127), (value >= -128) & (value <= 127)


def quantize_rows(weights, bias):
    """INT8 weights with a scale per row and one shift, and the biases in accumulator units.

    Each row uses the whole weight range, and the shift is the largest that keeps every scale in
    16 bits.
    """
    peak = np.maximum(np.abs(weights.real), np.abs(weights.imag)).max(axis=1)
    peak = np.maximum(peak, 1e-6 * max(peak.max(), 1e-12))
    gain = network.WEIGHT_MAX / peak
    integer = np.round(weights.real * gain[:, None]) + 1j * np.round(weights.imag * gain[:, None])
    shift = network.SHIFT_MAX
    while shift > 1 and np.max(np.round((1 << shift) / gain)) > network.SCALE_MAX:
        shift -= 1
    scale = np.round((1 << shift) / gain).astype(np.int64)
    units = (1 << shift) / np.maximum(scale, 1)
    bias_i = np.round(bias.real * units).astype(np.int64)
    bias_q = np.round(bias.imag * units).astype(np.int64)
    return integer, scale, shift, bias_i, bias_q


def activation_table(knots):
    """The bank's 64 entries from the knots, base and slope bytes over each run of four inputs."""
    table = np.zeros(64, np.int64)
    for entry in range(64):
        base = int(np.clip(np.round(knots[entry]), -128, 127))
        slope = int(np.clip(np.round(knots[entry + 1]) - base, -128, 127))
        table[entry] = (base & 0xFF) | ((slope & 0xFF) << 8)
    return table


def _layer(weights, bias, act):
    integer, scale, shift, bias_i, bias_q = quantize_rows(weights, bias)
    return network.Layer(weights=integer, bias_i=bias_i, bias_q=bias_q, scale=scale, shift=shift,
                         act=act)


def quantize(model):
    """INT8 bank network of the model."""
    acts = (pp.ACT_TABLE, pp.ACT_TABLE, pp.ACT_NONE)
    layers = [_layer(w, b, a) for w, b, a in zip(model.weights, model.biases, acts)]
    return network.Network(layers=layers, table=activation_table(model.knots))


def linear_bank(inputs, targets):
    """One-layer least-squares equalizer, quantized with the same per-row scales."""
    weights = network.fit_linear(inputs, targets)
    return network.Network(layers=[_layer(weights, np.zeros(len(weights), complex),
                                          pp.ACT_NONE)])


def train(channel, log=print):
    """Float training, then quantization-aware fine-tuning, both from fixed seeds."""
    rng = np.random.default_rng(TRAIN_SEED)
    inputs, targets, _ = amp.chain_windows(TRAIN_WINDOWS, channel, TRAIN_SEED)
    log("[train] %d windows through the transponder and the chain model" % len(inputs), flush=True)
    model = Model(inputs, targets)
    for epoch in range(EPOCHS):
        rate = RATE * 0.5 * (1.0 + np.cos(np.pi * epoch / EPOCHS))
        order = rng.permutation(len(inputs))
        for start in range(0, len(inputs), BATCH):
            pick = order[start:start + BATCH]
            model.step(inputs[pick], targets[pick], rate)
        if epoch % 10 == 9:
            log("[train] epoch %d: float EVM %.2f dB"
                % (epoch + 1, amp.evm_db(model.forward(inputs)[0], targets)), flush=True)
    log("[train] INT8 EVM before fine-tuning %.2f dB"
        % amp.evm_db(model.integer_forward(inputs)[0], targets), flush=True)

    # Fine-tune through the integer forward pass of the bank
    rng = np.random.default_rng(FINE_SEED)
    model.restart()
    for epoch in range(FINE_EPOCHS):
        rate = FINE_RATE * 0.5 * (1.0 + np.cos(np.pi * epoch / FINE_EPOCHS))
        order = rng.permutation(len(inputs))
        for start in range(0, len(inputs), BATCH):
            pick = order[start:start + BATCH]
            model.fine_step(inputs[pick], targets[pick], rate)
        if epoch % 10 == 9:
            log("[train] fine-tuning epoch %d: INT8 EVM %.2f dB"
                % (epoch + 1, amp.evm_db(model.integer_forward(inputs)[0], targets)), flush=True)

    # Check the fine-tuning forward pass against the bank model
    neural = quantize(model)
    sample = inputs[:256]
    if not np.array_equal(network.forward(neural, sample), model.integer_forward(sample)[0]):
        raise RuntimeError("the fine-tuning forward pass differs from the bank network")
    return neural, linear_bank(inputs, targets)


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
