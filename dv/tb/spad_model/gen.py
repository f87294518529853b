#!/usr/bin/env python3
"""Bank images, load requests, expected bursts and result codes for the loader test."""

import argparse
import copy
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from pkd_model import spad  # noqa: E402

OP_LOAD = 0
OP_BUSY = 1
OP_RESET = 2
RESP_SLVERR = 2
RESP_DECERR = 3
MEM_BEATS = 32768


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed * 77 + args.lanes)
    print("gen: bank images and load requests")

    # Build the images
    good3 = spad.random_image(rng, 48, 16, layers=3, hidden=(32, 24))
    good1 = spad.random_image(rng, 48, 16, layers=1)
    good4 = spad.random_image(rng, 32, 8, layers=4, hidden=(20, 32, 12))
    faults = {}
    image = copy.deepcopy(good1)
    image.magic = 0x31424B51
    faults["magic"] = image
    for count in (0, 5):
        image = copy.deepcopy(good3)
        image.count = count
        faults["count%d" % count] = image
    image = copy.deepcopy(good3)
    image.layers[1].k = 0
    faults["k0"] = image
    image = copy.deepcopy(good3)
    image.layers[0].n = 33
    faults["n33"] = image
    image = copy.deepcopy(good1)
    image.layers[0].first = 230
    faults["first"] = image
    image = copy.deepcopy(good3)
    image.layers[0].k = 44
    faults["k1"] = image
    image = copy.deepcopy(good3)
    image.layers[1].k = 30
    faults["chain"] = image
    image = copy.deepcopy(good3)
    image.layers[2].n = 12
    faults["step"] = image

    # Place every image next to a 4 KB boundary
    memory = {}
    bases = {}
    names = ["good3", "good1", "good4"] + sorted(faults)
    images = {"good3": good3, "good1": good1, "good4": good4}
    images.update(faults)
    for index, name in enumerate(names):
        base = 0x1000 + 0x6000 * index - 64 * (1 + index % 4)
        bases[name] = base
        for offset, beat in enumerate(spad.write(images[name])):
            memory[base // 16 + offset] = beat
    if max(memory) >= MEM_BEATS:
        raise SystemExit("gen: images do not fit the memory model")

    # List the requests: name, bank, primary, K1, STEP, kind, error beat, error response, hold
    ops = [
        ("good3", 1, 0, 48, 16, OP_LOAD, -1, 0, 0),
        ("good1", 1, 1, 48, 16, OP_LOAD, -1, 0, 0),
        ("good1", 0, 1, 48, 16, OP_BUSY, -1, 0, 300),
        ("magic", 0, 1, 48, 16, OP_LOAD, -1, 0, 0),
        ("good3", 1, 0, 48, 16, OP_LOAD, int(rng.integers(0, 1280)), RESP_SLVERR, 0),
        ("good1", 1, 0, 48, 16, OP_LOAD, -1, 0, 40),
        ("good3", 0, 1, 48, 16, OP_LOAD, 1279, RESP_DECERR, 0),
        ("good3", 0, 1, 48, 16, OP_LOAD, -1, 0, 0),
        ("good1", 1, 0, 44, 16, OP_LOAD, -1, 0, 0),
        ("good1", 1, 0, 48, 8, OP_LOAD, -1, 0, 0),
        ("good4", 1, 0, 32, 8, OP_LOAD, -1, 0, 0),
        ("good1", 1, 0, 48, 16, OP_RESET, -1, 0, 0),
        ("good1", 0, 1, 48, 16, OP_LOAD, -1, 0, 0),
    ]
    for name in sorted(faults):
        ops.append((name, 0, 1, 48, 16, OP_LOAD, -1, 0, 0))
    ops.append(("good1", 0, 1, 48, 16, OP_LOAD, int(rng.integers(0, 1280)), RESP_SLVERR, 0))
    ops.append(("good4", 1, 0, 32, 8, OP_LOAD, -1, 0, 0))

    # Expected outcome of each request
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "mem.hex"), "w") as handle:
        for address in sorted(memory):
            handle.write("@%x\n%032x\n" % (address, memory[address]))
    with open(os.path.join(args.out, "ops.txt"), "w") as handle:
        handle.write("%d\n" % len(ops))
        for name, bank, primary, k1, step, kind, err_beat, err_resp, hold in ops:
            beats = spad.write(images[name])
            burst_list = spad.bursts(bases[name])
            refused = spad.request_result(bank, primary, False)
            if refused is not None:
                result = refused
            elif kind == OP_RESET:
                result = spad.RESULT_NONE
            else:
                result = spad.check(beats, k1, step, read_error=err_beat >= 0)
            handle.write("%d %d %d %d %d %d %d %d %d %d\n" % (
                kind, bases[name], bank, primary, k1, step, result, err_beat, err_resp, hold))
            handle.write("%d\n" % len(burst_list))
            for address, count in burst_list:
                handle.write("%d %d\n" % (address, count))
            print("gen: %-6s bank %d primary %d K1 %d STEP %d kind %d, expect result %d, %d bursts"
                  % (name, bank, primary, k1, step, kind, result, len(burst_list)))


if __name__ == "__main__":
    main()
