"""Stimulus, float reference and log parsing shared by the matched-filter tests."""
import numpy as np
import scipy.signal

N = 256
HOP = 128
COEF_ONE = 1 << 14
BITREV = np.array([int("{:08b}".format(i)[::-1], 2) for i in range(N)])


def rrc_taps(alpha, sps, ntaps=129):
    """Root-raised-cosine taps centred on tap (ntaps - 1) / 2, unit DC gain."""
    t = (np.arange(ntaps) - (ntaps - 1) / 2) / sps
    h = np.zeros(ntaps)
    for i, ti in enumerate(t):
        if abs(ti) < 1e-12:
            h[i] = 1 - alpha + 4 * alpha / np.pi
        elif abs(abs(ti) - 1 / (4 * alpha)) < 1e-9:
            h[i] = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                         + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
        else:
            h[i] = (np.sin(np.pi * ti * (1 - alpha)) + 4 * alpha * ti * np.cos(np.pi * ti * (1 + alpha))) / \
                   (np.pi * ti * (1 - (4 * alpha * ti) ** 2))
    return h / np.sum(h)


def coef_words(h):
    """Store-order coefficients (address m holds bin bitrev(m)) as Q2.14 I and Q."""
    spectrum = np.fft.fft(h, N)[BITREV]
    c_i = np.clip(np.round(spectrum.real * COEF_ONE), -32768, 32767).astype(int)
    c_q = np.clip(np.round(spectrum.imag * COEF_ONE), -32768, 32767).astype(int)
    return c_i, c_q


def shaped_qpsk(rng, alpha, sps, count, rms):
    """RRC-shaped QPSK at the given RMS per component, rounded to 16 bits."""
    nsym = count // sps + 64
    up = np.zeros(nsym * sps, complex)
    up[::sps] = rng.choice([-1, 1], nsym) + 1j * rng.choice([-1, 1], nsym)
    s = scipy.signal.lfilter(rrc_taps(alpha, sps), 1, up)[64 * sps:64 * sps + count]
    s = s / np.sqrt(np.mean(np.abs(s) ** 2) / 2) * rms
    return np.clip(np.round(s.real), -32768, 32767).astype(int) + \
        1j * np.clip(np.round(s.imag), -32768, 32767).astype(int)


class Stim:
    """Writes the command file that the testbench plays, one command per line."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.lines = []

    def reset(self, clocks=4):
        self.lines.append("R %d" % clocks)

    def wait(self, clocks):
        self.lines.append("W %d" % clocks)

    def config(self, word):
        self.lines.append("G %d" % word)

    def load(self, h):
        c_i, c_q = coef_words(h)
        self.lines.append("A 0")
        for m in range(N):
            self.lines.append("D %d %d" % (c_i[m], c_q[m]))

    def commit(self):
        self.lines.append("K")

    def clear(self):
        self.lines.append("P")

    def beats(self, x, tags, counts):
        """Play samples x with tags using the per-clock counts (0..lanes)."""
        pos = 0
        for cnt in counts:
            fields = []
            for lane in range(self.lanes):
                if lane < cnt:
                    v = x[pos + lane]
                    fields += [int(v.real), int(v.imag), int(tags[pos + lane])]
                else:
                    fields += [0, 0, 0]
            self.lines.append("B %d %s" % (cnt, " ".join(str(f) for f in fields)))
            pos += cnt
        assert pos == len(x), (pos, len(x))

    def end(self, drain=3000):
        self.lines.append("E %d" % drain)

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def counts_for_rate(lanes, num, den, total):
    """Per-clock counts giving num/den samples per clock until total samples are sent."""
    counts = []
    acc = 0
    sent = 0
    while sent < total:
        acc += num
        cnt = min(acc // den, lanes, total - sent)
        acc -= cnt * den
        counts.append(cnt)
        sent += cnt
    return counts


def parse_log(path):
    """Return segments (one per reset) of outputs, commits and status lines."""
    segments = [dict(out=[], commits=[], peak=None, ovf=None, inputs=[])]
    with open(path) as handle:
        for line in handle:
            f = line.split()
            if not f:
                continue
            if f[0] == "X":
                segments.append(dict(out=[], commits=[], peak=None, ovf=None, inputs=[]))
            elif f[0] == "O":
                segments[-1]["out"].append((int(f[1]), int(f[2]), int(f[3]), int(f[4])))
            elif f[0] == "I":
                segments[-1]["inputs"].append((int(f[1]), int(f[2])))
            elif f[0] == "C":
                segments[-1]["commits"].append((int(f[1]), int(f[2])))
            elif f[0] == "S":
                segments[-1]["peak"] = int(f[1])
                segments[-1]["ovf"] = int(f[2])
    return segments


def reference(x, filters, boundaries):
    """Float64 causal filtering of x, block b using filters[k] for the k-th boundary at or below 128 b."""
    y = np.zeros(len(x), complex)
    for k, h in enumerate(filters):
        start = boundaries[k]
        stop = boundaries[k + 1] if k + 1 < len(boundaries) else len(x)
        if stop > start:
            y[start:stop] = scipy.signal.lfilter(h, 1, x)[start:stop]
    return y


def sqnr_db(ref, got):
    err = np.sum(np.abs(got - ref) ** 2)
    return float("inf") if err == 0 else 10 * np.log10(np.sum(np.abs(ref) ** 2) / err)


def widened_tags(tags, delay, span):
    """Output tag n is set when any input tag lies in [n - delay - span, n - delay + span]."""
    out = np.zeros(len(tags), bool)
    idx = np.nonzero(tags)[0]
    for j in idx:
        lo = j + delay - span
        hi = j + delay + span
        out[max(lo, 0):max(min(hi + 1, len(tags)), 0)] = True
    return out
