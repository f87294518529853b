"""Stimulus, reference arithmetic and result parsing for the timing-unit tests."""

import json
import os

import numpy as np

ONE = 1 << 30
SLIP_NONE, SLIP_SKIP, SLIP_INSERT = 0, 1, 2

FIELDS = {
    "step": (0, 0, 32), "recip": (1, 0, 16), "kp_shift": (1, 16, 5),
    "ki_shift": (1, 21, 5), "open_loop": (1, 26, 1), "mu_force": (1, 27, 1),
    "mon_shift": (1, 28, 4), "mu_value": (2, 0, 15), "lock_span": (2, 16, 4),
    "slip_thr": (2, 20, 8), "lock_avg": (2, 28, 3), "lock_on": (3, 0, 8), "lock_off": (3, 8, 8),
    "phase_init": (3, 16, 16), "acq_kp": (4, 0, 4), "acq_ki": (4, 4, 4),
    "track_kp": (4, 8, 4), "track_ki": (4, 12, 4), "erase_thr": (4, 16, 8),
}
SIGNED = ("acq_kp", "acq_ki", "track_kp", "track_ki")
CFG_WORDS = 5
CTL_RESTART, CTL_STEP_SKIP, CTL_STEP_INSERT = 1, 2, 4


def cfg_values(**values):
    """Every configuration field, the given ones over the test defaults."""
    defaults = dict(step=ONE, recip=1 << 13, kp_shift=10, ki_shift=20,
                    open_loop=0, mu_force=0, mon_shift=8, mu_value=0,
                    lock_span=8, lock_avg=4, slip_thr=80, lock_on=23, lock_off=8,
                    phase_init=0x8000, acq_kp=-1, acq_ki=1, track_kp=0, track_ki=2,
                    erase_thr=48)
    defaults.update(values)
    return defaults


def cfg_words(**values):
    """Pack configuration fields into the configuration words."""
    defaults = cfg_values(**values)
    words = [0] * CFG_WORDS
    for name, (word, lsb, width) in FIELDS.items():
        value = int(defaults[name])
        if name in SIGNED:
            assert -(1 << (width - 1)) <= value < (1 << (width - 1)), name
            value &= (1 << width) - 1
        assert 0 <= value < (1 << width), name
        words[word] |= value << lsb
    return words


def step_for(sps):
    """Nominal step and reciprocal for a sample rate in samples per symbol."""
    step = int(round(2.0 / sps * ONE))
    recip = int(round(sps / 2.0 * (1 << 13)))
    return step, recip


def gains_for(sps, bandwidth_shift=0):
    """Recommended loop shifts for a signal at 8192 rms."""
    kp = 10 + bandwidth_shift
    ki = int(round(19.06 + np.log2(sps))) + 2 * bandwidth_shift
    return kp, ki


class Stim:
    """Writer of the harness stimulus file."""

    def __init__(self, path, lanes):
        self.lanes = lanes
        self.handle = open(path, "w")
        self.clocks = 0

    def cfg(self, words):
        self.handle.write("C " + " ".join("%08x" % w for w in words) + "\n")

    def ctl(self, value):
        self.handle.write("K %08x\n" % value)

    def mark(self, text):
        self.handle.write("M %s\n" % text)

    def idle(self, clocks):
        self.handle.write("I %d\n" % clocks)
        self.clocks += clocks

    def reset(self, clocks):
        """Hold reset low for the next clocks, while samples go on."""
        self.handle.write("R %d\n" % clocks)

    def clock(self, i, q, tag):
        count = len(i)
        parts = ["S %d" % count]
        for lane in range(self.lanes):
            if lane < count:
                parts.append("%04x %04x %d" % (int(i[lane]) & 0xFFFF, int(q[lane]) & 0xFFFF,
                                               int(tag[lane])))
            else:
                parts.append("0000 0000 0")
        self.handle.write(" ".join(parts) + "\n")
        self.clocks += 1

    def samples(self, i, q, tag, counts):
        """Send samples in clocks of the given counts (zeros are gaps)."""
        pos = 0
        for count in counts:
            if count == 0:
                self.idle(1)
                continue
            self.clock(i[pos:pos + count], q[pos:pos + count], tag[pos:pos + count])
            pos += count
        assert pos == len(i), (pos, len(i))

    def close(self):
        self.handle.write("E\n")
        self.handle.close()


def counts_for(n, lanes, rng, mode):
    """Per-clock sample counts that add up to n."""
    out = []
    left = n
    while left > 0:
        if mode == "full":
            c = lanes
        elif mode == "random":
            c = int(rng.integers(0, lanes + 1))
        elif mode == "sparse":
            c = int(rng.choice([0, 0, 1, lanes]))
        else:
            raise ValueError(mode)
        c = min(c, left)
        out.append(c)
        left -= c
    return out


def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    den = 1.0 - (2.0 * beta * t) ** 2
    near = np.abs(den) < 1e-9
    safe = np.where(near, 1.0, den)
    value = np.sinc(t) * np.cos(np.pi * beta * t) / safe
    return np.where(near, np.pi / 4 * np.sinc(1.0 / (2.0 * beta)), value)


def qpsk(n, rng):
    return ((rng.integers(0, 2, n) * 2 - 1) + 1j * (rng.integers(0, 2, n) * 2 - 1)) / np.sqrt(2)


def matched_signal(symbols, n_samples, period, offset, beta=0.35, rms=8192.0, esn0_db=None,
                   rng=None, span=12, delay=None):
    """Matched-filter output sampled at integer sample times.

    Symbol k is centred at offset + k * period (+ delay(t) if given), in samples.
    """
    t = np.arange(n_samples, dtype=float)
    if delay is not None:
        t = t - delay(t)
    pos = (t - offset) / period
    base = np.floor(pos).astype(int)
    out = np.zeros(n_samples, dtype=complex)
    for d in range(-span, span + 1):
        k = base + d
        ok = (k >= 0) & (k < len(symbols))
        out[ok] += symbols[k[ok]] * raised_cosine(pos[ok] - k[ok], beta)
    out *= rms
    if esn0_db is not None:
        sigma = rms * np.sqrt(10 ** (-esn0_db / 10) / 2)
        out += sigma * (rng.standard_normal(n_samples) + 1j * rng.standard_normal(n_samples))
    i = np.clip(np.round(out.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(out.imag), -32768, 32767).astype(np.int64)
    return i, q


def farrow(xm1, x0, x1, x2, mu):
    """Bit-exact cubic interpolator of the design document."""
    xm1, x0, x1, x2, mu = (np.asarray(v, dtype=np.int64) for v in (xm1, x0, x1, x2, mu))
    d = x0 - x1
    e = x2 - xm1
    h = xm1 - x0
    c1 = x1 - xm1
    c3 = e + 3 * d
    c2 = h - e - 4 * d
    a2 = ((c3 * mu + (1 << 14)) >> 15) + c2
    a1 = ((a2 * mu + (1 << 14)) >> 15) + c1
    y = ((a1 * mu + (1 << 15)) >> 16) + x0
    return np.clip(y, -32768, 32767)


def nco_open_loop(n_samples, step, recip, phase_init, mu_force=0, mu_value=0):
    """Strobes of the open-loop NCO: list of (sample index, mu, mid, slip)."""
    eta = phase_init << 14
    parity = 0
    suppress = 0
    skip_pending = 0
    out = []
    for s in range(n_samples):
        after = eta - step
        strobes = 0 if after >= 0 else (1 if after >= -ONE else 2)
        frac16 = eta >> 14
        mu = mu_value if mu_force else min(0x7FFF, (frac16 * recip) >> 14)
        if strobes == 1:
            if parity == 0:
                slip = SLIP_NONE
                if skip_pending:
                    slip = SLIP_SKIP
                    skip_pending -= 1
                out.append((s, mu, 0, slip))
            elif not suppress:
                out.append((s, mu, 1, SLIP_NONE))
            suppress = 0
            parity ^= 1
        elif strobes == 2:
            if parity == 1 and not suppress:
                out.append((s, mu, 1, SLIP_NONE))
            suppress = parity
            skip_pending += 1
        eta = after % ONE
    return out


class Result:
    """Parsed harness output."""

    def __init__(self, path):
        self.items = []
        self.marks = []
        self.stats = []
        self.locks = []
        self.resets = []
        with open(path) as handle:
            for line in handle:
                parts = line.split()
                if not parts:
                    continue
                kind = parts[0]
                if kind == "O":
                    clock, count = int(parts[1]), int(parts[2])
                    for lane in range(count):
                        i, q, tag, mid, slip = (int(v) for v in parts[3 + 5 * lane:8 + 5 * lane])
                        self.items.append((clock, lane, i, q, tag, mid, slip))
                elif kind == "M":
                    self.marks.append((int(parts[1]), parts[2]))
                elif kind == "T":
                    self.stats.append((int(parts[1]), parts[2]) + tuple(int(v) for v in parts[3:]))
                elif kind == "L":
                    self.locks.append((int(parts[1]), int(parts[2])))
                elif kind == "R":
                    self.resets.append(int(parts[1]))
                else:
                    raise ValueError("unparsed line: " + line)
        self.array = np.array(self.items, dtype=np.int64).reshape(-1, 7)

    def between(self, start, end):
        a = self.array
        sel = (a[:, 0] >= start) & (a[:, 0] < end)
        return a[sel]

    def mark_clock(self, text):
        for clock, name in self.marks:
            if name == text:
                return clock
        raise KeyError(text)


def align(received, symbols, lo, hi):
    """Symbol index offset k maximizing |sum r[n] conj(a[n+k])| for k in [lo, hi)."""
    best, best_k = -1.0, lo
    n = len(received)
    for k in range(lo, hi):
        if k < 0 or k + n > len(symbols):
            continue
        c = abs(np.vdot(symbols[k:k + n], received))
        if c > best:
            best, best_k = c, k
    return best_k


def save_json(path, data):
    with open(path, "w") as handle:
        json.dump(data, handle, indent=1)


def load_json(path):
    with open(path) as handle:
        return json.load(handle)


def finish(failures):
    for text in failures:
        print("TEST FAILED: " + text)
    if failures:
        raise SystemExit(1)
    print("TEST PASSED")


def out_dir_file(out, name):
    return os.path.join(out, name)


def first_lock(res, start, end):
    """Clock of the first lock rise in [start, end), or None."""
    for clock, value in res.locks:
        if start <= clock < end and value == 1:
            return clock
    return None


def complex_items(rows):
    return (rows[:, 2] + 1j * rows[:, 3]) / 8192.0


def walk(slip, k0):
    """Symbol index of every on-time item, and which items are extra (insert code)."""
    index_of = np.zeros(len(slip), dtype=np.int64)
    extra = np.zeros(len(slip), dtype=bool)
    k = k0
    for n, code in enumerate(slip):
        if code == SLIP_SKIP:
            k += 1
        elif code == SLIP_INSERT:
            extra[n] = True
            k -= 1
        index_of[n] = k
        k += 1
    return index_of, extra


def decisions_wrong(y, a):
    decided = (np.sign(y.real) + 1j * np.sign(y.imag)) / np.sqrt(2)
    return np.abs(decided - a) > 1e-6


def timing_and_evm(y, a, symbols, first, beta=0.35, block=64):
    """Block timing estimates in symbols and the EVM in dB of aligned on-time items."""
    gain = np.vdot(a, y) / np.vdot(a, a)
    r = y / gain - a
    evm_db = 10 * np.log10(np.mean(np.abs(r) ** 2) / np.mean(np.abs(a) ** 2))
    taps = np.arange(-12, 13)
    eps = 1e-4
    slope = (raised_cosine(taps + eps, beta) - raised_cosine(taps - eps, beta)) / (2 * eps)
    full = np.convolve(symbols, slope[::-1], mode="same")
    d = full[first:first + len(a)]
    taus = []
    for b in range(len(a) // block):
        sl = slice(block * b, block * b + block)
        taus.append(np.real(np.vdot(d[sl], r[sl])) / np.real(np.vdot(d[sl], d[sl])))
    return np.array(taus), evm_db


def clean_start(slip, block):
    """Offset of the first run of block items that carry no slip code."""
    for start in range(len(slip) - block):
        if not slip[start:start + block].any():
            return start
    raise ValueError("no clean block")
