#!/usr/bin/env python3
"""Front-end smoke vectors: a frozen-loop reference and a loop stimulus."""

import argparse
import os

import numpy as np

SAT_MAX = 32767
SAT_MIN = -32768


def sat16(value):
    return max(SAT_MIN, min(SAT_MAX, value))


def frozen_model(groups, lanes, cfg):
    """Front end with every loop frozen at its reset state."""
    dc_i = dc_q = 0
    gain, phase, agc = 16384, 0, 256
    power = 0x0400_0000
    threshold = (power * cfg["imp_mult"]) >> 4
    block_log2 = min(max(cfg["drop_shift"], 2), 6)
    block_sum = block_fill = 0
    block_low = False
    run = 511
    fill = 0
    lead, post = cfg["guard_pre"], cfg["guard_post"]
    history_i, history_q = [], []
    out, events = [], []
    last_clip = last_imp = last_drop = False
    for group in groups:
        clips, imps = [], []
        for a_i, a_q in group:
            e_i = sat16(16 * a_i - dc_i)
            e_q = sat16(16 * a_q - dc_q)
            y_i = e_i
            y_q = sat16((gain * e_q + phase * e_i) >> 14)
            p = y_i * y_i + y_q * y_q
            level = cfg["clip_level"]
            clip = cfg["clip_en"] and (a_i >= level or -a_i >= level or
                                       a_q >= level or -a_q >= level)
            clips.append(bool(clip))
            imps.append(bool(cfg["imp_en"] and p > threshold))
            history_i.append(y_i)
            history_q.append(y_q)
        # Decide dropouts from the latest whole block of code power
        drop = bool(cfg["drop_en"] and block_low)
        block_sum += sum(a_i * a_i + a_q * a_q for a_i, a_q in group)
        block_fill += lanes
        if block_fill == 1 << block_log2:
            block_low = (block_sum >> block_log2) < cfg["drop_level"]
            block_sum = block_fill = 0
        counts = [0, 0, int(drop and not last_drop)]
        for lane in range(lanes):
            det = clips[lane] or imps[lane] or drop
            run = 0 if det else min(run + 1, 511)
            tag = run <= lead + post or (fill + lane) < lead
            counts[0] += int(clips[lane] and not last_clip)
            counts[1] += int(imps[lane] and not last_imp)
            last_clip, last_imp = clips[lane], imps[lane]
            source = len(history_i) - lanes + lane - lead
            v_i = history_i[source] if source >= 0 else 0
            v_q = history_q[source] if source >= 0 else 0
            z_i = sat16((v_i * agc) >> 8)
            z_q = sat16((v_q * agc) >> 8)
            if tag and cfg["blank_en"]:
                z_i = z_q = 0
            out.append((z_i, z_q, int(tag)))
        last_drop = drop
        if fill < 64:
            fill += lanes
        events.append(counts)
    return out, events


def cfg_words(cfg):
    word0 = (cfg["clip_en"] | cfg["imp_en"] << 1 | cfg["drop_en"] << 2 |
             cfg["blank_en"] << 3 | cfg["guard_pre"] << 8 | cfg["guard_post"] << 16)
    word1 = cfg["clip_level"] | cfg["imp_mult"] << 16
    word2 = cfg["drop_level"] | cfg["drop_shift"] << 24
    word3 = 1024 | 7 << 16 | 10 << 24
    word4 = 12 | 11 << 8 | 1024 << 16
    return [word0, word1, word2, word3, word4]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lanes = args.lanes

    # Build the frozen-loop stimulus with clip, impulse and dropout events
    print("gen: frozen-loop vectors", flush=True)
    total = 6000
    sig = rng.normal(0, 200, size=(total, 2)).round().astype(int)
    for start in (900, 2500, 4100):
        sig[start:start + 7] = [2047, -2048]
    for start in (1500, 1503, 3300, 5000):
        sig[start] = [1500, -1500]
    sig[1800] = [-1500, 1500]
    sig[2000:2000 + 800] = 0
    sig[4400:4400 + 30] = 0
    sig = np.clip(sig, -2048, 2047)
    groups = [[tuple(int(v) for v in sig[g * lanes + l]) for l in range(lanes)]
              for g in range(total // lanes)]
    cfg = dict(clip_en=1, imp_en=1, drop_en=1, blank_en=1, guard_pre=13,
               guard_post=5, clip_level=2000, imp_mult=0xA0, drop_level=16,
               drop_shift=4)
    out, events = frozen_model(groups, lanes, cfg)

    # Write clock-by-clock input with random gaps
    with open(os.path.join(args.out, "frozen_in.txt"), "w") as handle:
        index = 0
        while index < len(groups):
            if rng.random() < 0.25:
                handle.write("0" + " 0 0" * lanes + "\n")
                continue
            handle.write("1" + "".join(f" {i} {q}" for i, q in groups[index]) + "\n")
            index += 1
    with open(os.path.join(args.out, "frozen_cfg.txt"), "w") as handle:
        handle.write("".join(f"{w:08x}\n" for w in cfg_words(cfg)))
    with open(os.path.join(args.out, "frozen_out.txt"), "w") as handle:
        handle.write("".join(f"{i} {q} {t}\n" for i, q, t in out))
    with open(os.path.join(args.out, "frozen_evt.txt"), "w") as handle:
        handle.write("".join(f"{c} {i} {d}\n" for c, i, d in events))
    print(f"gen: {len(groups)} groups, {sum(t for _, _, t in out)} tagged outputs, "
          f"events {np.sum(np.array(events), axis=0).tolist()}", flush=True)

    # Build the loop stimulus with DC, IQ imbalance and a low level
    print("gen: loop vectors", flush=True)
    samples = 65536
    offset_i, offset_q = 50, -30
    base = rng.normal(0, 100, size=(samples, 2))
    q_gain, q_phase = 1.1, np.deg2rad(5.0)
    a_i = base[:, 0] + offset_i
    a_q = q_gain * (np.cos(q_phase) * base[:, 1] + np.sin(q_phase) * base[:, 0]) + offset_q
    codes = np.clip(np.round(np.stack([a_i, a_q], axis=1)), -2048, 2047).astype(int)
    with open(os.path.join(args.out, "loop_in.txt"), "w") as handle:
        for g in range(samples // lanes):
            handle.write("1" + "".join(f" {codes[g * lanes + l, 0]} {codes[g * lanes + l, 1]}"
                                       for l in range(lanes)) + "\n")
    with open(os.path.join(args.out, "loop_exp.txt"), "w") as handle:
        handle.write(f"{offset_i * 16 * 65536} {offset_q * 16 * 65536}\n")
    print("gen: done", flush=True)


if __name__ == "__main__":
    main()
