"""Framed test waveform and ADC vector files."""

import dataclasses
import os

import numpy as np

ADC_W = 12
ADC_MAX = (1 << (ADC_W - 1)) - 1
ADC_MIN = -(1 << (ADC_W - 1))

TYPE_UW = 0
TYPE_HDR = 1
TYPE_PILOT = 2
TYPE_DATA = 3

MOD_QPSK = 0
MOD_8PSK = 1
MOD_16APSK = 2
MOD_32APSK = 3
MOD_BITS = {MOD_QPSK: 2, MOD_8PSK: 3, MOD_16APSK: 4, MOD_32APSK: 5}


# Constellations

def constellation(modulation, page=None):
    """Points of the demapper's page indexed by label, pilot amplitude 1.

    With no page the demapper's reset page is used. Where the labels of a
    page repeat, the last point with a label wins.
    """
    from . import dmap
    if page is None:
        page = dmap.page_from_words(dmap.CFG_RESET)
    scale = 2.0 * max(dmap.field(page, "PILOT_AMP"), 1)
    coords = dmap.points(page, modulation)
    table = np.zeros(1 << dmap.MOD_BITS[modulation], dtype=complex)
    for (x, y), label in zip(coords, dmap.labels(page, modulation)):
        table[label] = (x + 1j * y) / scale
    return table


def default_constellation(modulation):
    return constellation(modulation)


# Frame format

@dataclasses.dataclass
class FrameFormat:
    frame_len: int = 2048
    uw_len: int = 64
    uw_pattern: int = 0x1EE69D58_F3C2A64B
    hdr_rep: int = 3
    pilot_len: int = 16
    pilot_spacing: int = 512
    mode_table: tuple = tuple([MOD_QPSK, MOD_8PSK, MOD_16APSK, MOD_32APSK] * 4)

    def check(self):
        assert 32 <= self.uw_len <= 128
        assert self.hdr_rep % 2 == 1 and 1 <= self.hdr_rep <= 15
        assert self.frame_len >= 256
        assert self.frame_len > self.uw_len + 4 * self.hdr_rep
        assert self.pilot_len == 0 or self.pilot_spacing > 0

    def layout(self):
        """Symbol type of every frame position."""
        types = np.full(self.frame_len, TYPE_DATA, dtype=np.int8)
        types[:self.uw_len] = TYPE_UW
        header_end = self.uw_len + 4 * self.hdr_rep
        types[self.uw_len:header_end] = TYPE_HDR
        position = header_end
        data_run = 0
        while position < self.frame_len:
            if self.pilot_len and data_run == self.pilot_spacing:
                end = min(position + self.pilot_len, self.frame_len)
                types[position:end] = TYPE_PILOT
                position = end
                data_run = 0
                continue
            data_run += 1
            position += 1
        return types

    def data_count(self):
        return int(np.count_nonzero(self.layout() == TYPE_DATA))

    def uw_symbols(self):
        bits = [(self.uw_pattern >> k) & 1 for k in range(self.uw_len)]
        return 1.0 - 2.0 * np.array(bits, dtype=float)

    def header_symbols(self, mode):
        bits = np.repeat([(mode >> b) & 1 for b in range(4)], self.hdr_rep)
        return 1.0 - 2.0 * bits.astype(float)


def build_frames(fmt, modes, rng, constellations=None):
    """Symbols of consecutive frames, one mode each.

    Returns a dict with the complex symbols, their types, frame positions,
    frame numbers and data labels (-1 where the symbol is not data).
    """
    fmt.check()
    layout = fmt.layout()
    symbols, types, positions, frames, labels = [], [], [], [], []
    for number, mode in enumerate(modes):
        modulation = fmt.mode_table[mode]
        points = (constellations or {}).get(modulation)
        if points is None:
            points = default_constellation(modulation)
        frame = np.zeros(fmt.frame_len, dtype=complex)
        frame_labels = np.full(fmt.frame_len, -1, dtype=np.int16)
        frame[:fmt.uw_len] = fmt.uw_symbols()
        header_end = fmt.uw_len + 4 * fmt.hdr_rep
        frame[fmt.uw_len:header_end] = fmt.header_symbols(mode)
        frame[layout == TYPE_PILOT] = 1.0
        data = layout == TYPE_DATA
        drawn = rng.integers(0, len(points), size=int(np.count_nonzero(data)))
        frame[data] = points[drawn]
        frame_labels[data] = drawn
        symbols.append(frame)
        types.append(layout)
        positions.append(np.arange(fmt.frame_len))
        frames.append(np.full(fmt.frame_len, number))
        labels.append(frame_labels)
    return {
        "symbols": np.concatenate(symbols),
        "types": np.concatenate(types),
        "positions": np.concatenate(positions),
        "frames": np.concatenate(frames),
        "labels": np.concatenate(labels),
        "modes": np.asarray(modes),
    }


# Pulse shaping

def rrc_pulse(u, beta):
    """Root-raised-cosine pulse at time u in symbols, unit energy per symbol."""
    u = np.asarray(u, dtype=float)
    if beta == 0.0:
        return np.sinc(u)
    out = np.empty_like(u)
    centre = np.abs(u) < 1e-9
    edge = np.abs(np.abs(u) - 1.0 / (4.0 * beta)) < 1e-9
    rest = ~(centre | edge)
    v = u[rest]
    out[rest] = ((np.sin(np.pi * v * (1.0 - beta))
                  + 4.0 * beta * v * np.cos(np.pi * v * (1.0 + beta)))
                 / (np.pi * v * (1.0 - (4.0 * beta * v) ** 2)))
    out[centre] = 1.0 - beta + 4.0 * beta / np.pi
    angle = np.pi / (4.0 * beta)
    out[edge] = (beta / np.sqrt(2.0)) * ((1.0 + 2.0 / np.pi) * np.sin(angle)
                                         + (1.0 - 2.0 / np.pi) * np.cos(angle))
    return out


def rrc_taps(beta, sps, span):
    """Odd-length sampled RRC filter of span symbols, unit energy per symbol."""
    half = int(round(span * sps / 2))
    return rrc_pulse(np.arange(-half, half + 1) / sps, beta)


def shape(symbols, sps, beta, samples, span=32, symbol_ppm=0.0,
          clock_ppm=0.0, timing_offset=0.0):
    """Pulse-shaped complex baseband at the ADC sampling instants.

    sps is the nominal samples per symbol (any real value at least 1).
    Symbol k sits at (k + timing_offset) * sps / (1 + symbol_ppm * 1e-6)
    nominal sample periods, and ADC sample n at n / (1 + clock_ppm * 1e-6).
    The result has unit average power for unit-energy symbols.
    """
    period = sps / (1.0 + symbol_ppm * 1e-6)
    step = 1.0 / (1.0 + clock_ppm * 1e-6)
    half = span // 2
    out = np.zeros(samples, dtype=complex)
    padded = np.concatenate([np.zeros(half + 1), symbols, np.zeros(half + 1)])
    chunk = 8192
    for start in range(0, samples, chunk):
        n = np.arange(start, min(start + chunk, samples))
        t = n * step / period - timing_offset
        base = np.floor(t).astype(np.int64) - half
        acc = np.zeros(len(n), dtype=complex)
        for j in range(2 * half + 2):
            k = base + j
            index = np.clip(k + half + 1, 0, len(padded) - 1)
            acc += padded[index] * rrc_pulse(t - k, beta)
        out[n] = acc
    return out


# Channel and impairments

@dataclasses.dataclass
class Channel:
    esn0_db: float = None
    freq: float = 0.0
    phase: float = 0.0
    phase_noise: float = 0.0
    dc: complex = 0.0
    iq_gain: float = 0.0
    iq_phase: float = 0.0
    rms: float = 400.0
    clip_bursts: tuple = ()
    impulses: tuple = ()
    dropouts: tuple = ()


def apply_channel(x, sps, channel, rng):
    """Carrier, noise, analogue impairments and events, then 12-bit ADC.

    freq is in cycles per sample, phase_noise the Wiener step in radians per
    sample, iq_gain the Q/I amplitude ratio minus one and iq_phase the
    quadrature skew in radians. Bursts are (start, length, gain), impulses
    (sample, complex amplitude in LSB) and dropouts (start, length).
    Returns I and Q as integer arrays and the per-sample event mask.
    """
    n = np.arange(len(x))
    theta = channel.phase + 2.0 * np.pi * channel.freq * n
    if channel.phase_noise:
        theta = theta + np.cumsum(rng.normal(0.0, channel.phase_noise, len(x)))
    y = x * np.exp(1j * theta)
    if channel.esn0_db is not None:
        sigma2 = sps * 10.0 ** (-channel.esn0_db / 10.0)
        y = y + np.sqrt(sigma2 / 2.0) * (rng.normal(size=len(x))
                                         + 1j * rng.normal(size=len(x)))
    events = np.zeros(len(x), dtype=bool)
    for start, length in channel.dropouts:
        y[start:start + length] = 0.0
        events[start:start + length] = True
    i = y.real
    q = (1.0 + channel.iq_gain) * (y.imag * np.cos(channel.iq_phase)
                                   + y.real * np.sin(channel.iq_phase))
    y = (i + 1j * q) * channel.rms + channel.dc
    for start, length, gain in channel.clip_bursts:
        y[start:start + length] *= gain
        events[start:start + length] = True
    for sample, amplitude in channel.impulses:
        y[sample] += amplitude
        events[sample] = True
    adc_i = np.clip(np.round(y.real), ADC_MIN, ADC_MAX).astype(np.int64)
    adc_q = np.clip(np.round(y.imag), ADC_MIN, ADC_MAX).astype(np.int64)
    return adc_i, adc_q, events


def generate(fmt, modes, sps, beta, seed, channel=None, lead_symbols=64,
             constellations=None, edit=None, **shaping):
    """Frames through the channel to ADC codes, from one fixed seed.

    edit, when given, is called with the frames before they are shaped and may change their
    symbols and labels in place.
    """
    rng = np.random.default_rng(seed)
    channel = channel or Channel()
    frames = build_frames(fmt, modes, rng, constellations)
    if edit is not None:
        edit(frames)
    lead = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, lead_symbols))
    symbols = np.concatenate([lead, frames["symbols"]])
    samples = int(np.ceil(len(symbols) * sps))
    x = shape(symbols, sps, beta, samples, **shaping)
    adc_i, adc_q, events = apply_channel(x, sps, channel, rng)
    frames.update(adc_i=adc_i, adc_q=adc_q, events=events, clean=x,
                  lead_symbols=lead_symbols)
    return frames


# Vector files

def write_adc(path, adc_i, adc_q, lanes):
    """One line per clock, the hex word {adc_q, adc_i} of the ADC bus.

    Lane l of I sits at bits [12*l +: 12] and lane l of Q at bits
    [12*(LANES+l) +: 12], so $readmemh into a 24*LANES-bit memory gives the
    two buses directly. A short last clock is padded with zeros.
    """
    count = -(-len(adc_i) // lanes) * lanes
    i = np.zeros(count, dtype=np.int64)
    q = np.zeros(count, dtype=np.int64)
    i[:len(adc_i)] = adc_i
    q[:len(adc_q)] = adc_q
    mask = (1 << ADC_W) - 1
    digits = (24 * lanes + 3) // 4
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as handle:
        for clock in range(count // lanes):
            word = 0
            for lane in range(lanes):
                word |= (int(i[clock * lanes + lane]) & mask) << (ADC_W * lane)
                word |= ((int(q[clock * lanes + lane]) & mask)
                         << (ADC_W * (lanes + lane)))
            handle.write("%0*x\n" % (digits, word))
    return count // lanes


def read_adc(path, lanes):
    """Inverse of write_adc, returning signed I and Q arrays."""
    mask = (1 << ADC_W) - 1
    i, q = [], []
    with open(path) as handle:
        for line in handle:
            word = int(line, 16)
            for lane in range(lanes):
                i.append((word >> (ADC_W * lane)) & mask)
                q.append((word >> (ADC_W * (lanes + lane))) & mask)
    i = np.array(i, dtype=np.int64)
    q = np.array(q, dtype=np.int64)
    i[i > ADC_MAX] -= 1 << ADC_W
    q[q > ADC_MAX] -= 1 << ADC_W
    return i, q
