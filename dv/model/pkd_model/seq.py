"""Inference sequencer model"""

import dataclasses

import numpy as np

from . import common, network

SLIP_NONE = 0
SLIP_SKIP = 1
SLIP_INSERT = 2

TYPE_UW = 0
TYPE_HDR = 1
TYPE_PILOT = 2
TYPE_DATA = 3

DESC_N = 16
REACH_ALL = 128


@dataclasses.dataclass
class SeqConfig:
    """Active SEQ settings and the frame layout of the frame unit."""
    qshift: int = 8
    slip_erase: int = 2
    batch: int = 0
    erase_reach: int = 255
    k1: int = 48
    lead: int = 8
    step: int = 16
    frame_len: int = 2048
    uw_len: int = 64
    hdr_rep: int = 3
    pilot_len: int = 16
    pilot_spacing: int = 512
    cols: int = 16

    @property
    def batch_size(self):
        return self.batch if self.batch else self.cols

    @property
    def span_before(self):
        """Segments a window reads before its own, ceil(LEAD / (2 * STEP))."""
        return -(-self.lead // (2 * self.step))

    @property
    def span_after(self):
        """Segments a window reads after its own."""
        return max(0, (self.k1 - self.lead - 4) // (2 * self.step))

    @property
    def windows_per_frame(self):
        return self.frame_len // self.step

    def seq_words(self):
        """The six SEQ configuration words, word 0 first."""
        words = [0] * 6
        words[0] = ((self.qshift & 0xF) | ((self.slip_erase & 0xF) << 4)
                    | ((self.batch & 0x1F) << 8) | ((self.erase_reach & 0xFF) << 16))
        words[1] = (self.k1 & 0x7F) | ((self.lead & 0x3F) << 8) | ((self.step & 0x3F) << 16)
        words[2] = 0x0100 | (0x4000 << 16)
        words[3] = 4 | (4 << 8) | (768 << 16)
        words[4] = 0xFFFF << 16
        words[5] = 0xFFFF << 16
        return words


# Quantization and frame layout

def quantize(value, qshift):
    """16-bit T/2 sample part to INT8, round half to even, saturating."""
    return common.requantize(int(value), qshift, 8, common.ROUND_HALF_EVEN)


def symbol_type(pos, cfg):
    if pos < cfg.uw_len:
        return TYPE_UW
    header_end = cfg.uw_len + 4 * cfg.hdr_rep
    if pos < header_end:
        return TYPE_HDR
    if cfg.pilot_len == 0:
        return TYPE_DATA
    offset = pos - header_end
    period = cfg.pilot_spacing + cfg.pilot_len
    return TYPE_PILOT if offset % period >= cfg.pilot_spacing else TYPE_DATA


# Received items and repaired symbols

@dataclasses.dataclass
class Item:
    """One T/2 item of the symbol-tagged stream.

    lock_before is fsc_lock in the clock before the item's clock, given for the first item of a
    clock, and None where the stream carries no clocks. tentative is fsc_tentative, set on the items of
    a frame that frame sync takes before it declares lock."""
    i: int
    q: int
    tag: bool
    mid: bool
    slip: int
    type: int
    pos: int
    desc: int
    lock: bool
    lock_before: bool = None
    tentative: bool = False


@dataclasses.dataclass
class Symbol:
    pos: int
    type: int
    desc: int
    on: complex = 0j
    mid: complex = 0j
    tag_on: bool = False
    tag_mid: bool = False
    erased: bool = False
    placeholder: bool = False


@dataclasses.dataclass
class Episode:
    """Repaired symbols from the first frame start in lock to the end of the episode."""
    symbols: list
    lost: bool = False
    real: int = 0


def _pairs(items):
    """Symbols of the stream and the lock of every item, as (on-time, midpoint, sync, lock).

    sync is lock or tentative, as the pairing stage takes it, and lock is fsc_lock alone. Every on-time
    item forms one symbol, because the frame unit counts it as a frame position. The midpoint that
    follows it completes the symbol, and when the next item is on-time too the symbol forms alone,
    with no midpoint. That symbol takes the lock of the clock before the next item's clock when the
    next item opens its clock, and the next item's lock otherwise. A midpoint with no on-time item
    before it forms nothing. Items give (None, None, sync, lock)."""
    pending = None
    for item in items:
        sync = item.lock or item.tentative
        if not item.mid and pending is not None:
            if item.lock_before is None:
                yield pending, None, sync, item.lock
            else:
                yield pending, None, item.lock_before or item.tentative, item.lock_before
            pending = None
        yield None, None, sync, item.lock
        if not item.mid:
            pending = item
        elif pending is not None:
            yield pending, item, sync, item.lock
            pending = None


def _erase_back(symbols, count):
    for symbol in symbols[len(symbols) - count:] if count else []:
        symbol.erased = True


def _quantize_pair(item, cfg):
    return complex(quantize(item.i, cfg.qshift), quantize(item.q, cfg.qshift))


def opens_frame(item):
    """An on-time item opens a frame when its position lies below its flywheel step, which is 1, 2
    for a skip and 0 for an insert. A skipped position 0 leaves the frame's first item at 1."""
    step = {SLIP_NONE: 1, SLIP_SKIP: 2}.get(item.slip, 0)
    return item.pos < step


def repair(items, cfg):
    """Episodes of repaired symbols from the stream of one reset period.

    An episode can begin on a tentative frame, the frame in which frame sync can declare lock. It is
    kept once lock is declared and dropped whole when the frame ends without lock."""
    episodes = []
    current = None
    trial = False
    position = 0
    erase_ahead = 0
    for on, mid, sync, lock in _pairs(items):
        if current is not None and trial and lock:
            trial = False
        if current is not None and trial and not sync:
            current = None
            trial = False
            continue
        if current is not None and not sync:
            _close(current, position, cfg)
            episodes.append(current)
            current = None
            continue
        if on is None or not sync:
            continue
        if current is None:
            if not opens_frame(on):
                continue
            current = Episode(symbols=[])
            trial = not lock
            position = 0
            erase_ahead = 0
            # Only a skip of the frame's own first symbol is repaired in the episode
            on_slip = on.slip if on.pos == 1 else SLIP_NONE
        else:
            on_slip = on.slip
        symbols = current.symbols
        if on_slip == SLIP_INSERT:
            _erase_back(symbols, cfg.slip_erase)
            erase_ahead = cfg.slip_erase
            continue
        if on_slip == SLIP_SKIP:
            desc = on.desc if position != cfg.frame_len - 1 else (on.desc - 1) % DESC_N
            _erase_back(symbols, cfg.slip_erase)
            symbols.append(Symbol(pos=position, type=symbol_type(position, cfg), desc=desc,
                                  tag_on=True, tag_mid=True, erased=True, placeholder=True))
            position = (position + 1) % cfg.frame_len
            erase_ahead = cfg.slip_erase
        if mid is None:
            symbol = Symbol(pos=position, type=symbol_type(position, cfg), desc=on.desc,
                            on=_quantize_pair(on, cfg), tag_on=True, tag_mid=True)
        else:
            symbol = Symbol(pos=position, type=symbol_type(position, cfg), desc=on.desc,
                            on=_quantize_pair(on, cfg), mid=_quantize_pair(mid, cfg),
                            tag_on=on.tag, tag_mid=mid.tag)
        if erase_ahead:
            symbol.erased = True
            erase_ahead -= 1
        symbols.append(symbol)
        position = (position + 1) % cfg.frame_len
    if current is not None and not trial:
        current.real = len(current.symbols)
        episodes.append(current)
    return episodes


def _close(episode, position, cfg):
    """Complete the frame of a lost episode with erased placeholders."""
    episode.lost = True
    episode.real = len(episode.symbols)
    desc = episode.symbols[-1].desc if episode.symbols else 0
    while position != 0:
        episode.symbols.append(Symbol(pos=position, type=symbol_type(position, cfg), desc=desc,
                                      tag_on=True, tag_mid=True, erased=True, placeholder=True))
        position = (position + 1) % cfg.frame_len


# Windows

@dataclasses.dataclass
class Window:
    """Inputs, erasures and tags of one window."""
    index: int
    batch: int
    inputs: np.ndarray
    tags: np.ndarray
    erase: np.ndarray
    discarded: bool
    types: list
    descs: list
    positions: list
    values: dict = dataclasses.field(default_factory=dict)


def samples(episode):
    """T/2 samples and their tags, on-time sample of symbol n at 2n."""
    count = len(episode.symbols)
    data = np.zeros(2 * count, dtype=complex)
    tags = np.zeros(2 * count, dtype=bool)
    for n, symbol in enumerate(episode.symbols):
        if not symbol.placeholder:
            data[2 * n] = symbol.on
            data[2 * n + 1] = symbol.mid
        tags[2 * n] = symbol.tag_on or symbol.erased
        tags[2 * n + 1] = symbol.tag_mid or symbol.erased
    return data, tags


def windows(episode, cfg):
    """Every window of an episode whose inputs are known."""
    data, tags = samples(episode)
    count = len(episode.symbols)
    real_samples = 2 * episode.real
    out = []
    for w in range(count // cfg.step):
        start = 2 * cfg.step * w - cfg.lead
        end = start + cfg.k1
        if not episode.lost and end > len(data):
            break
        inputs = np.zeros(cfg.k1, dtype=complex)
        window_tags = np.ones(cfg.k1, dtype=bool)
        for i in range(cfg.k1):
            index = start + i
            if 0 <= index < len(data):
                inputs[i] = data[index]
                window_tags[i] = tags[index]
        erase = np.zeros(cfg.step, dtype=bool)
        if w - cfg.span_before < 0:
            erase[:] = True
        tagged = np.nonzero(window_tags)[0]
        for j in range(cfg.step):
            centre = cfg.lead + 2 * j
            if cfg.erase_reach >= REACH_ALL:
                hit = len(tagged) > 0
            else:
                hit = np.any(np.abs(tagged - centre) <= cfg.erase_reach)
            erase[j] |= bool(hit)
        discarded = episode.lost and end > real_samples
        if discarded:
            erase[:] = True
        symbols = episode.symbols[cfg.step * w:cfg.step * (w + 1)]
        out.append(Window(index=w, batch=w // cfg.batch_size, inputs=inputs, tags=window_tags,
                          erase=erase, discarded=discarded,
                          types=[s.type for s in symbols], descs=[s.desc for s in symbols],
                          positions=[s.pos for s in symbols]))
    return out


def equalize(window_list, networks):
    """Network outputs of every window for each bank, [STEP] complex INT8 each."""
    if not window_list:
        return
    inputs = np.array([w.inputs for w in window_list])
    for bank, net in networks.items():
        outputs = network.forward(net, inputs)
        for w, row in zip(window_list, outputs):
            w.values[bank] = np.asarray(row)


def tag_entries(window, cfg):
    """Tag queue entries of a window, one per output symbol."""
    out = []
    for j in range(cfg.step):
        pos = window.positions[j]
        out.append({"erase": bool(window.erase[j]), "type": window.types[j],
                    "desc": window.descs[j], "fstart": pos == 0,
                    "flast": pos == cfg.frame_len - 1, "wlast": j == cfg.step - 1})
    return out


def batches(window_list, cfg):
    """Batches of consecutive windows, the last one closed with what is left."""
    size = cfg.batch_size
    return [window_list[n:n + size] for n in range(0, len(window_list), size)]


def expected_stream(items, cfg, networks):
    """Episodes, each a list of windows with inputs, erasures, tags and bank outputs."""
    result = []
    for episode in repair(items, cfg):
        window_list = windows(episode, cfg)
        equalize(window_list, networks)
        result.append((episode, window_list))
    return result
