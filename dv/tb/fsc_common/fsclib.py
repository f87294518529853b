"""Stimulus and result helpers for the frame sync testbenches."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "..", "model"))
from pkd_model import waveform as wf  # noqa: E402

SLIP_SKIP = 1
SLIP_INSERT = 2
# Stimulus operation bits of the harness
OP_RESET = 1
OP_CFG_NEXT = 0x100
AMP = 12000.0
MODE_TABLE = [wf.MOD_QPSK, wf.MOD_8PSK, wf.MOD_16APSK, wf.MOD_32APSK] * 4


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default=None)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    return args


def fail(reason):
    print("TEST FAILED: %s" % reason, flush=True)
    sys.exit(1)


# Register images

def default_format(**changes):
    fields = dict(frame_len=1024, uw_len=64, uw_pattern=0x1EE69D58_F3C2A64B,
                  hdr_rep=3, pilot_len=16, pilot_spacing=224,
                  mode_table=tuple(MODE_TABLE))
    fields.update(changes)
    return wf.FrameFormat(**fields)


def cfg_words(fmt, confirm_n=2, miss_n=3, freq_en=1, accept_frac=0x4000,
              corr_shift=7, kp=0x6000, ki=0x1000, slip_thresh=0x2000,
              snr_avg=6, fll_shift=1, nvar_shift=8, fine_en=0, fine_uw=1,
              fine_pilot=1, seg_thresh=0x0C00):
    pattern = fmt.uw_pattern
    words = [(pattern >> (32 * k)) & 0xFFFFFFFF for k in range(4)]
    words.append(fmt.uw_len | (fmt.hdr_rep << 8) | (confirm_n << 12)
                 | (miss_n << 16) | (freq_en << 24) | (fine_en << 25)
                 | (fine_uw << 26) | (fine_pilot << 28))
    words.append(fmt.frame_len | (fmt.pilot_len << 16))
    words.append(fmt.pilot_spacing)
    words.append(accept_frac | (corr_shift << 16))
    words.append(kp | (ki << 16))
    words.append(slip_thresh | (snr_avg << 16) | (fll_shift << 20)
                 | (nvar_shift << 24))
    words.append(seg_thresh)
    return words


def mode_word(fmt):
    word = 0
    for mode, modulation in enumerate(fmt.mode_table):
        word |= modulation << (2 * mode)
    return word


def write_cfg(out, fmt, page1_table=None, **fields):
    """Configuration words, then the mode table word of page 0 and of page 1."""
    write_cfgs(out, [(fmt, page1_table, fields)])


def write_cfgs(out, blocks):
    """One block per (format, page 1 table, fields), the first read at the start and each other
    one at a reset marked with OP_CFG_NEXT."""
    with open(os.path.join(out, "cfg.txt"), "w") as handle:
        for fmt, page1_table, fields in blocks:
            for word in cfg_words(fmt, **fields):
                handle.write("%08x\n" % word)
            handle.write("%08x\n" % mode_word(fmt))
            other = fmt if page1_table is None else wf.FrameFormat(mode_table=tuple(page1_table))
            handle.write("%08x\n" % mode_word(other))


# Symbol streams

class Stream:
    """T/2 items with the truth of each one."""

    def __init__(self):
        self.i = []
        self.q = []
        self.tag = []
        self.mid = []
        self.slip = []
        self.kind = []
        self.pos = []
        self.frame = []
        self.mode = []
        self.sym = []
        self.phase = []
        self.ops = {}
        self.segment_start = []
        self.dense = []
        self.rate = []

    def mark_op(self, op):
        self.ops[len(self.i)] = self.ops.get(len(self.i), 0) | op


def frame_symbols(fmt, modes, rng, hdr_errors=0, kill_uw=()):
    frames = wf.build_frames(fmt, modes, rng)
    symbols = frames["symbols"].copy()
    header_end = fmt.uw_len + 4 * fmt.hdr_rep
    for number in range(len(modes)):
        base = number * fmt.frame_len
        if number in kill_uw:
            symbols[base:base + fmt.uw_len] = 1 - 2 * rng.integers(0, 2, fmt.uw_len)
        for bit in range(4):
            if hdr_errors:
                start = base + fmt.uw_len + bit * fmt.hdr_rep
                flips = rng.choice(fmt.hdr_rep, hdr_errors, replace=False)
                symbols[start + flips] *= -1
        assert header_end <= fmt.frame_len
    return frames, symbols


def add_segment(stream, fmt, modes, rng, esn0_db=None, freq=0.0, phase0=0.3,
                phase_noise=0.0, jumps=(), lead=300, hdr_errors=0, kill_uw=(),
                slips=(), erase=(), noise_only=0, inject_uw_at=None, amp=AMP,
                dense=False, extra_phase=None, overwrite=(), patch=(), rate=None):
    """Append lead symbols, frames and their T/2 items to stream.

    freq is in turns per symbol, phase_noise the Wiener step in radians per
    symbol, jumps a list of (symbol index in segment, radians), slips a list
    of (symbol index, "skip" or "insert"), an insert listed n times repeating
    its symbol n times, and erase a list of (symbol index,
    length) whose items are tagged and zeroed. extra_phase, when given, holds
    radians added to the carrier phase of each symbol. overwrite and patch are lists of (symbol
    index in segment, symbols) sent in place of the frame's own symbols, which keep their truth,
    and rate, when given, is the mean number of items per clock of the segment.
    """
    if noise_only:
        count = noise_only
        symbols = np.zeros(count, dtype=complex)
        types = np.full(count, -1)
        positions = np.full(count, -1)
        numbers = np.full(count, -1)
        frame_modes = np.full(count, -1)
        if inject_uw_at is not None:
            symbols[inject_uw_at:inject_uw_at + fmt.uw_len] = fmt.uw_symbols()
    else:
        frames, body = frame_symbols(fmt, modes, rng, hdr_errors, kill_uw)
        lead_symbols = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, lead))
        symbols = np.concatenate([lead_symbols, body])
        types = np.concatenate([np.full(lead, -1), frames["types"]])
        positions = np.concatenate([np.full(lead, -1), frames["positions"]])
        numbers = np.concatenate([np.full(lead, -1), frames["frames"]])
        frame_modes = np.concatenate([np.full(lead, -1),
                                      np.asarray(modes)[frames["frames"]]])
    symbols = np.asarray(symbols, dtype=complex)
    for start, values in overwrite:
        symbols[start:start + len(values)] = values
    count = len(symbols)
    for start, values in patch:
        symbols[start:start + len(values)] = values
    n = np.arange(count + 1, dtype=float)
    theta = phase0 + 2 * np.pi * freq * n
    if phase_noise:
        theta = theta + np.concatenate([[0.0], np.cumsum(rng.normal(0, phase_noise, count))])
    for start, radians in jumps:
        theta[start:] += radians
    if extra_phase is not None:
        theta = theta + extra_phase[:count + 1]
    nxt = np.concatenate([symbols[1:], [0]])
    mids = 0.5 * (symbols + nxt)
    mid_theta = 0.5 * (theta[:-1] + theta[1:])
    on = symbols * np.exp(1j * theta[:-1])
    md = mids * np.exp(1j * mid_theta)
    if esn0_db is not None or noise_only:
        sigma2 = 10.0 ** (-(esn0_db if esn0_db is not None else 0.0) / 10.0)
        if noise_only and esn0_db is None:
            sigma2 = 1.0
        on = on + np.sqrt(sigma2 / 2) * (rng.normal(size=count) + 1j * rng.normal(size=count))
        md = md + np.sqrt(sigma2 / 2) * (rng.normal(size=count) + 1j * rng.normal(size=count))
    erased = np.zeros(count, dtype=bool)
    for start, length in erase:
        erased[start:start + length] = True
    on[erased] = 0
    md[erased] = 0
    skip_at = {s for s, kind in slips if kind == "skip"}
    inserts = {}
    for start, kind in slips:
        if kind == "insert":
            inserts[start] = inserts.get(start, 0) + 1
    stream.segment_start.append(len(stream.i))
    pending_skip = False
    for k in range(count):
        if k in skip_at:
            pending_skip = True
            continue
        repeats = 1 + inserts.get(k, 0)
        for rep in range(repeats):
            for is_mid, value, th in ((0, on[k], theta[k]), (1, md[k], mid_theta[k])):
                slip = 0
                if not is_mid:
                    if pending_skip:
                        slip = SLIP_SKIP
                        pending_skip = False
                    elif rep >= 1:
                        slip = SLIP_INSERT
                stream.i.append(int(np.clip(np.round(value.real * amp), -32768, 32767)))
                stream.q.append(int(np.clip(np.round(value.imag * amp), -32768, 32767)))
                stream.tag.append(int(erased[k]))
                stream.mid.append(is_mid)
                stream.slip.append(slip)
                stream.kind.append(int(types[k]))
                stream.pos.append(int(positions[k]))
                stream.frame.append(int(numbers[k]))
                stream.mode.append(int(frame_modes[k]))
                stream.sym.append(symbols[k] if not is_mid else mids[k])
                stream.phase.append(th)
                stream.dense.append(dense)
                stream.rate.append(rate)
    return stream


def write_stim(out, stream, lanes, rng, full=False):
    """Pack the items into clocks, up to lanes per clock."""
    total = len(stream.i)
    index = 0
    lines = []
    while index < total:
        if full or stream.dense[index]:
            count = lanes
        elif stream.rate[index] is not None:
            whole = int(stream.rate[index])
            count = min(lanes, whole + int(rng.random() < stream.rate[index] - whole))
        else:
            count = int(rng.choice(np.arange(lanes + 1),
                                   p=_count_weights(lanes)))
        op = 0
        stop = min(index + count, total)
        for j in range(index, stop):
            if j in stream.ops and j != index:
                stop = j
                break
        if index in stream.ops:
            op = stream.ops.pop(index)
            if op & OP_RESET:
                lines.append((OP_RESET | (op & OP_CFG_NEXT), 0, []))
                for _ in range(8):
                    lines.append((OP_RESET, 0, []))
                op &= ~(OP_RESET | OP_CFG_NEXT)
        fields = []
        for j in range(index, stop):
            flag = stream.tag[j] | (stream.mid[j] << 1) | (stream.slip[j] << 2)
            fields.append((stream.i[j] & 0xFFFF, stream.q[j] & 0xFFFF, flag))
        lines.append((op, len(fields), fields))
        index = stop
    with open(os.path.join(out, "stim.txt"), "w") as handle:
        for op, count, fields in lines:
            text = ["%x %x" % (op, count)]
            for lane in range(lanes):
                if lane < len(fields):
                    text.append("%x %x %x" % fields[lane])
                else:
                    text.append("0 0 0")
            handle.write(" ".join(text) + "\n")
    np.savez(os.path.join(out, "truth.npz"),
             kind=np.array(stream.kind), pos=np.array(stream.pos),
             frame=np.array(stream.frame), mode=np.array(stream.mode),
             sym=np.array(stream.sym), phase=np.array(stream.phase),
             mid=np.array(stream.mid), tag=np.array(stream.tag),
             slip=np.array(stream.slip), in_i=np.array(stream.i), in_q=np.array(stream.q),
             segment_start=np.array(stream.segment_start))
    print("wrote %d clocks of %d items" % (len(lines), total), flush=True)


def _count_weights(lanes):
    weights = np.ones(lanes + 1)
    weights[-1] = 4.0 * lanes
    return weights / weights.sum()


# Results

def load_out(out):
    path = os.path.join(out, "out.txt")
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if data.size == 0:
        fail("no output items")
    names = ["cycle", "i", "q", "tag", "mid", "slip", "type", "pos", "desc",
             "lock", "dtab"]
    return {name: data[:, k] for k, name in enumerate(names)}


def load_events(out):
    events = []
    with open(os.path.join(out, "events.txt")) as handle:
        for line in handle:
            parts = line.split()
            events.append((int(parts[0]), parts[1], [int(v) for v in parts[2:]]))
    return events


def load_truth(out):
    return dict(np.load(os.path.join(out, "truth.npz")))


def segments(out):
    """Output and truth of each reset-separated segment, aligned item by item."""
    res = load_out(out)
    truth = load_truth(out)
    events = load_events(out)
    resets = [c for c, name, _ in events if name == "reset"]
    bounds = [-1]
    for cycle in resets:
        if cycle != bounds[-1] + 1:
            bounds.append(cycle)
        else:
            bounds[-1] = cycle
    starts = list(truth["segment_start"]) + [len(truth["pos"])]
    if len(bounds) != len(starts) - 1:
        fail("saw %d resets for %d segments" % (len(bounds) - 1, len(starts) - 1))
    bounds.append(1 << 62)
    parts = []
    for k in range(len(starts) - 1):
        keep = (res["cycle"] > bounds[k]) & (res["cycle"] < bounds[k + 1])
        r = {name: v[keep] for name, v in res.items()}
        count = len(r["cycle"])
        if count > starts[k + 1] - starts[k]:
            fail("segment %d has more items out than in" % k)
        t = {name: v[starts[k]:starts[k] + count] for name, v in truth.items()
             if name != "segment_start"}
        ev = [e for e in events if bounds[k] < e[0] < bounds[k + 1]]
        parts.append((r, t, ev))
    return parts


def check_lock_start(label, res, truth, confirm_n, uw_len):
    """Lock must begin in frame confirm_n, after its unique word."""
    on = np.nonzero(res["lock"] == 1)[0]
    if len(on) == 0:
        fail("%s: never locked" % label)
    first = on[0]
    if truth["frame"][first] != confirm_n or truth["pos"][first] < uw_len - 1:
        fail("%s: lock began in frame %d at position %d, expected frame %d after its unique word"
             % (label, truth["frame"][first], truth["pos"][first], confirm_n))
    print("%s: lock began in frame %d at position %d"
          % (label, truth["frame"][first], truth["pos"][first]), flush=True)
    return first


def frame_range(truth, first, last=None):
    """Item index range of frames first to last inclusive."""
    frames = truth["frame"]
    idx = np.nonzero((frames >= first) & ((frames <= last) if last is not None else True))[0]
    return idx[0], idx[-1] + 1


def desc_fields(word):
    return {"frame": word & 0xFFFF, "mode": (word >> 16) & 0xF,
            "mod": (word >> 20) & 0x3, "page": (word >> 22) & 1}


def check_layout(res, truth, first, last, label):
    """Type and position of every item in [first, last) of the output."""
    pos = res["pos"][first:last]
    kind = res["type"][first:last]
    tpos = truth["pos"][first:last]
    tkind = truth["kind"][first:last]
    bad = np.nonzero((pos != tpos) | (kind != tkind))[0]
    if len(bad):
        k = first + bad[0]
        fail("%s: item %d has type %d pos %d, expected type %d pos %d"
             % (label, k, res["type"][k], res["pos"][k], truth["kind"][k], truth["pos"][k]))
    print("%s: %d items with exact type and position" % (label, last - first), flush=True)


# Rotator model

ATAN = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
        81, 41, 20]
KINV = 19898


def rotate(phase, i, q):
    """Derotate (i, q) by phase (2^-16 turn), as the rotator does."""
    angle = (-phase) & 0xFFFF
    quad = ((angle >> 14) + ((angle >> 13) & 1)) & 3
    rest = angle & 0x3FFF
    if rest >= 0x2000:
        rest -= 0x4000
    if quad == 0:
        x, y = i, q
    elif quad == 1:
        x, y = -q, i
    elif quad == 2:
        x, y = -i, -q
    else:
        x, y = q, -i
    x <<= 2
    y <<= 2
    z = rest << 4
    for k in range(14):
        if z >= 0:
            x, y, z = x - (y >> k), y + (x >> k), z - ATAN[k]
        else:
            x, y, z = x + (y >> k), y - (x >> k), z + ATAN[k]
    out = []
    for v in (x, y):
        r = (v * KINV + 65536) >> 17
        out.append(max(-32768, min(32767, r)))
    return out[0], out[1]


def check_rotator(out):
    """Compare the rotator probe with the model, item by item, per reset segment."""
    segs = [([], [])]
    with open(os.path.join(out, "rot.txt")) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "R":
                segs.append(([], []))
            elif parts[0] == "P":
                segs[-1][0].append((int(parts[1]), int(parts[2]), int(parts[3])))
            else:
                segs[-1][1].append((int(parts[1]), int(parts[2])))
    total = 0
    for ins, outs in segs:
        for k in range(min(len(ins), len(outs))):
            want = rotate(*ins[k])
            if want != outs[k]:
                fail("rotator item %d: phase %d in (%d, %d) gave %s, model %s"
                     % (total + k, ins[k][0], ins[k][1], ins[k][2], outs[k], want))
        total += min(len(ins), len(outs))
    if total == 0:
        fail("no rotator probe data")
    print("rotator: %d items bit-exact to the model" % total, flush=True)


def block_phase_errors(res, truth, select):
    """Phase error of each pilot block, from the mean of its derotated pilots."""
    select = np.asarray(select)
    if len(select) == 0:
        return np.zeros(0)
    y = (res["i"][select] + 1j * res["q"][select]) * np.conj(truth["sym"][select])
    breaks = np.nonzero(np.diff(select) > 2)[0] + 1
    groups = np.split(np.arange(len(select)), breaks)
    return np.array([np.angle(np.sum(y[g])) for g in groups])
