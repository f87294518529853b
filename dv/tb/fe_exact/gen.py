#!/usr/bin/env python3
"""Front-end bit-exact vectors with frozen, loaded loops"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import common, fe  # noqa: E402

CTL_FREEZE_ALL = (1 << fe.CTL_DC_FREEZE) | (1 << fe.CTL_IQ_FREEZE) | (1 << fe.CTL_AGC_FREEZE)
CTL_LOAD_ALL = (1 << fe.CTL_DC_LOAD) | (1 << fe.CTL_IQ_LOAD) | (1 << fe.CTL_AGC_LOAD)
RESET_CLOCKS = 6
SETTLE_CLOCKS = 4
DRAIN_CLOCKS = 24


def signal(rng, groups, lanes, rms, states):
    """Complex noise in ADC codes with clip, impulse and dropout bursts."""
    count = groups * lanes
    data_i = rng.normal(0, rms, count)
    data_q = rng.normal(0, rms, count)
    events = []
    for _ in range(max(1, count // 700)):
        start = int(rng.integers(0, count - 400))
        kind = rng.choice(["clip", "impulse", "dropout", "single"])
        if kind == "clip":
            length = int(rng.integers(1, 12))
            data_i[start:start + length] = rng.choice([-2048, 2047], length)
        elif kind == "impulse":
            length = int(rng.integers(1, 6))
            data_i[start:start + length] = rng.choice([-1, 1], length) * 1500
            data_q[start:start + length] = rng.choice([-1, 1], length) * 1500
        elif kind == "dropout":
            length = int(rng.integers(40, 400))
            # sit on the loaded DC so the corrected power collapses
            data_i[start:start + length] = fe.applied(states["dc_i"]) / 16 + rng.normal(0, 2, length)
            data_q[start:start + length] = fe.applied(states["dc_q"]) / 16 + rng.normal(0, 2, length)
        else:
            data_q[start] = rng.choice([-2048, -2047, 2046, 2047])
        events.append((kind, start))
    data_i = np.clip(np.round(data_i), -2048, 2047).astype(np.int64)
    data_q = np.clip(np.round(data_q), -2048, 2047).astype(np.int64)
    return data_i.reshape(groups, lanes), data_q.reshape(groups, lanes)


def model_copy(cfg, states, lanes):
    model = fe.FrontEnd(lanes, cfg)
    model.freeze(dc=True, iq=True, agc=True)
    model.load(**states)
    return model


def detections(model, adc_i, adc_q):
    """Per-sample detection of any kind, with every guard set to zero."""
    cfg = dict(model.cfg, GUARD_PRE=0, GUARD_POST=0, BLANK_EN=0)
    probe = fe.FrontEnd(model.lanes, cfg)
    probe.freeze(dc=True, iq=True, agc=True)
    probe.load(**{name.lower(): value for name, value in model.states().items()
                  if name != "DROP_PWR"})
    return probe.run_frozen(adc_i, adc_q)[2].reshape(-1)


def random_states(rng, rms):
    """Loop states to load, with random low bits that the datapath must ignore."""
    dc_i = int(rng.integers(-3000, 3000)) << 16 | int(rng.integers(0, 1 << 16))
    dc_q = int(rng.integers(-3000, 3000)) << 16 | int(rng.integers(0, 1 << 16))
    iq_gain = int(rng.uniform(0.85, 1.15) * (1 << 30))
    iq_phase = int(rng.uniform(-0.12, 0.12) * (1 << 30))
    agc_gain = int(rng.uniform(0.4, 3.5) * (1 << 24))
    agc_pwr = int(2 * (16 * rms) ** 2 * rng.uniform(0.6, 1.6))
    return {"dc_i": dc_i, "dc_q": dc_q, "iq_gain": iq_gain, "iq_phase": iq_phase,
            "agc_gain": agc_gain, "agc_pwr": agc_pwr}


def phases(rng):
    """Configurations of the phases, with the clock of a reset under traffic or None."""
    fixed = [
        fe.config(),
        fe.config(GUARD_PRE=0, GUARD_POST=0, BLANK_EN=0, DROP_LEVEL=900),
        fe.config(GUARD_PRE=64, GUARD_POST=255, CLIP_LEVEL=1900, DROP_LEVEL=1200, DROP_SHIFT=2),
        fe.config(GUARD_PRE=100, GUARD_POST=3, CLIP_EN=0, DROP_EN=0, IMP_MULT=0x60),
        fe.config(GUARD_PRE=1, GUARD_POST=1, IMP_EN=0, CLIP_LEVEL=2000, DROP_LEVEL=3000,
                  DROP_SHIFT=0),
    ]
    result = [(cfg, None) for cfg in fixed]
    for index in range(3):
        cfg = fe.config(
            GUARD_PRE=int(rng.integers(0, 128)), GUARD_POST=int(rng.integers(0, 256)),
            BLANK_EN=int(rng.integers(0, 2)), CLIP_LEVEL=int(rng.integers(1200, 2048)),
            IMP_MULT=int(rng.integers(0x30, 0x100)), DROP_LEVEL=int(rng.integers(100, 4000)),
            DROP_SHIFT=int(rng.integers(0, 8)), AGC_TARGET=int(rng.integers(1, 1 << 15)),
            RELEARN=int(rng.integers(0, 1 << 12)))
        result.append((cfg, "reset" if index == 0 else None))
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)
    groups = 6000 // lanes + 400

    stimulus = []
    expected = []
    cfg_lines = []
    ctl_lines = []
    stat_lines = []
    for number, (cfg, interrupt) in enumerate(phases(rng)):
        rms = float(rng.uniform(150, 450))
        states = random_states(rng, rms)
        ctl = [CTL_FREEZE_ALL | CTL_LOAD_ALL, states["dc_i"], states["dc_q"], states["iq_gain"],
               states["iq_phase"], states["agc_gain"], states["agc_pwr"]]
        cfg_lines.append("".join(common.to_hex(word, 32)
                                 for word in reversed(fe.pack_config(cfg))))
        ctl_lines.append("".join(common.to_hex(word, 32) for word in reversed(ctl)))
        adc_i, adc_q = signal(rng, groups, lanes, rms, states)

        model = fe.FrontEnd(lanes, cfg)
        model.freeze(dc=True, iq=True, agc=True)
        model.load(**states)
        out_i, out_q, out_tag, events = model.run_frozen(adc_i, adc_q)

        # Cross-check the vectorized model against the group-by-group one
        slow = fe.FrontEnd(lanes, cfg)
        slow.freeze(dc=True, iq=True, agc=True)
        slow.load(**states)
        prefix = slow.run_groups(adc_i[:200], adc_q[:200])
        for fast, reference in zip((out_i, out_q, out_tag, events), prefix):
            if not np.array_equal(fast[:200], reference):
                sys.exit("model paths disagree in phase %d" % number)

        # Cross-check the tags against the guard window rule itself
        tags = fe.detections_to_tags(detections(model_copy(cfg, states, lanes), adc_i, adc_q),
                                     cfg["GUARD_PRE"], cfg["GUARD_POST"])
        if not np.array_equal(tags, out_tag.reshape(-1)):
            sys.exit("guard rule and run counter disagree in phase %d" % number)
        print("phase %d: guard %d/%d, %d groups, %d tagged samples, events %s" % (
            number, cfg["GUARD_PRE"], cfg["GUARD_POST"], groups, int(out_tag.sum()),
            events.sum(axis=0).tolist()), flush=True)
        status = model.states()
        stat_words = [status["DC_I"], status["DC_Q"], status["IQ_GAIN"], status["IQ_PHASE"],
                      status["AGC_GAIN"], status["AGC_PWR"], status["DROP_PWR"],
                      int(model.drop_act) | int(model.tag_act) << 1 | int(model.relearn_act) << 2]
        stat_lines.append("".join(common.to_hex(word, 32) for word in reversed(stat_words)))

        # Build the clock schedule of this phase
        base = len(stimulus)
        clocks = []
        clocks += [(0, 0, 0)] * 2
        clocks += [(0, 1, 0)] * (RESET_CLOCKS - 2)
        clocks += [(1, 0, 0)] * SETTLE_CLOCKS
        clocks += [(1, 0, 0x7F)]
        clocks += [(1, 0, 0)] * SETTLE_CLOCKS
        group_clock = []
        sent = 0
        while sent < groups:
            if rng.random() < 0.15:
                clocks.append((1, 0, 0))
            else:
                group_clock.append(base + len(clocks))
                clocks.append((1, 1, 0))
                sent += 1
        cut = None
        if interrupt == "reset":
            cut = group_clock[groups // 2] + 3
            clocks = clocks[:cut - base]
        else:
            clocks += [(1, 0, 0)] * DRAIN_CLOCKS

        # Expected output per clock, from the stated latencies
        length = len(clocks)
        out_at = {}
        evt_at = {}
        for group, clock in enumerate(group_clock):
            if cut is not None and clock >= cut:
                break
            out_at[clock + fe.LATENCY] = group
            evt_at[clock + fe.EVENT_LATENCY] = group
        for offset, (rst_n, valid, ctl_wr) in enumerate(clocks):
            clock = base + offset
            # fill idle and reset clocks with noise that must be ignored
            data_i = common.pack_lanes(rng.integers(-2048, 2048, lanes), 12)
            data_q = common.pack_lanes(rng.integers(-2048, 2048, lanes), 12)
            stimulus.append([rst_n, valid, ctl_wr, number, data_i, data_q])
        for group, clock in enumerate(group_clock):
            if cut is not None and clock >= cut:
                break
            stimulus[clock][4] = common.pack_lanes(adc_i[group], 12)
            stimulus[clock][5] = common.pack_lanes(adc_q[group], 12)
        last_group_out = max(out_at) if out_at else base
        for offset in range(length):
            clock = base + offset
            check = 1
            if cut is not None and clock >= cut - 1:
                check = 0
            line = [check, 0, 0, 0, 0, 0, 0, 0, 0]
            if clock in out_at:
                group = out_at[clock]
                line[1] = lanes
                line[2] = common.pack_lanes(out_tag[group], 1)
                line[3] = common.pack_lanes(out_i[group], 16)
                line[4] = common.pack_lanes(out_q[group], 16)
            if clock in evt_at:
                group = evt_at[clock]
                line[5:8] = events[group].tolist()
            if cut is None and offset == length - 1 and clock > last_group_out:
                line[8] = 1
            expected.append(line)

    # Tail of idle clocks
    for _ in range(4):
        stimulus.append([1, 0, 0, 0, 0, 0])
        expected.append([0, 0, 0, 0, 0, 0, 0, 0, 0])

    os.makedirs(args.out, exist_ok=True)
    hex_i = common.hex_digits(12 * lanes)
    hex_s = common.hex_digits(16 * lanes)
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for rst_n, valid, ctl_wr, number, data_i, data_q in stimulus:
            handle.write("%x %x %02x %x %0*x %0*x\n" % (rst_n, valid, ctl_wr, number, hex_i,
                                                       data_i, hex_i, data_q))
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for check, cnt, tag, data_i, data_q, clip, impulse, dropout, stat in expected:
            handle.write("%x %x %x %0*x %0*x %x %x %x %x\n" % (
                check, cnt, tag, hex_s, data_i, hex_s, data_q, clip, impulse, dropout, stat))
    for name, lines in (("cfg.hex", cfg_lines), ("ctl.hex", ctl_lines), ("stat.hex", stat_lines)):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    print("wrote %d clocks of stimulus" % len(stimulus), flush=True)


if __name__ == "__main__":
    main()
