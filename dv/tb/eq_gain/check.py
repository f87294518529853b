#!/usr/bin/env python3
"""EVM of the committed equalizer banks on 32APSK through the transponder model.

The target is checked at the training back-off on the test seed and on a second seed. The figures at
the other back-offs are reported only, because the banks were trained at one back-off.
"""

import argparse
import dataclasses
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from pkd_model import amp, network, train  # noqa: E402

TARGET_DB = 2.0
SECOND_SEED = 14
OTHER_BACKOFFS_DB = (1.0, 3.0)
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                     "equalizer")


def load(name):
    beats = network.read_memfile(os.path.join(CASES, name + ".hex"))
    return network.parse_image([beats.get(b, 0) for b in range(network.IMAGE_BEATS)])


def measure(neural, linear, channel, seed):
    """EVM of both banks on the data symbols of TEST_WINDOWS windows of one seed."""
    inputs, targets, data = amp.chain_windows(train.TEST_WINDOWS, channel, seed)
    evm_neural = amp.evm_db(network.forward(neural, inputs)[data], targets[data])
    evm_linear = amp.evm_db(network.forward(linear, inputs)[data], targets[data])
    print("[eq] 32APSK frames, input back-off %.1f dB, seed %d, %d windows through the chain "
          "model: EVM neural %.2f dB, linear %.2f dB on data symbols, difference %.2f dB"
          % (channel.input_backoff_db, seed, len(inputs), evm_neural, evm_linear,
             evm_linear - evm_neural), flush=True)
    return evm_linear - evm_neural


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
    ok = geometry == [(48, 32), (32, 32), (32, 16)]

    # Check the target at the training back-off on two seeds
    channel = train.channel()
    for seed in (args.seed, SECOND_SEED):
        gain = measure(neural, linear, channel, seed)
        if gain < TARGET_DB:
            print("[eq] difference %.2f dB below the target of at least %.1f dB" % (gain,
                                                                                  TARGET_DB))
            ok = False

    # Report the other back-offs
    for backoff in OTHER_BACKOFFS_DB:
        measure(neural, linear, dataclasses.replace(channel, input_backoff_db=backoff), args.seed)
    print("TEST PASSED" if ok else "TEST FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
