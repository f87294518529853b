#!/usr/bin/env python3
"""EVM of the committed equalizer banks on 32APSK through the transponder model."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from pkd_model import amp, network, train  # noqa: E402

TARGET_DB = 2.0
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                     "equalizer")


def load(name):
    beats = network.read_memfile(os.path.join(CASES, name + ".hex"))
    return network.parse_image([beats.get(b, 0) for b in range(network.IMAGE_BEATS)])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, default=1)
    parser.add_argument("--seed", type=int, default=train.TEST_SEED)
    args = parser.parse_args()
    neural, linear = load("neural"), load("linear")
    geometry = [(layer.k, layer.n) for layer in neural.layers]
    print("[eq] neural bank layers %s, linear bank layers %s"
          % (geometry, [(layer.k, layer.n) for layer in linear.layers]), flush=True)
    inputs, targets, data = amp.chain_windows(train.TEST_WINDOWS, train.channel(), args.seed)
    evm_neural = amp.evm_db(network.forward(neural, inputs)[data], targets[data])
    evm_linear = amp.evm_db(network.forward(linear, inputs)[data], targets[data])
    gain = evm_linear - evm_neural
    print("[eq] 32APSK frames, input back-off %.1f dB, %d windows through the chain model: EVM "
          "neural %.2f dB, linear %.2f dB on data symbols, difference %.2f dB (target at least "
          "%.1f dB)" % (train.INPUT_BACKOFF_DB, len(inputs), evm_neural, evm_linear, gain,
                         TARGET_DB))
    ok = geometry == [(48, 32), (32, 32), (32, 16)] and gain >= TARGET_DB
    print("TEST PASSED" if ok else "TEST FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
