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


def short(lanes, rng):
    """Windows of four symbols over eight samples with no lead, so a large-build beat is a window."""
    cfg = seqlib.Config(lanes, k1=8, lead=0, step=4, frame_len=256, pilot_len=4, pilot_spacing=60,
                        qshift=4, reach=1, slip_erase=2)
    return _stream(cfg, rng, tag_prob=0.0005)


def check_short(out, lanes):
    return check_stream(out, lanes)


def step2(lanes, rng):
    """Windows of two symbols at the full input rate, one window per clock in the large build."""
    frames = 6
    cfg = seqlib.Config(lanes, k1=8, lead=0, step=2, frame_len=256, pilot_len=4, pilot_spacing=60,
                        qshift=4, reach=1, slip_erase=1)
    total = frames * cfg.frame_len
    skips, inserts = _slips(rng, total, cfg.step, 6)
    print("gen: skips at %s" % skips)
    print("gen: inserts after %s" % inserts)
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=1, skips=skips, inserts=inserts,
                             tag_prob=0.0005)
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.idle_lines(cfg, 10, 0)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, full_rate=True)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, None


def check_step2(out, lanes):
    exp, got, stats = seqlib.load(out)
    print("check: %d symbols, %d expected, longest run of assignments in consecutive clocks %d"
          % (len(got), len(exp), stats["assign_run"]))
    # The engine is slower than one window per clock at this size, so the backlog that is not yet
    # issued when lock falls at the end is discarded. It may cover at most the second half.
    allow, runs = seqlib.killed_suffix(exp, got, len(exp) // 4)
    print("check: windows discarded at the end of the episode: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])
    if lanes > 1 and stats["assign_run"] < 8 * lanes:
        errors.append("at most %d windows assigned in consecutive clocks, expected %d"
                      % (stats["assign_run"], 8 * lanes))
    return errors


def _step2_run(lanes, rng, frames, k1):
    cfg = seqlib.Config(lanes, k1=k1, lead=0, step=2, frame_len=256, pilot_len=4, pilot_spacing=60,
                        qshift=4, reach=1, slip_erase=1)
    total = frames * cfg.frame_len
    skips, inserts = _slips(rng, total, cfg.step, 6)
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=1, skips=skips, inserts=inserts,
                             tag_prob=0.0005)
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.idle_lines(cfg, 10, 0)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, full_rate=True)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(k1=k1, rate=100 * lanes)


def step2_fill(lanes, rng):
    """STEP 2 at the full input rate for long enough that the window store fills."""
    return _step2_run(lanes, rng, 40 if lanes > 1 else 16, 8)


def step2_k24(lanes, rng):
    """STEP 2 with 24 inputs per window at the full input rate, for the batch period."""
    return _step2_run(lanes, rng, 6, 24)


def _batch_period(out):
    """Median clocks between the first steps of consecutive batches."""
    starts = np.loadtxt(os.path.join(out, "l0.txt"), dtype=np.int64, ndmin=2)[:, 0]
    if len(starts) < 4:
        return 0
    return int(np.median(np.diff(starts[len(starts) // 4:])))


def _step2_capacity(out, lanes, stats):
    """Windows per clock that the input asks for and that the batch period gives."""
    extra = _extra(out)
    period = _batch_period(out)
    asked = extra["rate"] / 100.0 / (2 * 2)
    given = 4 * lanes / period if period else 0.0
    print("check: K1 %d, batch period %d clocks, %.3f windows per clock asked, %.3f given, "
          "%d segments dropped" % (extra["k1"], period, asked, given, stats["overflow"]))
    return asked, given


def check_step2_fill(out, lanes):
    exp, got, stats = seqlib.load(out)
    asked, given = _step2_capacity(out, lanes, stats)
    errors = []
    if asked > given and stats["overflow"] == 0:
        errors.append("the input asks more windows than the schedule gives but nothing overflowed")
    if asked <= given and stats["overflow"]:
        errors.append("overflow of %d segments at a geometry the schedule serves" % stats["overflow"])
    allow, runs = seqlib.killed_suffix(exp, got, len(exp) // 8)
    print("check: windows discarded at the end of the episode: %s" % runs)
    if stats["overflow"]:
        errors += seqlib.compare(exp, got, allow_extra_erase=True)
        if len(got) == len(exp):
            windows = exp[:, 11]
            erased = sum(1 for w in set(windows) if got[windows == w, 2].all())
            print("check: %d windows wholly erased" % erased)
            if erased < stats["overflow"]:
                errors.append("%d dropped segments but only %d erased windows"
                              % (stats["overflow"], erased))
    else:
        errors += seqlib.compare(exp, got, allow=allow)
    return errors


def check_step2_k24(out, lanes):
    exp, got, stats = seqlib.load(out)
    _step2_capacity(out, lanes, stats)
    allow, runs = seqlib.killed_suffix(exp, got, len(exp) // 4)
    print("check: windows discarded at the end of the episode: %s" % runs)
    return seqlib.compare(exp, got, allow=allow, allow_extra_erase=stats["overflow"] > 0)


def wrap_width(lanes):
    """Window number width of the wrap bench, the ring slot width plus 2."""
    return 12 if lanes > 1 else 10


def wrap(lanes, rng):
    """More than four wraps of a reduced window numbering, with slips, a stall and backpressure."""
    cfg = seqlib.Config(lanes, k1=8, lead=0, step=4, frame_len=256, pilot_len=4, pilot_spacing=60,
                        qshift=4, reach=1, slip_erase=1, ready_pct=90, stall_at=6000,
                        stall_len=600)
    windows = 5 << wrap_width(lanes)
    frames = windows * cfg.step // cfg.frame_len
    total = frames * cfg.frame_len
    skips, inserts = _slips(rng, total, cfg.step, 40)
    print("gen: %d frames, %d windows, numbering wraps every %d windows"
          % (frames, windows, 1 << wrap_width(lanes)))
    print("gen: %d skips, %d inserts" % (len(skips), len(inserts)))
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=1, skips=skips, inserts=inserts,
                             tag_prob=0.0002)
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.idle_lines(cfg, 10, 0)
    if lanes > 1:
        lines += seqlib.pack_items(cfg, rng, ep.items, 1, full_rate=True)
    else:
        lines += seqlib.pack_items(cfg, rng, ep.items, 1, idle_prob=0.2)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(windows=windows)


def check_wrap(out, lanes):
    exp, got, stats = seqlib.load(out)
    windows = _extra(out)["windows"]
    wraps = windows >> wrap_width(lanes)
    print("check: %d symbols, %d expected, %d windows, %d wraps of the window numbering"
          % (len(got), len(exp), windows, wraps))
    errors = check_stream(out, lanes)
    if len(got) == len(exp):
        done = len(set(exp[got[:, 2] == 0, 11]))
        print("check: %d windows left with clean symbols" % done)
        if done < (4 << wrap_width(lanes)):
            errors.append("only %d windows left with clean symbols" % done)
    return errors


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


def stall_long(lanes, rng):
    """Full rate with an output stall longer than the window records hold, frames of many windows."""
    frames = 20 if lanes > 1 else 10
    cfg = seqlib.Config(lanes, frame_len=2048 if lanes > 1 else 1024, pilot_spacing=240,
                        stall_at=1500, stall_len=12000, ready_pct=90)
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
    # Windows that arrive during the stall, against the window records
    records = 1024 if lanes > 1 else 256
    stalled = cfg.stall_len * lanes // (2 * cfg.step)
    print("gen: %d windows arrive during the stall, %d window records" % (stalled, records))
    return cfg, lines, layers, rows, dict(stalled=stalled, records=records)


def _dense_run(lanes, rng, step, k1, lead, stall_len, rate, tag_prob, reach, pilots=True,
               records=None, frame_len=256):
    """Densest pilots the commit rules allow, many tagged windows and a long output stall."""
    if records is None:
        records = 1024 if lanes > 1 else 256
    # Pilot period times 6 x COLS blocks must reach the frame length (FRAME code 8)
    spacing = 8 if lanes > 1 else 10
    cfg = seqlib.Config(lanes, frame_len=frame_len, pilot_len=1 if pilots else 0,
                        pilot_spacing=spacing, reach=reach,
                        slip_erase=1, stall_at=1500, stall_len=stall_len, ready_pct=90,
                        step=step, k1=k1, lead=lead, qshift=4, drop_ok=1)
    assert not pilots or cfg.frame_len <= 6 * cfg.cols * (cfg.pilot_spacing + cfg.pilot_len)
    before = int(1500 * rate / (2 * cfg.frame_len)) + 1
    during = int(stall_len * rate / (2 * cfg.frame_len)) + 1
    # Frames after the stall, enough to drain the backlog at the output rate with room to spare
    after = 8192 // frame_len
    frames = before + during + after
    total = frames * cfg.frame_len
    # Slips inside frames, clear of the frame edges, so no repair reaches a dropped neighbour
    places = [n for n in range(total) if 12 <= n % cfg.frame_len < cfg.frame_len - 12]
    picks = sorted(int(n) for n in rng.choice(places, 24, replace=False))
    skips, inserts = picks[0::2], [n + 3 for n in picks[1::2]]
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=2, skips=skips, inserts=inserts,
                             tag_prob=tag_prob)
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.idle_lines(cfg, 10, 0)
    full = rate >= lanes
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, full_rate=full, idle_prob=0.5)
    lines += seqlib.idle_lines(cfg, 50, 0)
    cfg.episode = ep
    stalled = int(stall_len * rate / (2 * step))
    print("gen: %d frames, pilots every %d data symbols, STEP %d, %d windows arrive during the "
          "stall, %d window records" % (frames, spacing, step, stalled, records))
    return cfg, lines, layers, rows, dict(stalled=stalled, records=records, frames=frames,
                                          after=after, full=int(full), fold=int(not pilots))


def dense(lanes, rng):
    """Reference window geometry at the full input rate, a stall of 17,000 clocks."""
    return _dense_run(lanes, rng, 16, 48, 8, 17000, lanes, 0.01, 5)


def dense_step2(lanes, rng):
    """Windows of two symbols, so the ring holds many stored windows with their own tag records,
    at an input rate the schedule serves, a stall of 8,000 clocks."""
    rate = 1.25 if lanes > 1 else 0.5
    return _dense_run(lanes, rng, 2, 8, 0, 8000, rate, 0.05, 1)


def tag_fold(lanes, rng):
    """As dense_step2 with no pilots, three times the tags, frames of 1,024 windows and record queues
    of 64 entries, so the stored windows of one frame differ only by their tags and power and fill
    the queues."""
    rate = 1.25 if lanes > 1 else 0.5
    return _dense_run(lanes, rng, 2, 8, 0, 8000, rate, 0.15, 1, pilots=False, records=64,
                      frame_len=2048)


def _frame_starts(lines):
    """Stimulus clock of the first on-time item of every frame, by frame in stream order."""
    starts = []
    for clock, (n, lock, chunk) in enumerate(lines):
        for item in chunk:
            if item[3] == 0 and item[6] == 0 and item[4] != seqlib.INSERT:
                starts.append(clock)
    return starts


def check_dense_run(out, lanes, seed, name, index):
    """Expected output without the frames that the sequencer dropped whole."""
    rng = np.random.default_rng(seed + 100 * lanes + 1000 * index)
    cfg, lines, layers, _, extra = globals()[name](lanes, rng)
    ep = cfg.episode
    exp, got, stats = seqlib.load(out)
    drops, reports = [], []
    with open(os.path.join(out, "untaken.txt")) as f:
        for line in f:
            kind, clock, desc = line.split()
            if kind == "drop":
                drops.append((int(clock), int(desc)))
            elif kind == "report":
                reports.append((int(clock), int(desc)))
    errors = []
    print("check: %d frames sent, %d dropped whole, %d reported as not taken, %d segments dropped, "
          "%d windows folded" % (extra["frames"], len(drops), len(reports), stats["overflow"],
                                 stats["folds"]))

    # Match every drop to the frame that starts a few clocks before it
    starts = _frame_starts(lines)
    first = ep.symbols[0]["frame"]
    dropped = set()
    for clock, desc in drops:
        near = [k for k, s in enumerate(starts) if 0 <= clock - s <= 40]
        if len(near) != 1 or (first + near[0]) % 16 != desc:
            errors.append("drop at clock %d (descriptor %d) matches no single frame start"
                          % (clock, desc))
            continue
        dropped.add(first + near[0])
    if not drops:
        errors.append("the stall dropped no frame whole")
    if sorted(drops) != sorted(reports):
        errors.append("the frames reported as not taken %s are not the frames dropped %s"
                      % (reports[:8], drops[:8]))
    if extra["full"] and stats["overflow"] == 0:
        errors.append("the stall did not overflow the window store")
    if extra["fold"] and stats["folds"] == 0:
        errors.append("the record queues folded no window")
    if extra["stalled"] < 2 * extra["records"]:
        errors.append("the stall covers %d windows, less than twice the %d window records"
                      % (extra["stalled"], extra["records"]))

    # Model the sequencer on the frames it kept
    kept = seqlib.Episode()
    kept.symbols = [s for s in ep.symbols if s["frame"] not in dropped]
    rows = seqlib.expected(cfg, [kept], layers)
    exp = np.array([[int(r[k]) for k in seqlib.ROW_KEYS] for r in rows], dtype=np.int64)
    print("check: %d symbols, %d expected from %d kept frames" % (len(got), len(exp),
                                                                   len(exp) // cfg.frame_len))
    errors += seqlib.compare(exp, got, allow_extra_erase=True)

    # Recovery, the frames before the last three are kept and leave exactly as computed
    last = first + extra["frames"] - 1
    tail = [f for f in range(last - 2 - extra["after"] // 4, last - 2)]
    if any(f in dropped for f in tail):
        errors.append("frames %s after the stall were dropped" % tail)
    elif len(got) == len(exp):
        span = np.isin(exp[:, 8], tail)
        errors += seqlib.compare(exp[span], got[span])
        print("check: frames %s after the stall exact, %d symbols" % (tail, int(span.sum())))
    return errors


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


def _lock_cfg(lanes):
    return seqlib.Config(lanes, frame_len=320, pilot_spacing=40, pilot_len=6, lead=4,
                         net="select_mid", ready_pct=80)


def idle_loss(lanes, rng):
    """The input stops in mid-frame, then lock falls while no item arrives, then a second episode."""
    cfg = _lock_cfg(lanes)
    lost_at = 2 * cfg.frame_len + 137
    first = seqlib.make_episode(cfg, rng, 3, first_frame=9, lost_at=lost_at, inserts=[200],
                                skips=[400])
    second = seqlib.make_episode(cfg, rng, 2, first_frame=3, skips=[77], inserts=[150])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [first, second], layers)
    # The last item is the on-time half of the first symbol that is lost
    pos = lost_at % cfg.frame_len
    half = (1000, -1000, 0, 0, 0, int(seqlib.frame_types(cfg)[pos]), pos, (9 + 2) % 16)
    lines = seqlib.garbage_lines(cfg, rng, 30, 1)
    lines += seqlib.pack_items(cfg, rng, first.items + [half], 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 200, 1)
    lines += seqlib.idle_lines(cfg, 3000, 0)
    lines += seqlib.garbage_lines(cfg, rng, 20, 1)
    lines += seqlib.pack_items(cfg, rng, second.items, 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(lost_at=lost_at, first_count=len(first.symbols))


def untaken_lone(lanes, rng):
    """A frame ends with the lock before its first symbol forms, then a second episode."""
    cfg = _lock_cfg(lanes)
    first = seqlib.make_episode(cfg, rng, 2, first_frame=9, skips=[300])
    second = seqlib.make_episode(cfg, rng, 2, first_frame=3, inserts=[90])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [first, second], layers)
    lone_desc = (9 + 2) % 16
    lone = (1234, -1234, 0, 0, 0, int(seqlib.frame_types(cfg)[0]), 0, lone_desc)
    lines = seqlib.garbage_lines(cfg, rng, 30, 1)
    lines += seqlib.pack_items(cfg, rng, first.items, 1, idle_prob=0.4)
    lines += [(1, 1, [lone])]
    lines += seqlib.idle_lines(cfg, 20, 1)
    lines += seqlib.idle_lines(cfg, 3000, 0)
    lines += seqlib.garbage_lines(cfg, rng, 20, 1)
    lines += seqlib.pack_items(cfg, rng, second.items, 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(lone_desc=lone_desc, first_count=len(first.symbols))


def untaken_insert(lanes, rng):
    """As untaken_lone, and once the input resumes out of lock the lone item's midpoint is followed
    by an inserted item at frame position 0, which belongs to the same frame start."""
    cfg = _lock_cfg(lanes)
    first = seqlib.make_episode(cfg, rng, 2, first_frame=9, skips=[300])
    second = seqlib.make_episode(cfg, rng, 2, first_frame=3, inserts=[90])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [first, second], layers)
    lone_desc = (9 + 2) % 16
    kind = int(seqlib.frame_types(cfg)[0])
    lines = seqlib.garbage_lines(cfg, rng, 30, 1)
    lines += seqlib.pack_items(cfg, rng, first.items, 1, idle_prob=0.4)
    lines += [(1, 1, [(1234, -1234, 0, 0, 0, kind, 0, lone_desc)])]
    lines += seqlib.idle_lines(cfg, 20, 1)
    lines += seqlib.idle_lines(cfg, 100, 0)
    lines += [(1, 0, [(-500, 500, 0, 1, 0, kind, 0, lone_desc)])]
    lines += [(1, 0, [(700, 700, 0, 0, seqlib.INSERT, kind, 0, lone_desc)])]
    lines += [(1, 0, [(-700, -700, 0, 1, 0, kind, 0, lone_desc)])]
    lines += [(1, 0, [(300, 300, 0, 0, 0, int(seqlib.frame_types(cfg)[1]), 1, lone_desc)])]
    lines += seqlib.idle_lines(cfg, 3000, 0)
    lines += seqlib.garbage_lines(cfg, rng, 20, 1)
    lines += seqlib.pack_items(cfg, rng, second.items, 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(lone_desc=lone_desc, first_count=len(first.symbols))


def _tentative_lines(lines, count):
    """Mark the first count stimulus clocks tentative (lock field 2), as the frame unit marks a
    frame whose unique word can still declare lock."""
    return [(n, 2, chunk) for n, _, chunk in lines[:count]] + lines[count:]


def tentative_kept(lanes, rng):
    """An episode begun on a tentative frame in which lock is then declared."""
    cfg = _lock_cfg(lanes)
    ep = seqlib.make_episode(cfg, rng, 2, first_frame=6, skips=[90], inserts=[400])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 0)
    body = seqlib.pack_items(cfg, rng, ep.items, 1, idle_prob=0.4)
    # Lock is declared a little after the unique word, about where the frame unit declares it
    lines += _tentative_lines(body, cfg.uw_len + 20)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(first_count=len(ep.symbols))


def tentative_lost(lanes, rng):
    """A tentative frame that ends without lock, then an episode that starts in lock."""
    cfg = _lock_cfg(lanes)
    lost = seqlib.make_episode(cfg, rng, 1, first_frame=4)
    second = seqlib.make_episode(cfg, rng, 2, first_frame=8, inserts=[150])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [second], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 0)
    body = seqlib.pack_items(cfg, rng, lost.items, 0, idle_prob=0.4)
    lines += _tentative_lines(body, cfg.uw_len + 20)
    lines += seqlib.garbage_lines(cfg, rng, 300, 0)
    lines += seqlib.garbage_lines(cfg, rng, 20, 1)
    lines += seqlib.pack_items(cfg, rng, second.items, 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(lost_desc=4 % 16, first_count=len(second.symbols))


def tentative_pause(lanes, rng):
    """As tentative_lost, with the input paused while the frame is still tentative, so that no word
    is on its way to the store when the frame is given up."""
    cfg = _lock_cfg(lanes)
    lost = seqlib.make_episode(cfg, rng, 1, first_frame=4)
    second = seqlib.make_episode(cfg, rng, 2, first_frame=8, inserts=[150])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [second], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 0)
    body = seqlib.pack_items(cfg, rng, lost.items, 0, idle_prob=0.4)
    lines += _tentative_lines(body[:cfg.uw_len + 20], cfg.uw_len + 20)
    lines += seqlib.idle_lines(cfg, 40, 2)
    lines += seqlib.idle_lines(cfg, 300, 0)
    lines += seqlib.garbage_lines(cfg, rng, 20, 1)
    lines += seqlib.pack_items(cfg, rng, second.items, 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(lost_desc=4 % 16, first_count=len(second.symbols))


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


def sched_narrow(lanes, rng):
    """Network with a one-output hidden layer, whose batches wait out their slot's latencies.

    The large build takes batches of 8 windows at about 0.9 symbols per clock. With batches of 16
    the next batch was not yet formed when a slot came free, and the backlog ran at 24 clocks a
    batch instead of the slot time."""
    frames = 5 if lanes > 1 else 4
    cfg = seqlib.Config(lanes, k1=8, lead=0, step=4, frame_len=1024, pilot_spacing=240,
                        net="narrow", batch=8 if lanes > 1 else 0, stall_at=1500,
                        stall_len=700)
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=0)
    layers = seqlib.network(cfg, rng)
    print("gen: narrow network, layers %s, batches of %d windows"
          % ([(l["k"], l["n"]) for l in layers], cfg.batch or cfg.cols))
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.idle_lines(cfg, 10, 0)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, full_rate=lanes == 1)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, None


def _fallback_net(cfg, rng):
    """One-layer K1 x STEP network in bank 1, weights after the reference network's."""
    w = np.zeros((cfg.k1, 32), dtype=np.int64)
    wq = np.zeros((cfg.k1, 32), dtype=np.int64)
    w[:, :cfg.step] = rng.integers(-127, 128, size=(cfg.k1, cfg.step))
    wq[:, :cfg.step] = rng.integers(-127, 128, size=(cfg.k1, cfg.step))
    return [dict(k=cfg.k1, n=cfg.step, act=0, shift=int(rng.integers(10, 13)), first=0, w=w, wq=wq,
                 bias_i=rng.integers(-4000, 4000, size=32),
                 bias_q=rng.integers(-4000, 4000, size=32),
                 scale=rng.integers(1, 64, size=32))]


def _loud_quiet(cfg, ep):
    """Scale every other window step down by 8, so the window power alternates."""
    for n, sym in enumerate(ep.symbols):
        if (n // cfg.step) % 2 == 1:
            for k in (2 * n, 2 * n + 1):
                item = list(ep.items[k])
                item[0] //= 8
                item[1] //= 8
                ep.items[k] = tuple(item)
            raw = [ep.items[2 * n][0], ep.items[2 * n][1], ep.items[2 * n + 1][0],
                   ep.items[2 * n + 1][1]]
            sym["smp"] = [int(v) for v in seqlib.quantize(raw, cfg.qshift)]


def _mixed_run(lanes, rng, fill_mark, dist=False):
    frames = 10 if lanes > 1 else 3
    stall = 1400 if lanes > 1 else 1000
    extra = dict(dist_mode=1, dist_hi0=500, pwr_lo=256) if dist else dict(pwr_lo=5500)
    cfg = seqlib.Config(lanes, frame_len=1024, pilot_spacing=240, net="reference",
                        stall_at=1500, stall_len=stall, pwr_hi=16384,
                        hyst_enter=1, hyst_exit=1, fill_mark=fill_mark, **extra)
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=0)
    if not dist:
        _loud_quiet(cfg, ep)
    layers = seqlib.network(cfg, rng)
    fb_layers = _fallback_net(cfg, rng)
    banks = seqlib.fallback_banks(cfg, ep)
    print("gen: %d windows, %d on the fallback bank" % (len(banks), sum(banks)))
    rows = seqlib.expected(cfg, [ep], layers, nets=[layers, fb_layers], banks=[banks])
    lines = seqlib.idle_lines(cfg, 10, 0)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, None, fb_layers


def mixed(lanes, rng):
    """Window power alternating at the range edge with hysteresis counts of 1, every batch mixed."""
    return _mixed_run(lanes, rng, 0xFFFF)


def mixed_dist(lanes, rng):
    """Distance reports out of bank 0's range, so fallback and return follow DIST_LAG windows later."""
    return _mixed_run(lanes, rng, 0xFFFF, dist=True)


def check_mixed_dist(out, lanes):
    return _check_banked(out, lanes, 0)


def mixed_mark(lanes, rng):
    """As mixed, with a fill mark of 0, so every mixed batch runs on the fallback bank alone."""
    return _mixed_run(lanes, rng, 0)


def _bank_run(lanes, rng, banks_of, stall_len=0, **kw):
    """Reference network in bank 0, a one-layer network in bank 1, banks chosen by banks_of."""
    frames = 4 if lanes > 1 else 2
    cfg = seqlib.Config(lanes, frame_len=1024, pilot_spacing=240, net="reference",
                        stall_at=1500 if stall_len else -1, stall_len=stall_len, **kw)
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=0)
    layers = seqlib.network(cfg, rng)
    fb_layers = _fallback_net(cfg, rng)
    windows = len(ep.symbols) // cfg.step
    banks = [banks_of(w) for w in range(windows)]
    rows = seqlib.expected(cfg, [ep], layers, nets=[layers, fb_layers],
                           banks=[[b if b is not None else 0 for b in banks]])
    for row in rows:
        if banks[row["window"]] is None:
            row["erase"] = 1
    if cfg.swap_at >= 0 or cfg.load_at >= 0:
        cfg.alt_rows = seqlib.expected(cfg, [ep], layers, nets=[layers, fb_layers],
                                       banks=[[1] * windows])
    lines = seqlib.idle_lines(cfg, 10, 0)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(windows=windows), fb_layers


def nobank(lanes, rng):
    """Neither bank valid, so every window bypasses the engine as an erased placeholder."""
    return _bank_run(lanes, rng, lambda w: None, bank_valid=0)


def redirect(lanes, rng):
    """Primary bank 0 invalid, every window takes bank 1 and is counted."""
    return _bank_run(lanes, rng, lambda w: 1, bank_valid=2)


def swap_refused(lanes, rng):
    """A swap to bank 1 while its load is requested is refused, every window stays on bank 0."""
    return _bank_run(lanes, rng, lambda w: 0, load_req=2, swap_at=3000)


def load_wait(lanes, rng):
    """A load of bank 0 while its windows are in flight, the windows after it take bank 1."""
    return _bank_run(lanes, rng, lambda w: 0, load_at=2000, load_bank=0)


def load_backlog(lanes, rng):
    """A load of bank 0 in the clock an output stall ends, with eight batches in flight."""
    stall = 1500 if lanes > 1 else 900
    return _bank_run(lanes, rng, lambda w: 0, stall_len=stall, load_at=1500 + stall)


def swap_stall(lanes, rng):
    """A swap to bank 1 during an output stall applies only to windows assigned after it."""
    return _bank_run(lanes, rng, lambda w: 0, stall_len=1500 if lanes > 1 else 900, swap_at=2000)


def generate(out, lanes, seed, names):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "scenarios.txt"), "w") as f:
        for k, name in enumerate(names):
            rng = np.random.default_rng(seed + 100 * lanes + 1000 * k)
            print("gen: scenario %s" % name)
            result = globals()[name](lanes, rng)
            cfg, lines, layers, rows, extra = result[:5]
            fb_layers = result[5] if len(result) > 5 else None
            seqlib.write_run(os.path.join(out, name), cfg, lines, layers, rows, extra, fb_layers)
            if hasattr(cfg, "alt_rows"):
                seqlib.write_rows(os.path.join(out, name, "expect1.txt"), cfg.alt_rows)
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


def check_stall_long(out, lanes):
    extra = _extra(out)
    errors = check_overflow(out, lanes)
    if extra["stalled"] <= extra["records"]:
        errors.append("the stall covers %d windows, not more than the %d window records"
                      % (extra["stalled"], extra["records"]))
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


def _events(out):
    falls, reports = [], []
    with open(os.path.join(out, "untaken.txt")) as f:
        for line in f:
            kind, clock, desc = line.split()
            if kind == "fall":
                falls.append(int(clock))
            elif kind == "report":
                reports.append((int(clock), int(desc)))
    return falls, reports


def _idle_rises(out):
    with open(os.path.join(out, "untaken.txt")) as f:
        return [int(line.split()[1]) for line in f if line.startswith("idle ")]


def check_idle_loss(out, lanes):
    errors = check_lock(out, lanes)
    exp, got, stats = seqlib.load(out)
    falls, reports = _events(out)
    print("check: lock falls at %s, frames reported as not taken %s, idle at the end %d"
          % (falls, reports, stats["idle"]))
    if reports:
        errors.append("frames of the episode reported as not taken: %s" % reports)
    if not stats["idle"]:
        errors.append("the sequencer is not idle at the end")
    return errors


def check_untaken_lone(out, lanes):
    exp, got, stats = seqlib.load(out)
    extra = _extra(out)
    falls, reports = _events(out)
    print("check: %d symbols, %d expected, lock falls at %s, reports %s"
          % (len(got), len(exp), falls, reports))
    allow, runs = seqlib.killed_suffix(exp, got, 4 * 4 * lanes + 30)
    print("check: windows discarded at the end of each episode: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    want = [(falls[0] + 4, extra["lone_desc"])] if falls else []
    if reports != want:
        errors.append("frames reported as not taken %s, expected %s (four clocks after the fall)"
                      % (reports, want))
    if not stats["idle"]:
        errors.append("the sequencer is not idle at the end")
    return errors


def check_untaken_insert(out, lanes):
    return check_untaken_lone(out, lanes)


def check_tentative_kept(out, lanes):
    exp, got, stats = seqlib.load(out)
    falls, reports = _events(out)
    print("check: %d symbols, %d expected, reports %s" % (len(got), len(exp), reports))
    allow, runs = seqlib.killed_suffix(exp, got, 4 * 4 * lanes + 30)
    print("check: windows discarded at the end of the episode: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    if reports:
        errors.append("frames of the episode reported as not taken: %s" % reports)
    if not stats["idle"]:
        errors.append("the sequencer is not idle at the end")
    return errors


def check_tentative_lost(out, lanes):
    exp, got, stats = seqlib.load(out)
    extra = _extra(out)
    falls, reports = _events(out)
    print("check: %d symbols, %d expected, reports %s" % (len(got), len(exp), reports))
    allow, runs = seqlib.killed_suffix(exp, got, 4 * 4 * lanes + 30)
    print("check: windows discarded at the end of the episode: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    lost = [clock for clock, desc in reports if desc == extra["lost_desc"]]
    if len(lost) != 1:
        errors.append("the abandoned frame of descriptor %d was reported %d times"
                      % (extra["lost_desc"], len(lost)))
    else:
        # The sequencer is idle again from the third clock after the report
        idles = _idle_rises(out)
        after = [clock - lost[0] for clock in idles if clock > lost[0]]
        print("check: abandoned frame reported at clock %d, idle again %s clocks later"
              % (lost[0], after[:1]))
        if not after or after[0] != 3:
            errors.append("idle %s clocks after the report of the abandoned frame, 3 expected"
                          % after[:1])
    if not stats["idle"]:
        errors.append("the sequencer is not idle at the end")
    return errors


def check_tentative_pause(out, lanes):
    return check_tentative_lost(out, lanes)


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


# Narrow network, a batch holds its slot for its 8 + 1 steps, the 13 clocks of the hidden
# turn-around and the 4 + 16 clocks from its last step to the first step of the slot's next batch
SCHED_NARROW_TARGET = 8 + 1 + 13 + 4 + 16


def check_sched_narrow(out, lanes):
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
        run = run + 1 if d == SCHED_NARROW_TARGET else 0
        best = max(best, run)
    print("check: %d first-layer jobs, cycles per two batches min %d median %d, "
          "longest run at %d cycles %d" % (len(starts), pairs.min(), int(np.median(pairs)),
                                           SCHED_NARROW_TARGET, best))
    if pairs.min() < SCHED_NARROW_TARGET:
        errors.append("two batches in %d cycles, below the slot time of %d"
                      % (pairs.min(), SCHED_NARROW_TARGET))
    if best < 8:
        errors.append("backlog never ran at %d cycles per two batches (longest run %d)"
                      % (SCHED_NARROW_TARGET, best))
    return errors


MIXED_TARGET = 2 * (112 + 48)


def _check_banked(out, lanes, target):
    exp, got, stats = seqlib.load(out)
    print("check: %d symbols, %d expected, %d on the fallback bank"
          % (len(got), len(exp), int(np.sum(exp[:, 12])) if len(exp) else 0))
    allow, runs = seqlib.killed_suffix(exp, got, 8 * 4 * lanes)
    print("check: windows discarded at the end: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow, check_bank=True)
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])
    starts = np.loadtxt(os.path.join(out, "l0.txt"), dtype=np.int64, ndmin=2)[:, 0]
    if target:
        # A mixed pair of batches makes four window-store passes
        pairs = starts[4:] - starts[:-4]
        best = 0
        run = 0
        for d in pairs:
            run = run + 1 if d == target else 0
            best = max(best, run)
        print("check: %d window-store jobs, cycles per two mixed batches min %d median %d, "
              "longest run at %d cycles %d" % (len(starts), pairs.min(), int(np.median(pairs)),
                                               target, best))
        if best < 8:
            errors.append("backlog never ran at %d cycles per two mixed batches (longest run %d)"
                          % (target, best))
    else:
        pairs = starts[2:] - starts[:-2]
        print("check: %d window-store jobs, cycles per two batches min %d median %d"
              % (len(starts), pairs.min(), int(np.median(pairs))))
    return errors


def check_mixed(out, lanes):
    return _check_banked(out, lanes, MIXED_TARGET)


def check_mixed_mark(out, lanes):
    return _check_banked(out, lanes, 0)


def _check_counts(out, lanes, want):
    exp, got, stats = seqlib.load(out)
    print("check: %d symbols, %d expected" % (len(got), len(exp)))
    errors = []
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])
    for key, value in want.items():
        print("check: %s %d, expected %d" % (key, stats[key], value))
        if stats[key] != value:
            errors.append("%s %d, expected %d" % (key, stats[key], value))
    return exp, got, stats, errors


def check_nobank(out, lanes):
    windows = _extra(out)["windows"]
    exp, got, stats, errors = _check_counts(out, lanes, dict(no_bank=windows, fb_window=0))
    errors += seqlib.compare(exp, got)
    starts = os.path.join(out, "l0.txt")
    if os.path.getsize(starts):
        errors.append("a job ran although no bank is valid")
    return errors


def check_redirect(out, lanes):
    windows = _extra(out)["windows"]
    exp, got, stats, errors = _check_counts(out, lanes,
                                            dict(fb_redirect=windows, fb_window=windows))
    allow, runs = seqlib.killed_suffix(exp, got, 8 * 4 * lanes)
    errors += seqlib.compare(exp, got, allow=allow, check_bank=True)
    return errors


def check_swap_refused(out, lanes):
    exp, got, stats, errors = _check_counts(out, lanes, dict(swap_refused=1, fb_window=0))
    allow, runs = seqlib.killed_suffix(exp, got, 8 * 4 * lanes)
    errors += seqlib.compare(exp, got, allow=allow, check_bank=True)
    return errors


def check_load_wait(out, lanes):
    exp, got, stats, errors = _check_counts(out, lanes, dict(swap_refused=0))
    alt = np.loadtxt(os.path.join(out, "expect1.txt"), dtype=np.int64, ndmin=2)
    if len(got) != len(exp):
        return errors + ["symbol count %d, expected %d" % (len(got), len(exp))]
    win_bank = {}
    for e, g in zip(exp, got):
        win_bank.setdefault(int(e[11]), int(g[5]))
    order = [win_bank[w] for w in sorted(win_bank)]
    first = order.index(1) if 1 in order else len(order)
    last = len(order) - order[::-1].index(1) if 1 in order else first
    wait = stats["load_free"] - stats["load_start"]
    print("check: load requested at clock %d, bank free at %d (%d clocks), windows %d to %d on "
          "bank 1 of %d" % (stats["load_start"], stats["load_free"], wait, first, last - 1,
                            len(order)))
    if stats["load_free"] < 0:
        errors.append("the bank never became free for its load")
    if first >= len(order):
        errors.append("no window was redirected while the load was requested")
    if any(b != 1 for b in order[first:last]):
        errors.append("bank 0 taken while its load was requested")
    # Windows of a mixed batch that the fill-mark rule moves to bank 1 are not redirects
    forced = 4 * lanes * stats["mixed_fb"]
    if not stats["fb_redirect"] <= last - first <= stats["fb_redirect"] + forced:
        errors.append("FB_REDIRECT %d and MIXED_FB %d, windows on bank 1 %d"
                      % (stats["fb_redirect"], stats["mixed_fb"], last - first))
    on1 = (exp[:, 11] >= first) & (exp[:, 11] < last)
    mix = np.where(on1[:, None], alt, exp)
    allow, runs = seqlib.killed_suffix(mix, got, 8 * 4 * lanes)
    errors += seqlib.compare(mix, got, allow=allow, check_bank=True)
    return errors


# Steps of a batch of the reference network and its one-layer fallback, and the last layer's rows
LOAD_BATCH_STEPS = 48 + 32 + 32 + 48
LOAD_LAST_ROWS = 16


def check_load_backlog(out, lanes):
    errors = check_load_wait(out, lanes)
    exp, got, stats = seqlib.load(out)
    wait = stats["load_free"] - stats["load_start"]
    bound = 9 * LOAD_BATCH_STEPS + LOAD_LAST_ROWS + 14
    print("check: load wait with no output stall %d clocks, bound %d" % (wait, bound))
    if wait > bound:
        errors.append("load wait of %d clocks with no output stall, bound %d" % (wait, bound))
    return errors


def check_swap_stall(out, lanes):
    exp, got, stats, errors = _check_counts(out, lanes, dict(swap_refused=0))
    alt = np.loadtxt(os.path.join(out, "expect1.txt"), dtype=np.int64, ndmin=2)
    if len(got) != len(exp):
        return errors + ["symbol count %d, expected %d" % (len(got), len(exp))]
    # The tag bank switches once, at the first window assigned after the swap
    win_bank = {}
    for e, g in zip(exp, got):
        win_bank.setdefault(int(e[11]), int(g[5]))
    order = [win_bank[w] for w in sorted(win_bank)]
    switch = order.index(1) if 1 in order else len(order)
    print("check: swap requested with %d windows assigned, bank 1 from window %d of %d"
          % (stats["swap_win"], switch, len(order)))
    if any(b != 1 for b in order[switch:]):
        errors.append("bank 0 after the swap took effect")
    if not stats["swap_win"] <= switch <= stats["swap_win"] + 1:
        errors.append("swap took effect at window %d, windows assigned before it %d"
                      % (switch, stats["swap_win"]))
    if switch >= len(order):
        errors.append("the swap never took effect")
    mix = np.where((exp[:, 11] >= switch)[:, None], alt, exp)
    allow, runs = seqlib.killed_suffix(mix, got, 8 * 4 * lanes)
    errors += seqlib.compare(mix, got, allow=allow, check_bank=True)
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
