"""Soft demapper model"""

import dataclasses

import numpy as np

TYPE_UW = 0
TYPE_HDR = 1
TYPE_PILOT = 2
TYPE_DATA = 3

MOD_POINTS = (4, 8, 16, 32)
MOD_BITS = (2, 3, 4, 5)
MOD_BASE = (0, 4, 12, 28)

CFG_WORDS = 15
CFG_RESET = (0xFFAA5500, 0x00801880, 0x08901838, 0x0858181F, 0x054000A3,
             0x0000B420, 0x0097E4C8, 0x76543210, 0xFEDCBA98, 0x0A418820,
             0x16A4A0E6, 0x2307B9AC, 0x2F6AD272, 0x3BCDEB38, 0x000003FE)

NVAR_RESET = 256
EMPTY_DISTANCE = 524287
LLR_MAX = 31
SLOTS = 6

# Sine table of the constellation builder, S(k) = round(16384 sin(k pi / 96))
SINE = [int(round(16384 * np.sin(k * np.pi / 96))) for k in range(49)]

# Reciprocal table of the LLR scale, T(i) = round(2^23 / (129 + 2i))
RECIP = [int(np.floor(2 ** 23 / (129 + 2 * i) + 0.5)) for i in range(64)]

# Ring lists per modulation (points, radius field, phase field) as field names
RINGS = (
    (("QPSK_RAD", "QPSK_PHASE", 4),),
    (("8PSK_RAD", "8PSK_PHASE", 8),),
    (("16APSK_RAD1", "16APSK_PHASE1", 4), ("16APSK_RAD2", "16APSK_PHASE2", 12)),
    (("32APSK_RAD1", "32APSK_PHASE1", 4), ("32APSK_RAD2", "32APSK_PHASE2", 12),
     ("32APSK_RAD3", "32APSK_PHASE3", 16)),
)

# Field positions in the flat page, (bit, width)
FIELDS = {
    "MODE_MOD": (0, 32),
    "QPSK_RAD": (32, 8), "QPSK_PHASE": (40, 8),
    "8PSK_RAD": (48, 8), "8PSK_PHASE": (56, 8),
    "16APSK_RAD1": (64, 8), "16APSK_PHASE1": (72, 8),
    "16APSK_RAD2": (80, 8), "16APSK_PHASE2": (88, 8),
    "32APSK_RAD1": (96, 8), "32APSK_PHASE1": (104, 8),
    "32APSK_RAD2": (112, 8), "32APSK_PHASE2": (120, 8),
    "32APSK_RAD3": (128, 8), "32APSK_PHASE3": (136, 8),
    "PILOT_AMP": (144, 7), "NVAR_LOG2": (152, 3),
    "LLR_SCALE": (160, 8), "LABEL_QPSK": (168, 8),
    "LABEL_8PSK": (192, 24),
    "LABEL_16APSK_0": (224, 32), "LABEL_16APSK_1": (256, 32),
    "LABEL_32APSK_0": (288, 30), "LABEL_32APSK_1": (320, 30),
    "LABEL_32APSK_2": (352, 30), "LABEL_32APSK_3": (384, 30),
    "LABEL_32APSK_4": (416, 30), "LABEL_32APSK_5": (448, 10),
}


# Page fields

def page_from_words(words):
    value = 0
    for index, word in enumerate(words):
        value |= (int(word) & 0xFFFFFFFF) << (32 * index)
    return value


def field(page, name):
    lsb, width = FIELDS[name]
    return (page >> lsb) & ((1 << width) - 1)


def set_field(page, name, value):
    lsb, width = FIELDS[name]
    mask = ((1 << width) - 1) << lsb
    return (page & ~mask) | ((int(value) << lsb) & mask)


def labels(page, modulation):
    """Label of every point of a modulation."""
    if modulation == 0:
        raw = field(page, "LABEL_QPSK")
        return [(raw >> (2 * p)) & 3 for p in range(4)]
    if modulation == 1:
        raw = field(page, "LABEL_8PSK")
        return [(raw >> (3 * p)) & 7 for p in range(8)]
    if modulation == 2:
        raw = field(page, "LABEL_16APSK_0") | (field(page, "LABEL_16APSK_1") << 32)
        return [(raw >> (4 * p)) & 15 for p in range(16)]
    raw = 0
    for word in range(6):
        raw |= field(page, "LABEL_32APSK_%d" % word) << (30 * word)
    return [(raw >> (5 * p)) & 31 for p in range(32)]


def set_labels(page, modulation, values):
    """Page with the labels of one modulation replaced."""
    if modulation == 0:
        return set_field(page, "LABEL_QPSK",
                         sum(v << (2 * p) for p, v in enumerate(values)))
    if modulation == 1:
        return set_field(page, "LABEL_8PSK",
                         sum(v << (3 * p) for p, v in enumerate(values)))
    if modulation == 2:
        raw = sum(v << (4 * p) for p, v in enumerate(values))
        page = set_field(page, "LABEL_16APSK_0", raw & 0xFFFFFFFF)
        return set_field(page, "LABEL_16APSK_1", raw >> 32)
    raw = sum(v << (5 * p) for p, v in enumerate(values))
    for word in range(6):
        page = set_field(page, "LABEL_32APSK_%d" % word, (raw >> (30 * word)) & ((1 << 30) - 1))
    return page


def modulation_of_mode(page, mode):
    return (field(page, "MODE_MOD") >> (2 * mode)) & 3


# Constellation build

def ring_point(radius, phase, j, count):
    """Coordinates of point j of a ring, in half INT8 steps."""
    angle = (phase % 192 + j * 192 // count) % 192
    quadrant = angle // 48
    residual = angle % 48
    if quadrant % 2 == 0:
        c, s = SINE[48 - residual], SINE[residual]
    else:
        c, s = SINE[residual], SINE[48 - residual]
    x = (radius * c + 8192) >> 14
    y = (radius * s + 8192) >> 14
    if quadrant in (1, 2):
        x = -x
    if quadrant in (2, 3):
        y = -y
    return x, y


def points(page, modulation):
    """Points of a modulation in label-independent order p, half INT8 steps."""
    out = []
    for radius_name, phase_name, count in RINGS[modulation]:
        radius = field(page, radius_name)
        phase = field(page, phase_name)
        out += [ring_point(radius, phase, j, count) for j in range(count)]
    return out


def store(page):
    """The 60-slot point store of one page."""
    out = []
    for modulation in range(4):
        out += points(page, modulation)
    return out


# Distances and LLRs

def distances(symbol_i, symbol_q, point_list):
    return [(2 * symbol_i - x) ** 2 + (2 * symbol_q - y) ** 2 for x, y in point_list]


def bit_minima(dist, label_list, bits):
    result = []
    for k in range(bits):
        zero = [d for d, lab in zip(dist, label_list) if not (lab >> k) & 1]
        one = [d for d, lab in zip(dist, label_list) if (lab >> k) & 1]
        result.append((min(zero) if zero else EMPTY_DISTANCE,
                       min(one) if one else EMPTY_DISTANCE))
    return result


def scale_factors(variance, llr_scale):
    """Normalizing shifts and mantissa (a, h, G) for a variance and LLR_SCALE."""
    v = max(int(variance), 1)
    n = v.bit_length() - 1
    index = ((v << (15 - n)) >> 9) & 63
    q = llr_scale * RECIP[index]
    if q == 0:
        return None
    j = q.bit_length() - 1
    mantissa = q >> (j - 9)
    exponent = 31 + n - j
    return max(0, exponent - 16), min(exponent, 16), mantissa


def llr_value(d0, d1, factors):
    if factors is None:
        return 0
    shift_a, shift_h, mantissa = factors
    magnitude = abs(d1 - d0)
    product = min(4095, magnitude >> shift_a) * mantissa
    value = min(LLR_MAX, (product + (1 << (shift_h - 1))) >> shift_h)
    return -value if d1 < d0 else value


def demap(symbol_i, symbol_q, page, modulation, variance):
    """Six LLRs of one data symbol and its nearest squared distance."""
    point_list = points(page, modulation)
    dist = distances(symbol_i, symbol_q, point_list)
    minima = bit_minima(dist, labels(page, modulation), MOD_BITS[modulation])
    factors = scale_factors(variance, field(page, "LLR_SCALE"))
    llrs = [llr_value(d0, d1, factors) for d0, d1 in minima]
    return llrs + [0] * (SLOTS - len(llrs)), min(dist)


def pack_slot(llrs):
    word = 0
    for k, value in enumerate(llrs):
        word |= (value & 63) << (6 * k)
    return word


# Noise variance

@dataclasses.dataclass
class Bank:
    estimate: int = NVAR_RESET
    total: int = 0
    count: int = 0
    valid: bool = False


class NoiseEstimator:
    """Per-bank pilot estimator, updated beat by beat."""

    def __init__(self):
        self.banks = [Bank(), Bank()]
        self.hold = False

    def clear(self):
        for bank in self.banks:
            bank.total = 0
            bank.count = 0
            bank.valid = False

    def seed(self, value):
        for bank in self.banks:
            if not bank.valid:
                bank.estimate = value

    def beat(self, bank_index, errors, log2):
        if self.hold or not errors:
            return
        bank = self.banks[bank_index]
        shift = max(2, log2)
        size = 1 << shift
        if bank.count + len(errors) >= size:
            take = max(0, size - bank.count)
            total = bank.total + sum(errors[:take])
            bank.estimate = min(65535, (total + size // 2) >> shift)
            bank.valid = True
            bank.total = sum(errors[take:])
            bank.count = len(errors) - take
        else:
            bank.total += sum(errors)
            bank.count += len(errors)

    def status(self):
        """Status words 0 and 1 as one integer."""
        return (self.banks[0].estimate | (self.banks[1].estimate << 16)
                | (int(self.banks[0].valid) << 32) | (int(self.banks[1].valid) << 33))


# Whole unit

@dataclasses.dataclass
class Item:
    i: int
    q: int
    erase: bool
    kind: int
    desc: int
    bank: int
    fstart: bool
    flast: bool
    wlast: bool


@dataclasses.dataclass
class Descriptor:
    frame: int
    mode: int
    modulation: int
    page: int

    def pack(self):
        return (self.frame & 0xFFFF) | (self.mode << 16) | (self.modulation << 20) | (self.page << 22)


class Demapper:
    """Beat-level model of the demapper and packer.

    beat() takes the items of one input beat and returns the LLR beats that
    it completes, each a dict with data, user, last, page and erased count,
    and the (sum, count, bank) report of the window it finishes, if any.
    """

    def __init__(self, lanes, pages, descriptors):
        self.lanes = lanes
        self.pages = pages
        self.descriptors = descriptors
        self.noise = NoiseEstimator()
        self.held = []
        self.frame_mode = 0
        self.frame_page = 0
        self.first_beat = True
        self.window_total = 0
        self.window_count = 0

    def beat(self, items):
        head = items[0]
        desc = self.descriptors[head.desc]
        page = self.pages[desc.page]
        bank = head.bank
        if head.fstart:
            self.frame_mode = desc.mode
            self.frame_page = desc.page
            self.first_beat = True
        amp = field(page, "PILOT_AMP")
        errors = [(it.i - amp) ** 2 + it.q ** 2 for it in items
                  if it.kind == TYPE_PILOT and not it.erase]
        self.noise.beat(bank, errors, field(page, "NVAR_LOG2"))
        variance = self.noise.banks[bank].estimate
        out = []
        for it in items:
            if it.kind != TYPE_DATA:
                continue
            llrs, nearest = demap(it.i, it.q, page, desc.modulation, variance)
            if it.erase:
                llrs = [0] * SLOTS
            else:
                self.window_total += nearest
                self.window_count += 1
            self.held.append((pack_slot(llrs), it.erase))
        while len(self.held) > self.lanes:
            out.append(self._emit(self.held[:self.lanes], False))
            self.held = self.held[self.lanes:]
        if items[-1].flast:
            if self.held:
                out.append(self._emit(self.held, True))
            elif out:
                out[-1]["last"] = True
            self.held = []
        report = None
        if items[-1].wlast:
            report = (self.window_total, self.window_count, bank)
            self.window_total = 0
            self.window_count = 0
        return out, report

    def _emit(self, slots, last):
        data = 0
        valid = 0
        erase = 0
        for s, (word, erased) in enumerate(slots):
            data |= word << (36 * s)
            valid |= 1 << s
            erase |= int(erased) << s
        user = (valid | (erase << self.lanes) | (int(self.first_beat) << (2 * self.lanes))
                | (self.frame_mode << (2 * self.lanes + 1)))
        self.first_beat = False
        return {"data": data, "user": user, "last": last, "page": self.frame_page,
                "erased": bin(erase).count("1")}


# Decision-distance report of a window

def nearest_distance(symbol_i, symbol_q, page, modulation):
    """Nearest squared distance to the modulation's points, in quarter INT8 steps squared."""
    return min(distances(symbol_i, symbol_q, points(page, modulation)))


def window_report(symbols, page, modulation, bank):
    """Report (D, n, bank) of a finished window.

    ``symbols`` holds (i, q, erased, kind) of the window's symbols in order. Only data symbols that
    are not erased add to the sum and the count, so a window of pilots or erasures gives n = 0.
    """
    total = 0
    count = 0
    for symbol_i, symbol_q, erased, kind in symbols:
        if kind != TYPE_DATA or erased:
            continue
        total += nearest_distance(int(symbol_i), int(symbol_q), page, modulation)
        count += 1
    return total, count, bank
