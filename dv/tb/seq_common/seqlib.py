"""Stimulus, NumPy reference and output checks for the sequencer tests."""

import os

import numpy as np

SKIP = 1
INSERT = 2
TYPE_UW, TYPE_HDR, TYPE_PILOT, TYPE_DATA = 0, 1, 2, 3


class Config:
    def __init__(self, lanes, **kw):
        self.lanes = lanes
        self.cols = 4 * lanes
        self.qshift = 8
        self.slip_erase = 2
        self.batch = 0
        self.reach = 255
        self.k1 = 48
        self.lead = 8
        self.step = 16
        self.frame_len = 512
        self.uw_len = 32
        self.hdr_rep = 3
        self.pilot_len = 8
        self.pilot_spacing = 64
        self.ready_pct = 100
        self.stall_at = -1
        self.stall_len = 0
        self.net = "select_on"
        self.pwr_lo = 256
        self.pwr_hi = 16384
        self.hyst_enter = 4
        self.hyst_exit = 4
        self.fill_mark = 768
        self.bank_valid = 3
        self.load_req = 0
        self.load_at = -1
        self.load_bank = 0
        self.swap_at = -1
        self.dist_mode = 0
        self.dist_lag = 48
        self.dist_hi0 = 65535
        self.drop_ok = 0
        self.commit_line = -1
        for key, value in kw.items():
            setattr(self, key, value)


def frame_types(cfg):
    """Symbol type of every frame position from the frame layout."""
    types = np.empty(cfg.frame_len, dtype=np.int64)
    hdr_end = cfg.uw_len + 4 * cfg.hdr_rep
    data_run = 0
    pilot_run = 0
    for pos in range(cfg.frame_len):
        if pos < cfg.uw_len:
            kind = TYPE_UW
        elif pos < hdr_end:
            kind = TYPE_HDR
        elif cfg.pilot_len and ((pilot_run == 0 and data_run == cfg.pilot_spacing)
                                or (0 < pilot_run < cfg.pilot_len)):
            kind = TYPE_PILOT
        else:
            kind = TYPE_DATA
        if kind == TYPE_DATA:
            data_run = 1 if pilot_run else data_run + 1
            pilot_run = 0
        elif kind == TYPE_PILOT:
            pilot_run += 1
        else:
            data_run = 0
            pilot_run = 0
        types[pos] = kind
    return types


def quantize(x, shift):
    """Round half to even by a right shift and saturate to INT8."""
    x = np.asarray(x, dtype=np.int64)
    if shift == 0:
        y = x
    else:
        floor = x >> shift
        rest = x - (floor << shift)
        half = 1 << (shift - 1)
        up = (rest > half) | ((rest == half) & ((floor & 1) == 1))
        y = floor + up.astype(np.int64)
    return np.clip(y, -128, 127)


class Episode:
    """One lock episode as the stream carries it and as the sequencer repairs it."""

    def __init__(self):
        self.items = []
        self.symbols = []


def make_episode(cfg, rng, frames, first_frame, skips=(), inserts=(), tag_prob=0.0,
                 lost_at=None):
    """Items of an episode and the repaired symbol list.

    skips and inserts are global symbol indices inside the episode. lost_at is the index of
    the first symbol that is not received (lock lost before it)."""
    types = frame_types(cfg)
    total = frames * cfg.frame_len
    ep = Episode()
    skips = set(skips)
    inserts = set(inserts)
    received = total if lost_at is None else lost_at
    marks = []
    for n in range(total):
        frame = first_frame + n // cfg.frame_len
        pos = n % cfg.frame_len
        desc = frame % 16
        kind = int(types[pos])
        raw = rng.integers(-32768, 32768, size=4)
        tags = (rng.random(2) < tag_prob).astype(int)
        if n < received:
            if n in skips:
                ep.symbols.append(dict(smp=[0, 0, 0, 0], tag=[1, 1], type=kind, pos=pos,
                                       desc=desc, frame=frame, place=True))
                marks.append(("skip", len(ep.symbols) - 1))
                continue
            slip = SKIP if (n - 1) in skips and n - 1 >= 0 else 0
            ep.items.append((raw[0], raw[1], tags[0], 0, slip, kind, pos, desc))
            ep.items.append((raw[2], raw[3], tags[1], 1, 0, kind, pos, desc))
            q = quantize(raw, cfg.qshift)
            ep.symbols.append(dict(smp=[int(v) for v in q], tag=[int(t) for t in tags],
                                   type=kind, pos=pos, desc=desc, frame=frame, place=False))
            if n in inserts:
                extra = rng.integers(-32768, 32768, size=4)
                ep.items.append((extra[0], extra[1], 0, 0, INSERT, kind, pos, desc))
                ep.items.append((extra[2], extra[3], 0, 1, 0, kind, pos, desc))
                marks.append(("insert", len(ep.symbols)))
        else:
            ep.symbols.append(dict(smp=[0, 0, 0, 0], tag=[1, 1], type=kind, pos=pos,
                                   desc=desc, frame=frame, place=True))
    # Neighbour erasure around every repair
    count = len(ep.symbols)
    for kind, index in marks:
        if kind == "skip":
            span = range(index - cfg.slip_erase, index + cfg.slip_erase + 1)
        else:
            span = range(index - cfg.slip_erase, index + cfg.slip_erase)
        for k in span:
            if 0 <= k < count:
                ep.symbols[k]["tag"] = [1, 1]
    return ep


def network(cfg, rng):
    """Layer descriptors, weights and row parameters of the test network."""
    if cfg.net in ("select_on", "select_mid"):
        phase = 0 if cfg.net == "select_on" else 1
        w = np.zeros((cfg.k1, 32), dtype=np.int64)
        wq = np.zeros((cfg.k1, 32), dtype=np.int64)
        for r in range(cfg.step):
            w[cfg.lead + 2 * r + phase, r] = 1
        layers = [dict(k=cfg.k1, n=cfg.step, act=0, shift=0, first=0, w=w, wq=wq,
                       bias_i=np.zeros(32, np.int64), bias_q=np.zeros(32, np.int64),
                       scale=np.ones(32, np.int64))]
        return layers
    # The narrow network has one hidden layer of a single output
    sizes = [cfg.k1, 1, cfg.step] if cfg.net == "narrow" else [cfg.k1, 32, 32, cfg.step]
    layers = []
    first = 0
    for l in range(len(sizes) - 1):
        k, n = sizes[l], sizes[l + 1]
        w = np.zeros((k, 32), dtype=np.int64)
        wq = np.zeros((k, 32), dtype=np.int64)
        w[:, :n] = rng.integers(-127, 128, size=(k, n))
        wq[:, :n] = rng.integers(-127, 128, size=(k, n))
        layers.append(dict(k=k, n=n, act=1 if l < len(sizes) - 2 else 0,
                           shift=int(rng.integers(9, 13)),
                           first=first, w=w, wq=wq,
                           bias_i=rng.integers(-4000, 4000, size=32),
                           bias_q=rng.integers(-4000, 4000, size=32),
                           scale=rng.integers(1, 64, size=32)))
        first += k
    return layers


def post(acc, bias, scale, shift, act):
    s = (acc + bias) * scale
    if shift == 0:
        t = s
    else:
        q = s >> shift
        rest = s - (q << shift)
        half = 1 << (shift - 1)
        t = q + ((rest > half) | ((rest == half) & ((q & 1) == 1))).astype(np.int64)
    y = np.clip(t, -128, 127)
    if act == 1:
        y = np.maximum(y, 0)
    return y


def run_network(layers, xi, xq):
    """Integer model of the engine and post-processing for one window."""
    for layer in layers:
        k, n = layer["k"], layer["n"]
        a = layer["w"][:k, :]
        b = layer["wq"][:k, :]
        ci = xi[:k]
        cq = xq[:k]
        acc_i = ci @ a - cq @ b
        acc_q = cq @ a + ci @ b
        yi = post(acc_i, layer["bias_i"], layer["scale"], layer["shift"], layer["act"])
        yq = post(acc_q, layer["bias_q"], layer["scale"], layer["shift"], layer["act"])
        xi, xq = yi[:n], yq[:n]
    return xi, xq


def fallback_banks(cfg, ep):
    """Bank of every window of one episode from the power rule and the hysteresis.

    The primary bank is 0 and both banks are usable. With dist_mode 1 the report of a window is one
    symbol at distance 1000 on bank 0 and 0 on bank 1, against DIST_HI0 and a bank-1 range of
    0 to 65535."""
    banks = []
    state, run = 0, 0
    for w, xi, xq, wtag, bad in window_inputs(cfg, ep):
        held = bad or bool(np.any(wtag))
        power = int(np.sum(xi * xi + xq * xq))
        in_range = cfg.pwr_lo * cfg.k1 <= power <= cfg.pwr_hi * cfg.k1
        dist_out = False
        if cfg.dist_mode and w >= cfg.dist_lag:
            dist_out = banks[w - cfg.dist_lag] == 0 and 1000 > cfg.dist_hi0
        out = not held and (not in_range or dist_out)
        inside = not held and not out
        if state == 0 and out:
            run += 1
            if run >= cfg.hyst_enter:
                state, run = 1, 0
        elif state == 0 and inside:
            run = 0
        elif state == 1 and inside:
            run += 1
            if run >= cfg.hyst_exit:
                state, run = 0, 0
        elif state == 1 and out:
            run = 0
        banks.append(state)
    if getattr(cfg, "fill_mark", 0xFFFF) == 0:
        size = cfg.batch if cfg.batch else cfg.cols
        for b in range(0, len(banks), size):
            if len(set(banks[b:b + size])) > 1:
                banks[b:b + size] = [1] * len(banks[b:b + size])
    return banks


def window_inputs(cfg, ep):
    """Inputs, tags and the lead flag of every window of one episode."""
    count = len(ep.symbols)
    smp = np.zeros((2 * count, 2), dtype=np.int64)
    tag = np.zeros(2 * count, dtype=np.int64)
    for n, s in enumerate(ep.symbols):
        smp[2 * n] = s["smp"][0:2]
        smp[2 * n + 1] = s["smp"][2:4]
        tag[2 * n:2 * n + 2] = s["tag"]
    for w in range(count // cfg.step):
        start = 2 * cfg.step * w - cfg.lead
        idx = np.arange(start, start + cfg.k1)
        inside = (idx >= 0) & (idx < 2 * count)
        bad = bool(np.any(idx < 0))
        xi = np.where(inside, smp[np.clip(idx, 0, 2 * count - 1), 0], 0)
        xq = np.where(inside, smp[np.clip(idx, 0, 2 * count - 1), 1], 0)
        wtag = np.where(inside, tag[np.clip(idx, 0, 2 * count - 1)], 1)
        yield w, xi, xq, wtag, bad


def expected(cfg, episodes, layers, nets=None, banks=None):
    """Expected output symbols of every episode, in stream order.

    With nets and banks (one bank list per episode), window w runs nets[banks[w]]."""
    rows = []
    for e_idx, ep in enumerate(episodes):
        count = len(ep.symbols)
        smp = np.zeros((2 * count, 2), dtype=np.int64)
        tag = np.zeros(2 * count, dtype=np.int64)
        for n, s in enumerate(ep.symbols):
            smp[2 * n] = s["smp"][0:2]
            smp[2 * n + 1] = s["smp"][2:4]
            tag[2 * n:2 * n + 2] = s["tag"]
        windows = count // cfg.step
        for w in range(windows):
            start = 2 * cfg.step * w - cfg.lead
            idx = np.arange(start, start + cfg.k1)
            inside = (idx >= 0) & (idx < 2 * count)
            bad = bool(np.any(idx < 0))
            xi = np.where(inside, smp[np.clip(idx, 0, 2 * count - 1), 0], 0)
            xq = np.where(inside, smp[np.clip(idx, 0, 2 * count - 1), 1], 0)
            wtag = np.where(inside, tag[np.clip(idx, 0, 2 * count - 1)], 1)
            bank = banks[e_idx][w] if banks else 0
            yi, yq = run_network(nets[bank] if nets else layers, xi, xq)
            tagged = np.nonzero(wtag)[0]
            for j in range(cfg.step):
                s = ep.symbols[cfg.step * w + j]
                centre = cfg.lead + 2 * j
                if cfg.reach >= 128:
                    near = len(tagged) > 0
                else:
                    near = bool(np.any(np.abs(tagged - centre) <= cfg.reach))
                erase = int(bad or near)
                rows.append(dict(i=int(yi[j]), q=int(yq[j]), erase=erase, type=s["type"],
                                 desc=s["desc"], fstart=int(s["pos"] == 0),
                                 flast=int(s["pos"] == cfg.frame_len - 1),
                                 wlast=int(j == cfg.step - 1), frame=s["frame"], pos=s["pos"],
                                 place=s["place"], window=w, bank=bank))
    return rows


def pack_items(cfg, rng, items, lock, full_rate=False, idle_prob=0.3):
    """Stimulus lines with up to LANES items per clock."""
    lines = []
    k = 0
    while k < len(items):
        if full_rate:
            n = cfg.lanes
        else:
            n = 0 if rng.random() < idle_prob else int(rng.integers(1, cfg.lanes + 1))
        chunk = items[k:k + n]
        k += len(chunk)
        lines.append((len(chunk), lock, chunk))
    return lines


def idle_lines(cfg, count, lock=0):
    return [(0, lock, [])] * count


def garbage_lines(cfg, rng, count, lock):
    lines = []
    for _ in range(count):
        n = int(rng.integers(0, cfg.lanes + 1))
        chunk = []
        for m in range(n):
            chunk.append((int(rng.integers(-30000, 30000)), int(rng.integers(-30000, 30000)),
                          0, m % 2, 0, 3, int(rng.integers(1, cfg.frame_len)), 0))
        lines.append((n, lock, chunk))
    return lines


def write_run(out, cfg, lines, layers, expect_rows, extra=None, fb_layers=None,
              params_extra=None):
    """Write a scenario. Bank 1 holds fb_layers (one layer) when given, else a copy of bank 0.
    params_extra adds or replaces harness parameters."""
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "stim.txt"), "w") as f:
        for n, lock, chunk in lines:
            fields = [str(n), str(lock)]
            for lane in range(cfg.lanes):
                if lane < len(chunk):
                    fields += [str(int(v)) for v in chunk[lane]]
                else:
                    fields += ["0"] * 8
            f.write(" ".join(fields) + "\n")
    params = dict(qshift=cfg.qshift, slip_erase=cfg.slip_erase, batch=cfg.batch,
                  reach=cfg.reach, k1=cfg.k1, lead=cfg.lead, step=cfg.step,
                  frame_len=cfg.frame_len, uw_len=cfg.uw_len, hdr_rep=cfg.hdr_rep,
                  pilot_len=cfg.pilot_len, pilot_spacing=cfg.pilot_spacing,
                  layers=len(layers), ready_pct=cfg.ready_pct, stall_at=cfg.stall_at,
                  stall_len=cfg.stall_len, expect=len(expect_rows))
    for key in ("pwr_lo", "pwr_hi", "hyst_enter", "hyst_exit", "fill_mark", "bank_valid",
                "load_req", "load_at", "load_bank", "swap_at", "dist_mode", "dist_lag",
                "dist_hi0", "drop_ok", "commit_line"):
        params[key] = getattr(cfg, key)
    params["fb_layers"] = 0
    if fb_layers:
        fb = fb_layers[0]
        params.update(fb_layers=1, fb_k=fb["k"], fb_n=fb["n"], fb_act=fb["act"],
                      fb_shift=fb["shift"], fb_first=fb["first"])
    names = ["k0", "k1l", "k2", "k3"]
    for l, layer in enumerate(layers):
        params[names[l]] = layer["k"]
        params["n%d" % l] = layer["n"]
        params["act%d" % l] = layer["act"]
        params["sh%d" % l] = layer["shift"]
        params["first%d" % l] = layer["first"]
    params.update(params_extra or {})
    with open(os.path.join(out, "params.txt"), "w") as f:
        for key, value in params.items():
            f.write("%s %d\n" % (key, value))
    words = np.zeros((512, 32, 2), dtype=np.int64)
    par = [0] * 256
    banks = [layers, fb_layers if fb_layers else layers]
    for b, net in enumerate(banks):
        for l, layer in enumerate(net):
            for k in range(layer["k"]):
                words[256 * b + layer["first"] + k, :, 0] = layer["w"][k]
                words[256 * b + layer["first"] + k, :, 1] = layer["wq"][k]
            for r in range(32):
                par[128 * b + 32 * l + r] = ((int(layer["scale"][r]) & 0xFFFF) << 64) | \
                    ((int(layer["bias_q"][r]) & 0xFFFFFFFF) << 32) | \
                    (int(layer["bias_i"][r]) & 0xFFFFFFFF)
    with open(os.path.join(out, "wt.hex"), "w") as f:
        for w in range(512):
            value = 0
            for r in range(32):
                part = ((int(words[w, r, 1]) & 0xFF) << 8) | (int(words[w, r, 0]) & 0xFF)
                value |= part << (16 * r)
            f.write("%0128x\n" % value)
    with open(os.path.join(out, "par.hex"), "w") as f:
        for value in par:
            f.write("%020x\n" % value)
    write_rows(os.path.join(out, "expect.txt"), expect_rows)
    if extra:
        with open(os.path.join(out, "extra.txt"), "w") as f:
            for key, value in extra.items():
                f.write("%s %d\n" % (key, value))
    print("gen: %d stimulus clocks, %d expected symbols" % (len(lines), len(expect_rows)))


ROW_KEYS = ["i", "q", "erase", "type", "desc", "fstart", "flast", "wlast", "frame", "pos", "place",
            "window", "bank"]


def write_rows(path, rows):
    with open(path, "w") as f:
        for row in rows:
            f.write(" ".join(str(int(row[k])) for k in ROW_KEYS) + "\n")


def load(out):
    exp = np.loadtxt(os.path.join(out, "expect.txt"), dtype=np.int64, ndmin=2)
    got = np.loadtxt(os.path.join(out, "out.txt"), dtype=np.int64, ndmin=2)
    stats = {}
    with open(os.path.join(out, "stats.txt")) as f:
        for line in f:
            key, value = line.split()
            stats[key] = int(value)
    return exp, got, stats


def compare(exp, got, allow_extra_erase=False, must_erase=None, allow=None, check_bank=False):
    """Compare output symbols with the expected rows, return a list of errors."""
    errors = []
    if len(got) != len(exp):
        errors.append("symbol count %d, expected %d" % (len(got), len(exp)))
        return errors
    # Columns of out.txt: i q erase type desc bank fstart flast wlast
    for n in range(len(exp)):
        e = exp[n]
        g = got[n]
        where = "symbol %d (frame %d pos %d window %d)" % (n, e[8], e[9], e[11])
        if (g[3], g[4], g[6], g[7], g[8]) != (e[3], e[4], e[5], e[6], e[7]):
            errors.append("%s: type/desc/fstart/flast/wlast %s, expected %s"
                          % (where, (g[3], g[4], g[6], g[7], g[8]), (e[3], e[4], e[5], e[6], e[7])))
        forced = must_erase is not None and must_erase[n]
        if e[2] or forced:
            if not g[2]:
                errors.append("%s: not erased" % where)
        elif g[2]:
            if not allow_extra_erase and not (allow is not None and allow[n]):
                errors.append("%s: erased, expected clean" % where)
        elif (g[0], g[1]) != (e[0], e[1]):
            errors.append("%s: value (%d, %d), expected (%d, %d)" % (where, g[0], g[1], e[0], e[1]))
        if check_bank and g[5] != e[12]:
            errors.append("%s: bank %d, expected %d" % (where, g[5], e[12]))
        if len(errors) > 20:
            break
    return errors


def killed_suffix(exp, got, limit):
    """Windows at the end of each episode that were discarded at loss of lock.

    A window is discarded when every symbol of it is erased although clean symbols were
    expected. Only a run that reaches the episode end counts, and the run may be at most
    limit windows long. Returns a mask of symbols allowed to be erased and the run lengths."""
    allow = np.zeros(len(exp), dtype=bool)
    runs = []
    if len(got) != len(exp):
        return allow, runs
    # Episode ends are where the window index restarts or the table ends
    window = exp[:, 11]
    ends = [n for n in range(1, len(exp)) if window[n] < window[n - 1]] + [len(exp)]
    begin = 0
    for end in ends:
        n = end
        count = 0
        while n > begin:
            w = window[n - 1]
            first = n - 1
            while first > begin and window[first - 1] == w:
                first -= 1
            if not np.all(got[first:n, 2] == 1):
                break
            n = first
            count += 1
        count = min(count, limit)
        if count:
            last_windows = sorted(set(window[begin:end]))[-count:]
            allow[begin:end] = np.isin(window[begin:end], last_windows)
        runs.append(count)
        begin = end
    return allow, runs
