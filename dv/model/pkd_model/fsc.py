"""Frame sync and carrier reference model"""

import dataclasses

import numpy as np

TYPE_UW = 0
TYPE_HDR = 1
TYPE_PILOT = 2
TYPE_DATA = 3

SLIP_NONE = 0
SLIP_SKIP = 1
SLIP_INSERT = 2
SLIP_DROP = 3

DESC_N = 16
DESC_FRAME_LSB = 0
DESC_MODE_LSB = 16
DESC_MOD_LSB = 20
DESC_PAGE_LSB = 22
DESC_PENDING_LSB = 23
DESC_W = 24

# Phase steps are held from this many symbols before the frame end to the end of the header
STEP_HOLD_LEAD = 4
FINE_PILOT_FRAMES = 4

CFG_WORDS = 11
LATENCY = 19

# Field positions in the flat configuration vector
FIELDS = {
    "UW_PAT0": (0, 32), "UW_PAT1": (32, 32), "UW_PAT2": (64, 32),
    "UW_PAT3": (96, 32),
    "UW_LEN": (128, 8), "HDR_REP": (136, 4), "CONFIRM_N": (140, 4),
    "MISS_N": (144, 4), "FREQ_EN": (152, 1), "FINE_EN": (153, 1),
    "FINE_UW": (154, 2), "FINE_PILOT": (156, 2),
    "FRAME_LEN": (160, 16), "PILOT_LEN": (176, 8),
    "PILOT_SPACING": (192, 16),
    "ACCEPT_FRAC": (224, 16), "CORR_SHIFT": (240, 4),
    "CAR_KP": (256, 16), "CAR_KI": (272, 16),
    "SLIP_THRESH": (288, 16), "SNR_AVG": (304, 4), "FLL_SHIFT": (308, 4),
    "NVAR_SHIFT": (312, 4), "SEG_THRESH": (320, 16),
}

CFG_RESET = [0xF3C2A64B, 0x1EE69D58, 0, 0, 0x13032340, 0x08100800,
             0x00000200, 0x00074000, 0x10006000, 0x08162000, 0x00000C00]

# CORDIC angles, 2^-20 turn
ATAN = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
        81, 41, 20]
GAIN = 19898


@dataclasses.dataclass
class Config:
    uw_pattern: int = 0x1EE69D58_F3C2A64B
    uw_len: int = 64
    hdr_rep: int = 3
    confirm_n: int = 2
    miss_n: int = 3
    freq_en: int = 1
    fine_en: int = 1
    fine_uw: int = 0
    fine_pilot: int = 1
    frame_len: int = 2048
    pilot_len: int = 16
    pilot_spacing: int = 512
    seg_thresh: int = 0x0C00
    accept_frac: int = 0x4000
    corr_shift: int = 7
    car_kp: int = 0x6000
    car_ki: int = 0x1000
    slip_thresh: int = 0x2000
    snr_avg: int = 6
    fll_shift: int = 1
    nvar_shift: int = 8

    @classmethod
    def from_words(cls, words):
        flat = 0
        for index, word in enumerate(words):
            flat |= (int(word) & 0xFFFFFFFF) << (32 * index)

        def get(name):
            lsb, width = FIELDS[name]
            return (flat >> lsb) & ((1 << width) - 1)

        pattern = 0
        for k in range(4):
            pattern |= get("UW_PAT%d" % k) << (32 * k)
        return cls(uw_pattern=pattern, uw_len=get("UW_LEN"),
                   hdr_rep=get("HDR_REP"), confirm_n=get("CONFIRM_N"),
                   miss_n=get("MISS_N"), freq_en=get("FREQ_EN"),
                   fine_en=get("FINE_EN"), fine_uw=get("FINE_UW"),
                   fine_pilot=get("FINE_PILOT"),
                   frame_len=get("FRAME_LEN"), pilot_len=get("PILOT_LEN"),
                   pilot_spacing=get("PILOT_SPACING"),
                   seg_thresh=get("SEG_THRESH"),
                   accept_frac=get("ACCEPT_FRAC"),
                   corr_shift=get("CORR_SHIFT"), car_kp=get("CAR_KP"),
                   car_ki=get("CAR_KI"), slip_thresh=get("SLIP_THRESH"),
                   snr_avg=get("SNR_AVG"), fll_shift=get("FLL_SHIFT"),
                   nvar_shift=get("NVAR_SHIFT"))

    def words(self):
        values = {"UW_LEN": self.uw_len, "HDR_REP": self.hdr_rep,
                  "CONFIRM_N": self.confirm_n, "MISS_N": self.miss_n,
                  "FREQ_EN": self.freq_en, "FINE_EN": self.fine_en,
                  "FINE_UW": self.fine_uw, "FINE_PILOT": self.fine_pilot,
                  "FRAME_LEN": self.frame_len,
                  "PILOT_LEN": self.pilot_len,
                  "PILOT_SPACING": self.pilot_spacing,
                  "SEG_THRESH": self.seg_thresh,
                  "ACCEPT_FRAC": self.accept_frac,
                  "CORR_SHIFT": self.corr_shift, "CAR_KP": self.car_kp,
                  "CAR_KI": self.car_ki, "SLIP_THRESH": self.slip_thresh,
                  "SNR_AVG": self.snr_avg, "FLL_SHIFT": self.fll_shift,
                  "NVAR_SHIFT": self.nvar_shift}
        for k in range(4):
            values["UW_PAT%d" % k] = (self.uw_pattern >> (32 * k)) & 0xFFFFFFFF
        flat = 0
        for name, value in values.items():
            lsb, width = FIELDS[name]
            flat |= (int(value) & ((1 << width) - 1)) << lsb
        return [(flat >> (32 * k)) & 0xFFFFFFFF for k in range(CFG_WORDS)]

    def uw_symbols(self):
        return np.array([1 - 2 * ((self.uw_pattern >> k) & 1)
                         for k in range(self.uw_len)], dtype=np.int64)

    def header_end(self):
        return self.uw_len + 4 * self.hdr_rep


# Frame layout

def layout(cfg):
    """Symbol type of every frame position."""
    types = np.full(cfg.frame_len, TYPE_DATA, dtype=np.int64)
    types[:cfg.uw_len] = TYPE_UW
    types[cfg.uw_len:cfg.header_end()] = TYPE_HDR
    if cfg.pilot_len:
        start = cfg.header_end() + cfg.pilot_spacing
        while start < cfg.frame_len:
            end = min(start + cfg.pilot_len, cfg.frame_len)
            types[start:end] = TYPE_PILOT
            start = end + cfg.pilot_spacing
    return types


def mode_modulation(mode_word, mode):
    return (int(mode_word) >> (2 * int(mode))) & 3


def descriptor(frame, mode, modulation, page, pending=False):
    return ((int(frame) & 0xFFFF) << DESC_FRAME_LSB
            | (int(mode) & 0xF) << DESC_MODE_LSB
            | (int(modulation) & 3) << DESC_MOD_LSB
            | (int(page) & 1) << DESC_PAGE_LSB
            | int(bool(pending)) << DESC_PENDING_LSB)


def descriptor_fields(word):
    word = int(word)
    return {"frame": (word >> DESC_FRAME_LSB) & 0xFFFF,
            "mode": (word >> DESC_MODE_LSB) & 0xF,
            "mod": (word >> DESC_MOD_LSB) & 3,
            "page": (word >> DESC_PAGE_LSB) & 1,
            "pending": (word >> DESC_PENDING_LSB) & 1}


class DescriptorTable:
    """Entry allocation, header writes, frees and whole-frame drops of the 16 descriptors.

    Frame numbers are kept unwrapped here. Only the frame number and the pending bit of an entry are
    defined between its allocation and its header decision, so the other fields keep their old values.
    """

    def __init__(self):
        self.words = [0] * DESC_N
        self.holder = [None] * DESC_N
        self.dropped = set()
        self.frame_drops = 0
        self.last_mode = None

    def start(self, frame, locked, tentative=False):
        """Frame start in lock, or of a tentative frame (the frame whose unique word can declare
        lock). Returns the entry index, or None when the frame takes no entry. A frame in lock whose
        entry is held is dropped, and a tentative frame whose entry is held is simply not tentative."""
        if not (locked or tentative):
            return None
        index = frame % DESC_N
        if self.holder[index] is not None:
            if locked:
                self.dropped.add(frame)
                self.frame_drops += 1
            return None
        self.holder[index] = frame
        keep = self.words[index] & ~(0xFFFF << DESC_FRAME_LSB) & ~(1 << DESC_PENDING_LSB)
        self.words[index] = keep | (frame & 0xFFFF) << DESC_FRAME_LSB | 1 << DESC_PENDING_LSB
        return index

    def decide(self, frame, mode, modulation, page, started_in_lock=True):
        """Header decision of a frame. Returns True when an entry was written."""
        self.last_mode = (mode, modulation, page)
        return self._write(frame, mode, modulation, page, started_in_lock)

    def undecided(self, frame, started_in_lock=True):
        """Header with a mode bit that had no untagged symbol: the previous decided mode is kept."""
        if self.last_mode is None:
            return False
        return self._write(frame, *self.last_mode, started_in_lock=started_in_lock)

    def lose_lock(self):
        """Loss of lock: every pending entry takes the mode of the previous header."""
        for index, frame in enumerate(self.holder):
            if frame is not None and (self.words[index] >> DESC_PENDING_LSB) & 1:
                mode, modulation, page = self.last_mode or (0, 0, 0)
                self.words[index] = descriptor(frame, mode, modulation, page)

    def untaken(self, frame, current):
        """Sequencer report of a frame it does not take, a given-up tentative frame among them: the
        entry is freed when that frame holds it and is less than 16 frames old."""
        index = frame % DESC_N
        if self.holder[index] == frame and current - frame < DESC_N:
            self.holder[index] = None

    def free(self, frame):
        """Last beat of a frame sent by the demapper: free its entry and those of older frames."""
        for index, holder in enumerate(self.holder):
            if holder is not None and holder <= frame:
                self.holder[index] = None

    def _write(self, frame, mode, modulation, page, started_in_lock):
        index = frame % DESC_N
        if started_in_lock:
            if self.holder[index] != frame:
                return False
        elif self.holder[index] is not None:
            return False
        self.words[index] = descriptor(frame, mode, modulation, page)
        return True


def drop_marks(slip, frame, dropped, tagged_after_loss=None):
    """Slip codes as the unit sends them, with code 3 on every item of a dropped frame.

    Items tagged after a loss of lock keep their own code, because the sequencer takes nothing then.
    """
    slip = np.array(slip, dtype=np.int64)
    marked = np.isin(np.asarray(frame), sorted(dropped))
    if tagged_after_loss is not None:
        marked &= ~np.asarray(tagged_after_loss, bool)
    slip[marked] = SLIP_DROP
    return slip


def step_held(cfg, pos):
    """True at frame positions where a pending phase step waits, from FRAME_LEN - 4 to the header end."""
    pos = np.asarray(pos)
    return (pos >= cfg.frame_len - STEP_HOLD_LEAD) | (pos < cfg.header_end())


# Item tagging

def tag_items(cfg, mid, slip, anchor_symbol, anchor_frame):
    """Frame position, type, frame number and descriptor of every item.

    The first item must be an on-time item. anchor_symbol is the absolute
    symbol count (frame times FRAME_LEN plus position) that the flywheel
    gives a normal on-time first item, and anchor_frame the frame number of
    absolute frame 0. Returns arrays of position, type, frame and
    descriptor index.
    """
    mid = np.asarray(mid)
    slip = np.asarray(slip)
    count = len(mid)
    if count and mid[0]:
        raise ValueError("tagging must start at an on-time item")
    types_of = layout(cfg)
    absolute = np.zeros(count, dtype=np.int64)
    next_symbol = anchor_symbol
    current = anchor_symbol
    for k in range(count):
        if not mid[k]:
            step = {SLIP_SKIP: 2, SLIP_INSERT: 0}.get(int(slip[k]), 1)
            current = next_symbol + step - 1
            next_symbol += step
        absolute[k] = current
    position = absolute % cfg.frame_len
    frame = absolute // cfg.frame_len + anchor_frame
    return {"pos": position, "type": types_of[position], "frame": frame,
            "desc": frame % DESC_N}


# Header vote

def uw_accepted(cfg, i, q):
    """Correlator test of the window of UW_LEN on-time input samples.

    The 8-bit reduction and the differential products follow the
    specification, and the final comparison is made without the
    normalizing shift, so a window at the threshold can differ.
    """
    half = 1 << (cfg.corr_shift - 1)
    si = np.clip((np.asarray(i, dtype=np.int64) + half) >> cfg.corr_shift, -127, 127)
    sq = np.clip((np.asarray(q, dtype=np.int64) + half) >> cfg.corr_shift, -127, 127)
    dr = (si[1:] * si[:-1] + sq[1:] * sq[:-1]) >> 4
    di = (sq[1:] * si[:-1] - si[1:] * sq[:-1]) >> 4
    energy = int(np.sum((si * si + sq * sq) >> 4))
    uw = cfg.uw_symbols()
    sign = uw[1:] * uw[:-1]
    cr = int(np.sum(sign * dr))
    ci = int(np.sum(sign * di))
    return energy > 0 and (cr * cr + ci * ci) * 65536 > cfg.accept_frac * energy * energy


def header_vote(cfg, uw_items, header_items, uw_found=True):
    """Mode from the derotated on-time unique-word and header items.

    uw_items and header_items are complex arrays indexed by position, with
    NaN where a symbol was erased or is missing. When the unique word was
    missed the loop phase, the real axis of the derotated items, is the
    reference.
    """
    uw = cfg.uw_symbols()
    keep = ~np.isnan(uw_items)
    reference = np.sum(uw[keep] * uw_items[keep]) if uw_found else 1.0
    mode = 0
    for bit in range(4):
        part = header_items[bit * cfg.hdr_rep:(bit + 1) * cfg.hdr_rep]
        total = np.sum(part[~np.isnan(part)])
        if (total * np.conj(reference)).real < 0:
            mode |= 1 << bit
    return mode


TRUST_SUM_W = 24
TRUST_DROP = 8


def _trust_word(value, signed=True):
    """Bits 23 to 8 of a 24-bit block sum."""
    value = int(value) & ((1 << TRUST_SUM_W) - 1)
    if signed and value >> (TRUST_SUM_W - 1):
        value -= 1 << TRUST_SUM_W
    return value >> TRUST_DROP


def carrier_trusted(cfg, uw_i, uw_q, present, fine=False):
    """Carrier trust test of one frame from its derotated on-time unique-word items.

    uw_i and uw_q are the 16-bit rotator outputs indexed by position, and present marks the items
    that reached the carrier loop unerased. A header voted while the fine stage runs is never
    trusted. The magnitude of each part is taken as its one's complement when negative.
    """
    if fine:
        return False
    present = np.asarray(present, bool)
    if not present.any():
        return True
    uw = cfg.uw_symbols()
    yi = np.where(present, uw * np.asarray(uw_i, dtype=np.int64), 0)
    yq = np.where(present, uw * np.asarray(uw_q, dtype=np.int64), 0)
    magnitude = np.where(yi < 0, -yi - 1, yi) + np.where(yq < 0, -yq - 1, yq)
    h = half_word(cfg)

    # Compare the two half words
    half_good = True
    if present[:h].any() and present[h:2 * h].any():
        a1i = _trust_word(yi[:h].sum())
        a1q = _trust_word(yq[:h].sum())
        a2i = _trust_word(yi[h:2 * h].sum())
        a2q = _trust_word(yq[h:2 * h].sum())
        real = a2i * a1i + a2q * a1q
        imag = a2q * a1i - a2i * a1q
        half_good = real > 0 and abs(imag) <= real

    # Compare the whole word with its magnitude sum
    ui = _trust_word(yi.sum())
    uq = _trust_word(yq.sum())
    um = _trust_word(np.where(present, magnitude, 0).sum(), signed=False)
    coherent_good = 16 * (ui * ui + uq * uq) >= um * um
    return bool(half_good and coherent_good)


# Carrier check of the data segments

SEG_ALL = (1 << 13) - 1

# Segment delay buffer of the demapper in beats per build (lanes), and the room it keeps beyond a
# pilot period
SEG_BUF_BEATS = {1: 1024, 4: 512}
SEG_MARGIN = 256


def segment_period_max(lanes):
    """Longest pilot period in symbols for which the segment check is on."""
    return SEG_BUF_BEATS[lanes] * lanes - SEG_MARGIN


def segment_check_on(cfg, lanes):
    """The check runs only with pilot blocks of 2 or more symbols and a period the buffer holds."""
    return cfg.pilot_len >= 2 and cfg.pilot_spacing + cfg.pilot_len <= segment_period_max(lanes)


def layout_runs(layout, kind):
    """Start and end of every run of symbols of one type in a frame layout."""
    layout = np.asarray(layout)
    runs = []
    start = None
    for pos, value in enumerate(layout):
        if value == kind and start is None:
            start = pos
        if value != kind and start is not None:
            runs.append((start, pos))
            start = None
    if start is not None:
        runs.append((start, len(layout)))
    return runs


def layout_check_on(layout, lanes):
    """The segment check's state for a frame layout, with the pilot length and spacing read from it."""
    pilots = layout_runs(layout, TYPE_PILOT)
    data = layout_runs(layout, TYPE_DATA)
    if not pilots or not data:
        return False
    cfg = Config(frame_len=len(layout), pilot_len=pilots[0][1] - pilots[0][0],
                 pilot_spacing=data[0][1] - data[0][0])
    return segment_check_on(cfg, lanes)


def unjudged_segment_start(layout, first_unformed):
    """Start of the data segment whose closing bound is the first one not wholly formed.

    At a loss of lock that bound is failed, so the segment is erased from its start.
    """
    pilots = layout_runs(layout, TYPE_PILOT)
    data = layout_runs(layout, TYPE_DATA)
    start = data[0][0]
    for block_start, block_end in pilots:
        if block_end > first_unformed:
            break
        start = block_end
    return start


def block_angle(yi, yq):
    """Angle of a derotated block sum in 1/65536 turn, as the loop measures it."""
    turn = np.arctan2(float(np.sum(yq)), float(np.sum(yi))) / (2 * np.pi)
    return int(np.round(turn * 65536.0))


def bound_failed(cfg, angle, usable=True, accepted=True):
    """A unique word or pilot block that the segment check does not trust."""
    return (not usable) or (not accepted) or abs(int(angle)) > cfg.seg_thresh


def segment_verdict(failed, closed_failed=None):
    """Entry of a frame from the verdicts of its bounds in order.

    failed lists the bounds from the frame's unique word on, the last one the next frame's unique
    word. closed_failed, when given, is the verdict of that last bound and the rest are judged
    before it. Returns (count, first failed, last failed, any failed) with the last failed bound
    SEG_ALL when the frame closed on a failed bound.
    """
    bounds = list(failed) + ([] if closed_failed is None else [closed_failed])
    bad = [k for k, value in enumerate(bounds) if value]
    count = min(len(bounds), SEG_ALL)
    if not bad:
        return count, 0, 0, False
    high = SEG_ALL if (closed_failed is not None and closed_failed) else bad[-1]
    return count, bad[0], high, True


def segment_of(cfg, pos):
    """Segment of a data position: the number of pilot blocks before it in the frame."""
    period = cfg.pilot_spacing + cfg.pilot_len
    if not cfg.pilot_len:
        return 0
    return max(0, (int(pos) - cfg.header_end()) // period)


def segment_erased(verdict, segment):
    """A data symbol of the segment is erased when a bound on either side of it failed."""
    _, low, high, bad = verdict
    return bool(bad and low <= segment + 1 and segment <= high)


def segment_held(verdict, waiting, segment):
    """The demapper holds a data symbol until the bound after its segment is judged."""
    return bool(waiting and verdict[0] <= segment + 1)


# Rotator

def rotate(phase, i, q):
    """Derotate (i, q) by phase in 2^-16 turn, element-wise on arrays."""
    phase = np.asarray(phase, dtype=np.int64)
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    phase, i, q = np.broadcast_arrays(phase, i, q)
    angle = (-phase) & 0xFFFF
    quad = ((angle >> 14) + ((angle >> 13) & 1)) & 3
    rest = angle & 0x3FFF
    rest = np.where(rest >= 0x2000, rest - 0x4000, rest)
    x = np.select([quad == 0, quad == 1, quad == 2], [i, -q, -i], q)
    y = np.select([quad == 0, quad == 1, quad == 2], [q, i, -q], -i)
    x = x * 4
    y = y * 4
    z = rest * 16
    for k, step in enumerate(ATAN):
        up = z >= 0
        x, y, z = (np.where(up, x - (y >> k), x + (y >> k)),
                   np.where(up, y + (x >> k), y - (x >> k)),
                   np.where(up, z - step, z + step))
    i_out = np.clip((x * GAIN + 65536) >> 17, -32768, 32767)
    q_out = np.clip((y * GAIN + 65536) >> 17, -32768, 32767)
    return i_out, q_out


def recover_phase(i_in, q_in, i_out, q_out, reach=48):
    """Rotator phases that map each input item exactly onto its output.

    Returns the matching phase nearest the angle estimate for every item,
    or -1 where no phase within reach of the estimate matches.
    """
    i_in = np.asarray(i_in, dtype=np.int64)
    q_in = np.asarray(q_in, dtype=np.int64)
    i_out = np.asarray(i_out, dtype=np.int64)
    q_out = np.asarray(q_out, dtype=np.int64)
    turn = (np.angle(i_in + 1j * q_in) - np.angle(i_out + 1j * q_out)) / (2 * np.pi)
    guess = np.round(turn * 65536).astype(np.int64)
    found = np.full(len(guess), -1, dtype=np.int64)
    offsets = sorted(range(-reach, reach + 1), key=abs)
    for offset in offsets:
        open_items = found < 0
        if not np.any(open_items):
            break
        candidate = (guess[open_items] + offset) & 0xFFFF
        ri, rq = rotate(candidate, i_in[open_items], q_in[open_items])
        hit = (ri == i_out[open_items]) & (rq == q_out[open_items])
        index = np.nonzero(open_items)[0][hit]
        found[index] = candidate[hit]
    return found


def wrap16(value):
    value = np.asarray(value, dtype=np.int64) & 0xFFFF
    return np.where(value >= 0x8000, value - 0x10000, value)


# Fine frequency stage, behavioural

def coarse_frequency(cfg, uw_items):
    """Lag-1 differential estimate of the unique word, in turns per symbol."""
    uw = cfg.uw_symbols()
    products = uw_items[1:] * np.conj(uw_items[:-1]) * uw[1:] * uw[:-1]
    return float(np.angle(np.sum(products)) / (2 * np.pi))


def half_word(cfg):
    return 16 if cfg.uw_len < 64 else (32 if cfg.uw_len < 128 else 64)


def fine_frequency(cfg, frames, modes, fine_uw=None, fine_pilot=None):
    """Frequency corrections of the fine stage's two steps, in turns per symbol.

    frames holds the on-time items of consecutive accepted frames after the one in which the coarse
    estimate was loaded, each indexed by frame position, derotated at the loaded frequency, with NaN
    for an erased item. Step 1 averages the angle between the unique-word sum and the header sum over
    2^FINE_UW frames, its whole turns resolved by the half-word angle. Step 2 averages the angle
    between consecutive complete pilot blocks of one frame over 2^FINE_PILOT pairs, from the frame
    whose header ended step 1 on, the count carrying over frames, and gives up when the pairs are not
    complete within that frame and the four after it. Returns (step 1, step 2) or None for a step that
    did not complete. The reciprocal table and the blocks the unit skips while the frequency changes
    are not modelled.
    """
    fine_uw = cfg.fine_uw if fine_uw is None else fine_uw
    fine_pilot = cfg.fine_pilot if fine_pilot is None else fine_pilot
    uw = cfg.uw_symbols()
    h = half_word(cfg)
    lag_header = cfg.uw_len // 2 + 2 * cfg.hdr_rep
    angles = []
    used = 0
    for items, mode in zip(frames, modes):
        if used == 1 << fine_uw:
            break
        y_uw = np.sum(uw * items[:cfg.uw_len])
        bits = np.repeat([(mode >> b) & 1 for b in range(4)], cfg.hdr_rep)
        y_hdr = np.sum((1 - 2 * bits) * items[cfg.uw_len:cfg.header_end()])
        a1 = np.sum(uw[:h] * items[:h])
        a2 = np.sum(uw[h:2 * h] * items[h:2 * h])
        guess = np.angle(a2 * np.conj(a1)) / (2 * np.pi) / h * lag_header
        angle = np.angle(y_hdr * np.conj(y_uw)) / (2 * np.pi)
        angles.append(angle + np.round(guess - angle))
        used += 1
    if used < 1 << fine_uw:
        return None, None
    first = float(np.mean(angles) / lag_header)
    if not cfg.pilot_len:
        return first, 0.0

    # Pair complete blocks within each frame, the chain broken by the unique word and erasures
    types = layout(cfg)
    starts = np.flatnonzero(np.diff(np.concatenate([[0], (types == TYPE_PILOT).astype(int)])) == 1)
    starts = [int(x) for x in starts if x + cfg.pilot_len <= cfg.frame_len]
    lag = cfg.pilot_len + cfg.pilot_spacing
    pairs = []
    for items in frames[used - 1:used + FINE_PILOT_FRAMES]:
        previous = None
        for start in starts:
            block = items[start:start + cfg.pilot_len]
            if np.any(np.isnan(block)):
                previous = None
                continue
            total = np.sum(block)
            if previous is not None:
                turn = np.angle(total * np.conj(previous)) / (2 * np.pi) - first * lag
                pairs.append((turn + 0.5) % 1.0 - 0.5)
                if len(pairs) == 1 << fine_pilot:
                    return first, float(np.mean(pairs) / lag)
            previous = total
    return first, None
