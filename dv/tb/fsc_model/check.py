#!/usr/bin/env python3
"""Compare the frame sync outputs with the reference model"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "..", "model"))
from pkd_model import fsc  # noqa: E402

PHASE_BOUND_DEG = 8.0
GAIN_TOL = 0.02
LOCK_REACH = 64
STEPS_PER_FRAME = 12
PHASE_CODES = 3.5
failures = []


def fail(reason):
    print("TEST FAILED: %s" % reason, flush=True)
    sys.exit(1)


def expect(ok, label, detail=""):
    if ok:
        print("pass: %s" % label, flush=True)
    else:
        print("MISMATCH: %s %s" % (label, detail), flush=True)
        failures.append(label)


def load(out):
    names = ["cycle", "i", "q", "tag", "mid", "slip", "type", "pos", "desc",
             "lock", "dtab", "freq"]
    data = np.loadtxt(os.path.join(out, "out.txt"), dtype=np.int64, ndmin=2)
    if data.size == 0:
        fail("no output items")
    res = {name: data[:, k] for k, name in enumerate(names)}
    drive = np.loadtxt(os.path.join(out, "in.txt"), dtype=np.int64, ndmin=2)
    in_cycle = np.repeat(drive[:, 0], drive[:, 1])
    events = []
    with open(os.path.join(out, "events.txt")) as handle:
        for line in handle:
            parts = line.split()
            events.append((int(parts[0]), parts[1], int(parts[2])))
    truth = dict(np.load(os.path.join(out, "truth.npz")))
    return res, in_cycle, events, truth


def check_segment(label, res, truth, cfg, table, page, pulses):
    """Model comparison of one reset-free run of items."""
    count = len(res["cycle"])
    print("%s: %d items" % (label, count), flush=True)

    # Pass-through fields
    for name in ("mid", "slip"):
        expect(np.array_equal(res[name], truth[name]), "%s %s passes through" % (label, name))

    # Lock point
    locked = np.nonzero(res["lock"] == 1)[0]
    if len(locked) == 0:
        expect(False, "%s locks" % label)
        return
    first = locked[0]
    frames = truth["frame"]
    complete = [f for f in np.unique(frames[frames >= 0])
                if np.any((frames == f) & (truth["pos"] == 0))]
    lock_frame = complete[0] + cfg.confirm_n
    print("%s: lock began at item %d, frame %d position %d (expected frame %d)"
          % (label, first, frames[first], truth["pos"][first], lock_frame), flush=True)
    expect(frames[first] == lock_frame
           and cfg.uw_len - 1 <= truth["pos"][first] < cfg.uw_len - 1 + LOCK_REACH,
           "%s lock declared in frame CONFIRM_N after the first unique word" % label)
    expect(bool(np.all(res["lock"][first:] == 1)), "%s lock held to the end" % label,
           "first drop at item %d" % (first + np.argmin(res["lock"][first:])))

    # Tag the locked items with the model
    anchor = first if not truth["mid"][first] else first - 1
    if truth["slip"][anchor] != 0:
        fail("%s: anchor item carries a slip" % label)
    anchor_symbol = frames[anchor] * cfg.frame_len + truth["pos"][anchor]
    data_items = np.nonzero((res["lock"] == 1) & (res["type"] >= fsc.TYPE_PILOT))[0]
    first_frame = fsc.descriptor_fields(res["dtab"][data_items[0]])["frame"]
    offset = first_frame - frames[data_items[0]]
    print("%s: frame number of truth frame 0 is %d" % (label, offset), flush=True)
    expect(offset + complete[0] == 1,
           "%s first detected frame after reset is frame number 1" % label,
           "it is %d" % (offset + complete[0]))
    model = fsc.tag_items(cfg, truth["mid"][anchor:], truth["slip"][anchor:],
                          anchor_symbol, offset)
    span = slice(first, count)
    model = {name: value[first - anchor:] for name, value in model.items()}
    known = truth["pos"][span] >= 0
    expect(np.array_equal(model["pos"][known], truth["pos"][span][known]),
           "%s model positions agree with the transmitted frames" % label)
    for name in ("pos", "type", "desc"):
        bad = np.nonzero(res[name][span] != model[name])[0]
        expect(len(bad) == 0, "%s %s of %d locked items" % (label, name, count - first),
               "" if len(bad) == 0 else "item %d: unit %d, model %d (%d items differ)"
               % (first + bad[0], res[name][first + bad[0]], model[name][bad[0]], len(bad)))

    # Vote every header from the first frame after the acquisition
    all_frame = np.concatenate([frames[:first] + offset, model["frame"]])
    all_pos = np.concatenate([truth["pos"][:first], model["pos"]])
    all_type = np.concatenate([truth["kind"][:first], model["type"]])
    votes = {}
    untrusted = []
    last_mode = 0
    for frame in range(frames[first] + offset - cfg.confirm_n + 1, int(model["frame"].max()) + 1):
        mode, trusted = vote(cfg, res, truth, all_frame, all_pos, frame)
        if trusted:
            last_mode = mode
        else:
            untrusted.append(frame)
        votes[frame] = last_mode
    print("%s: frames with an untrusted carrier %s" % (label, untrusted), flush=True)
    sent = [f for f in votes if np.any(frames == f - offset)]
    expect(not set(untrusted) & set(sent),
           "%s carrier trusted in every transmitted frame" % label)

    # Erasure tags on the data of untrusted frames only
    want_tag = (all_type == fsc.TYPE_DATA) & np.isin(all_frame, untrusted)
    bad = np.nonzero(res["tag"].astype(bool) != want_tag)[0]
    expect(len(bad) == 0, "%s erasure tags on the data of untrusted frames only (%d tagged)"
           % (label, int(want_tag.sum())),
           "" if len(bad) == 0 else "item %d: unit %d (%d items differ)"
           % (bad[0], res["tag"][bad[0]], len(bad)))

    # Descriptor fields of every locked pilot and data item
    fields = [fsc.descriptor_fields(w) for w in res["dtab"][span]]
    selected = np.nonzero(model["type"] >= fsc.TYPE_PILOT)[0]
    bad = {"frame": [], "mode": [], "mod": [], "page": []}
    for k in selected:
        frame = model["frame"][k]
        want_mode = votes[frame]
        want = {"frame": (model["frame"][k]) & 0xFFFF, "mode": want_mode,
                "mod": int(table[want_mode]), "page": page}
        for name in bad:
            if fields[k][name] != want[name]:
                bad[name].append((first + k, fields[k][name], want[name]))
    for name, items in bad.items():
        detail = ""
        if items:
            detail = ("item %d: unit %d, model %d (%d items differ)"
                      % (items[0] + (len(items),)))
        expect(not items, "%s descriptor %s of %d pilot and data items"
               % (label, name, len(selected)), detail)
    expect(all(votes[f] == truth["mode"][np.argmax(frames == f - offset)] for f in sent),
           "%s header votes give the transmitted modes %s" % (label, [votes[f] for f in sent]))

    # Descriptor pulses, the frame in which lock is declared among them, because it took its entry
    # at its start as a tentative frame
    starts = [f for f in np.unique(model["frame"]) if np.any(
        (model["frame"] == f) & (model["pos"] == 0) & (truth["mid"][span] == 0))
        and np.any((model["frame"] == f) & (model["type"] == fsc.TYPE_DATA))]
    starts = sorted(set(starts) | {int(model["frame"][0])})
    expect(len(pulses) == len(starts) and all(p == page for p in pulses),
           "%s one descriptor pulse per frame started in lock or tentatively" % label,
           "%d pulses %s for %d frames" % (len(pulses), pulses, len(starts)))
    return first


def vote(cfg, res, truth, all_frame, all_pos, frame):
    """Model header vote and carrier trust on the unit's derotated on-time items of one frame."""
    uw = np.full(cfg.uw_len, np.nan, dtype=complex)
    uw_i = np.zeros(cfg.uw_len, dtype=np.int64)
    uw_q = np.zeros(cfg.uw_len, dtype=np.int64)
    present = np.zeros(cfg.uw_len, dtype=bool)
    header = np.full(4 * cfg.hdr_rep, np.nan, dtype=complex)
    raw_i = np.zeros(cfg.uw_len, dtype=np.int64)
    raw_q = np.zeros(cfg.uw_len, dtype=np.int64)
    pick = np.nonzero((all_frame == frame) & (truth["mid"] == 0)
                      & (all_pos >= 0) & (all_pos < cfg.header_end()))[0]
    for k in pick:
        value = res["i"][k] + 1j * res["q"][k]
        p = all_pos[k]
        if p < cfg.uw_len and res["tag"][k]:
            continue
        if p < cfg.uw_len:
            uw[p] = value
            uw_i[p] = res["i"][k]
            uw_q[p] = res["q"][k]
            present[p] = True
            raw_i[p] = truth["i"][k]
            raw_q[p] = truth["q"][k]
        else:
            header[p - cfg.uw_len] = value
    found = fsc.uw_accepted(cfg, raw_i, raw_q)
    mode = fsc.header_vote(cfg, uw, header, found)
    return mode, fsc.carrier_trusted(cfg, uw_i, uw_q, present)


def check_rotation(label, res, truth, first, cfg, amp):
    """Rotated samples exact for a recovered phase, and that phase tracks the carrier."""
    phase = fsc.recover_phase(truth["i"], truth["q"], res["i"], res["q"])
    missing = np.nonzero(phase < 0)[0]
    expect(len(missing) == 0, "%s every rotated item exact for some 16-bit phase (%d items)"
           % (label, len(phase)),
           "" if len(missing) == 0 else "item %d in (%d, %d) out (%d, %d), %d items"
           % (missing[0], truth["i"][missing[0]], truth["q"][missing[0]],
              res["i"][missing[0]], res["q"][missing[0]], len(missing)))

    # Phase steps between neighbouring on-time items
    strong = np.abs(truth["i"] + 1j * truth["q"]) > amp / 2
    on = np.nonzero((truth["mid"] == 0) & strong & (phase >= 0))[0]
    on = on[on >= first]
    pairs = on[:-1][np.diff(on) == 2]
    step = fsc.wrap16(phase[pairs + 2] - phase[pairs])
    advance = np.choose(truth["slip"][pairs + 2], [1, 2, 0])
    want = advance * res["freq"][pairs] / 65536.0
    off = np.abs(step - want) > PHASE_CODES
    jumps = int(np.sum(off))
    slipped = truth["slip"][pairs + 2] != 0
    expect(not np.any(off & slipped),
           "%s phase advance of %d slipped symbols" % (label, int(np.sum(slipped))),
           "steps %s against %s" % (step[slipped], np.round(want[slipped], 1)))
    frames_seen = len(np.unique(truth["frame"][first:]))
    expect(jumps <= STEPS_PER_FRAME * frames_seen,
           "%s phase advances by FREQ per symbol within 3 codes except at loop steps" % label,
           "%d of %d pairs off" % (jumps, len(pairs)))
    print("%s: %d of %d symbol phase steps differ from FREQ by more than 3 codes"
          % (label, jumps, len(pairs)), flush=True)

    # Residual carrier on known symbols after the lock frame
    lock_frame = truth["frame"][first]
    known = np.nonzero((truth["mid"] == 0) & (truth["frame"] > lock_frame)
                       & (truth["kind"] != fsc.TYPE_DATA) & (truth["kind"] >= 0))[0]
    y = (res["i"][known] + 1j * res["q"][known]) * np.conj(truth["sym"][known]) / amp
    error = np.degrees(np.abs(np.angle(y)))
    gain = np.abs(y)
    print("%s: residual phase on %d known symbols rms %.2f max %.2f degrees, gain %.4f to %.4f"
          % (label, len(known), np.sqrt(np.mean(error ** 2)), error.max(), gain.min(),
             gain.max()), flush=True)
    expect(error.max() < PHASE_BOUND_DEG, "%s residual phase below %.0f degrees"
           % (label, PHASE_BOUND_DEG))
    expect(np.all(np.abs(gain - 1) < GAIN_TOL), "%s rotator gain within %.0f%%"
           % (label, 100 * GAIN_TOL))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    res, in_cycle, events, truth = load(args.out)
    cfg = fsc.Config.from_words(truth["cfg"])
    amp = float(truth["amp"])
    print("check: %d items in, %d out" % (len(in_cycle), len(res["cycle"])), flush=True)

    # Split at the reset
    resets = [c for c, name, _ in events if name == "reset"]
    if len(resets) != 1:
        fail("expected one reset, saw %d" % len(resets))
    reset = resets[0]
    seg_in = [np.nonzero(truth["segment"] == s)[0] for s in (0, 1)]
    before = np.nonzero(res["cycle"] < reset)[0]
    after = np.nonzero(res["cycle"] > reset)[0]
    expect(len(after) == len(seg_in[1]), "every item after the reset leaves the unit",
           "%d of %d" % (len(after), len(seg_in[1])))
    expect(len(before) <= len(seg_in[0]), "no extra items before the reset")
    lost = len(seg_in[0]) - len(before)
    print("reset at clock %d, %d items in flight lost" % (reset, lost), flush=True)

    # Latency
    pairs = [(before, seg_in[0][:len(before)]), (after, seg_in[1][:len(after)])]
    latency = np.concatenate([res["cycle"][o] - in_cycle[i] for o, i in pairs])
    expect(np.all(latency == fsc.LATENCY), "latency of %d clocks for every item" % fsc.LATENCY,
           "seen %s" % np.unique(latency))

    tables = (truth["table0"], truth["table1"])
    for s, (out_index, in_index) in enumerate(pairs):
        label = "segment %d" % s
        r = {name: v[out_index] for name, v in res.items()}
        t = {name: v[in_index] for name, v in truth.items()
             if np.ndim(v) == 1 and len(v) == len(truth["i"])}
        low = reset if s else -1
        high = (1 << 62) if s else reset
        pulses = [v for c, name, v in events if name == "frame_start" and low < c < high]
        first = check_segment(label, r, t, cfg, tables[s], s, pulses)
        if first is not None:
            check_rotation(label, r, t, first, cfg, amp)

    if failures:
        fail("%d checks failed: %s" % (len(failures), "; ".join(failures)))
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
