"""Sequencer test scenarios: stimulus builders and their checks."""

import os

import numpy as np

import seqlib


def _slips(rng, total, step, count):
    """Skips and inserts apart from each other and the stream ends, some at window boundaries."""
    chosen = sorted(set(step * int(rng.integers(3, total // step - 4)) for _ in range(4)))
    while len(chosen) < count:
        n = int(rng.integers(8, total - 40))
        if all(abs(n - c) > 3 for c in chosen):
            chosen.append(n)
            chosen.sort()
    return chosen[0::2], chosen[1::2]


def _stream(cfg, rng, **kw):
    frames = 3
    total = frames * cfg.frame_len
    skips, inserts = _slips(rng, total, cfg.step, 10)
    print("gen: skips at %s" % skips)
    print("gen: inserts after %s" % inserts)
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=5, skips=skips, inserts=inserts, **kw)
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.garbage_lines(cfg, rng, 20, 0)
    lines += seqlib.garbage_lines(cfg, rng, 10, 1)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, idle_prob=0.5)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, None


def order(lanes, rng):
    """On-time selection, random skips and inserts, slips at window boundaries."""
    cfg = seqlib.Config(lanes, frame_len=384, pilot_spacing=48, slip_erase=1)
    return _stream(cfg, rng, tag_prob=0.0005)


def reach(lanes, rng):
    """Midpoint selection, reach of 5 samples, batches of 3, three neighbours erased per slip."""
    cfg = seqlib.Config(lanes, frame_len=384, pilot_spacing=48, batch=3, slip_erase=3, reach=5,
                        net="select_mid", uw_len=40, hdr_rep=5)
    return _stream(cfg, rng, tag_prob=0.004)


def overflow(lanes, rng):
    """Full rate with a long output stall that overflows the window store."""
    frames = 8 if lanes > 1 else 3
    cfg = seqlib.Config(lanes, frame_len=1024, pilot_spacing=100, stall_at=1200,
                        stall_len=2600 if lanes > 1 else 3600, ready_pct=90)
    total = frames * cfg.frame_len
    skips = [int(n) for n in rng.choice(np.arange(100, total - 100, 7), 6, replace=False)]
    inserts = [int(n) + 3 for n in rng.choice(np.arange(100, total - 100, 7), 6, replace=False)]
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=2, skips=skips, inserts=inserts,
                             tag_prob=0.0005)
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.idle_lines(cfg, 10, 0)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, full_rate=True)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, None


def lock(lanes, rng):
    """Loss of lock in mid-frame, 3,000 clocks without lock, then a second episode."""
    cfg = seqlib.Config(lanes, frame_len=320, pilot_spacing=40, pilot_len=6, lead=4,
                        net="select_mid", ready_pct=80)
    lost_at = 2 * cfg.frame_len + 137
    first = seqlib.make_episode(cfg, rng, 3, first_frame=9, lost_at=lost_at, inserts=[200],
                                skips=[400])
    second = seqlib.make_episode(cfg, rng, 2, first_frame=3, skips=[77], inserts=[150])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [first, second], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 1)
    lines += seqlib.pack_items(cfg, rng, first.items, 1, idle_prob=0.4)
    lines += seqlib.garbage_lines(cfg, rng, 3000, 0)
    lines += seqlib.garbage_lines(cfg, rng, 20, 1)
    lines += seqlib.pack_items(cfg, rng, second.items, 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(lost_at=lost_at, first_count=len(first.symbols))


def sched(lanes, rng):
    """Reference network, a stall builds a backlog that drains at the engine's rate."""
    frames = 14 if lanes > 1 else 4
    cfg = seqlib.Config(lanes, frame_len=1024, pilot_spacing=240, net="reference",
                        stall_at=1500, stall_len=700)
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=0)
    layers = seqlib.network(cfg, rng)
    print("gen: reference network, layers %s" % [(l["k"], l["n"]) for l in layers])
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.idle_lines(cfg, 10, 0)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, full_rate=True)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, None


def generate(out, lanes, seed, names):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "scenarios.txt"), "w") as f:
        for k, name in enumerate(names):
            rng = np.random.default_rng(seed + 100 * lanes + 1000 * k)
            print("gen: scenario %s" % name)
            cfg, lines, layers, rows, extra = globals()[name](lanes, rng)
            seqlib.write_run(os.path.join(out, name), cfg, lines, layers, rows, extra)
            f.write(name + "\n")


def _extra(out):
    values = {}
    with open(os.path.join(out, "extra.txt")) as f:
        for line in f:
            key, value = line.split()
            values[key] = int(value)
    return values


def check_stream(out, lanes):
    exp, got, stats = seqlib.load(out)
    print("check: %d symbols, %d expected, %d erased expected" % (len(got), len(exp),
                                                                  exp[:, 2].sum()))
    allow, runs = seqlib.killed_suffix(exp, got, 2 * 4 * lanes + 4)
    print("check: windows discarded at the end of each episode: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])
    return errors


check_order = check_stream
check_reach = check_stream


def check_overflow(out, lanes):
    exp, got, stats = seqlib.load(out)
    print("check: %d symbols, %d expected, %d segments dropped" % (len(got), len(exp),
                                                                   stats["overflow"]))
    errors = seqlib.compare(exp, got, allow_extra_erase=True)
    if stats["overflow"] == 0:
        errors.append("the stall did not overflow the window store")
    elif len(got) == len(exp):
        # Every dropped segment turns at least its own window into placeholders
        windows = exp[:, 11]
        erased = sum(1 for w in set(windows) if got[windows == w, 2].all())
        print("check: %d windows wholly erased" % erased)
        if erased < stats["overflow"]:
            errors.append("%d dropped segments but only %d erased windows"
                          % (stats["overflow"], erased))
    return errors


def check_lock(out, lanes):
    exp, got, stats = seqlib.load(out)
    extra = _extra(out)
    lost_at = extra["lost_at"]
    first = extra["first_count"]
    print("check: %d symbols, %d expected, lock lost at symbol %d of %d" % (len(got), len(exp),
                                                                            lost_at, first))
    must = np.zeros(len(exp), dtype=bool)
    must[lost_at:first] = True
    allow, runs = seqlib.killed_suffix(exp, got, 4 * 4 * lanes + 30)
    print("check: windows discarded at the end of each episode: %s" % runs)
    errors = seqlib.compare(exp, got, must_erase=must, allow=allow)
    if len(runs) != 2 or runs[0] * 16 < first - lost_at - 16:
        errors.append("the lost frame was not discarded from the loss on")
    return errors


# Reference network, 48 + 48 + 32 + 32 + 32 + 32 cycles for two batches
SCHED_TARGET = 224


def check_sched(out, lanes):
    exp, got, stats = seqlib.load(out)
    print("check: %d symbols, %d expected" % (len(got), len(exp)))
    allow, runs = seqlib.killed_suffix(exp, got, 8 * 4 * lanes)
    print("check: windows discarded at the end: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])
    starts = np.loadtxt(os.path.join(out, "l0.txt"), dtype=np.int64, ndmin=2)[:, 0]
    pairs = starts[2:] - starts[:-2]
    best = 0
    run = 0
    for d in pairs:
        run = run + 1 if d == SCHED_TARGET else 0
        best = max(best, run)
    print("check: %d first-layer jobs, cycles per two batches min %d median %d, "
          "longest run at %d cycles %d" % (len(starts), pairs.min(), int(np.median(pairs)),
                                           SCHED_TARGET, best))
    if best < 8:
        errors.append("backlog never ran at %d cycles per two batches (longest run %d)"
                      % (SCHED_TARGET, best))
    return errors


def check(out, lanes):
    with open(os.path.join(out, "scenarios.txt")) as f:
        names = f.read().split()
    failed = 0
    for name in names:
        print("check: scenario %s" % name)
        errors = globals()["check_" + name](os.path.join(out, name), lanes)
        for e in errors:
            print("check: %s: %s" % (name, e))
        failed += len(errors)
    return failed
