"""Recovery after a dropout with false unique-word candidates, for the frame sync testbenches."""

import dataclasses

import numpy as np

import fsclib
from pkd_model import fsc as model
from pkd_model import waveform as wf

FRAME_LEN = 512
HDR_REP = 3
PILOT_LEN = 8
LEAD = 40
DROPOUT = 2000
ESN0 = 40.0
FREQ = 0.0005
MISS_N = 3
UW_128 = 0x6B1D4F2A_93C85E17_1EE69D58_F3C2A64B
# Items leave the unit this many clocks after they arrived (frame sync design, tagging)
LATENCY = 19
# A unique-word verdict follows the arrival of the window's last symbol by about 16 clocks
VERDICT_CLOCKS = 40
# Margins on the correlator rule of the model for the windows of the stimulus
ACCEPT_MARGIN = 1.25
REJECT_MARGIN = 0.9
ATTEMPTS = 20


@dataclasses.dataclass
class Scenario:
    """One segment: lock from reset, then a dropout that ends erase_end symbols into the frame
    drop_frame, whose data hold the false runs.

    runs holds the data-symbol index of the first symbol of each false run, which sends one QPSK
    point times the unique-word pattern. sps gives the item rate as ADC samples per symbol at one
    ADC sample per clock and lane.
    """
    uw_len: int
    confirm_n: int
    runs: tuple
    erase_end: int
    sps: float
    point: int = 0
    pilot_spacing: int = 100

    @property
    def drop_frame(self):
        return self.confirm_n + 6

    @property
    def clean_frame(self):
        """First frame whose unique word reaches the correlator with no symbol erased."""
        return self.drop_frame + (1 if self.erase_end > 0 else 0)

    @property
    def lock_frame(self):
        return self.clean_frame + self.confirm_n

    @property
    def frames(self):
        return self.lock_frame + 3

    def label(self):
        return "UW_LEN %d CONFIRM_N %d" % (self.uw_len, self.confirm_n)


def frame_format(sc):
    pattern = UW_128 if sc.uw_len == 128 else UW_128 & ((1 << 64) - 1)
    return fsclib.default_format(frame_len=FRAME_LEN, uw_len=sc.uw_len, uw_pattern=pattern,
                                 hdr_rep=HDR_REP, pilot_len=PILOT_LEN,
                                 pilot_spacing=sc.pilot_spacing)


def model_config(fmt, accept_frac=0x4000):
    return model.Config(uw_pattern=fmt.uw_pattern, uw_len=fmt.uw_len, accept_frac=accept_frac)


def symbol_index(frame, pos):
    """Segment symbol index of a frame position."""
    return LEAD + frame * FRAME_LEN + pos


def run_ends(sc, fmt):
    """Frame position in frame D of the last symbol of each false run."""
    data = np.nonzero(fmt.layout() == wf.TYPE_DATA)[0]
    ends = []
    for first in sc.runs:
        positions = data[first:first + sc.uw_len]
        if len(positions) != sc.uw_len or positions[-1] - positions[0] != sc.uw_len - 1:
            raise ValueError("false run at data %d is not one run of data symbols" % first)
        ends.append(int(positions[-1]))
    return ends


def cfg_block(sc):
    fmt = frame_format(sc)
    return (fmt, None, dict(confirm_n=sc.confirm_n, miss_n=MISS_N))


# Stimulus

def _truncate(stream, length):
    for name, value in vars(stream).items():
        if isinstance(value, list) and name != "segment_start":
            del value[length:]
    stream.segment_start.pop()


def _ratios(cfg, i, q):
    """|C|^2 / E^2 of the window ending at every on-time item, in the arithmetic of the model's
    correlator rule, as a first screen."""
    half = 1 << (cfg.corr_shift - 1)
    si = np.clip((i + half) >> cfg.corr_shift, -127, 127)
    sq = np.clip((q + half) >> cfg.corr_shift, -127, 127)
    dr = (si[1:] * si[:-1] + sq[1:] * sq[:-1]) >> 4
    di = (sq[1:] * si[:-1] - si[1:] * sq[:-1]) >> 4
    energy = np.concatenate([[0], np.cumsum((si * si + sq * sq) >> 4)])
    uw = cfg.uw_symbols()
    sign = uw[1:] * uw[:-1]
    length = cfg.uw_len
    cr = np.correlate(dr, sign, mode="valid").astype(float)
    ci = np.correlate(di, sign, mode="valid").astype(float)
    total = (energy[length:] - energy[:-length]).astype(float)
    ratio = np.zeros(len(i))
    ratio[length - 1:] = (cr * cr + ci * ci) / np.maximum(total, 1.0) ** 2
    return ratio


def _windows(stream, start, fmt, expected, search):
    """Check the windows of UW_LEN on-time items with the model's correlator rule.

    Every window without an erased symbol that ends at a symbol of expected must be accepted with
    a margin, and every other one that ends in a range of search, where the unit searches or
    confirms, must be rejected with a margin. Returns the windows that fail.
    """
    on = [k for k in range(start, len(stream.i)) if not stream.mid[k]]
    i = np.array([stream.i[k] for k in on], dtype=np.int64)
    q = np.array([stream.q[k] for k in on], dtype=np.int64)
    tag = np.array([stream.tag[k] for k in on], dtype=bool)
    accept = model_config(fmt, int(0x4000 * ACCEPT_MARGIN))
    reject = model_config(fmt, int(0x4000 * REJECT_MARGIN))
    length = fmt.uw_len
    erased = np.concatenate([[0], np.cumsum(tag)])
    ratio = _ratios(accept, i, q)
    screen = 0.5 * 0x4000 * REJECT_MARGIN / 65536
    missed, unintended = [], []
    for n in range(length - 1, len(on)):
        if erased[n + 1] - erased[n + 1 - length]:
            continue
        window = slice(n + 1 - length, n + 1)
        if n in expected:
            if not model.uw_accepted(accept, i[window], q[window]):
                missed.append(n)
        elif ratio[n] > screen and any(low <= n < high for low, high in search):
            if model.uw_accepted(reject, i[window], q[window]):
                unintended.append(n)
    return missed, unintended


def add_scenario(stream, sc, lanes, seed, number):
    """Append one scenario as a segment, drawing its data again while random data would hold a
    correlator candidate of their own."""
    fmt = frame_format(sc)
    ends = run_ends(sc, fmt)
    point = wf.default_constellation(wf.MOD_QPSK)[sc.point]
    uw = fmt.uw_symbols()
    patch = [(symbol_index(sc.drop_frame, end - sc.uw_len + 1), uw * point) for end in ends]
    drop_end = symbol_index(sc.drop_frame, sc.erase_end)
    expected = {symbol_index(frame, sc.uw_len - 1) for frame in range(sc.frames)}
    expected |= {symbol_index(sc.drop_frame, end) for end in ends}
    search = [(0, symbol_index(sc.confirm_n, sc.uw_len)),
              (drop_end - DROPOUT, symbol_index(sc.lock_frame, sc.uw_len))]
    rate = 2.0 * lanes / sc.sps
    start = len(stream.i)
    for attempt in range(ATTEMPTS):
        rng = np.random.default_rng([seed, lanes, number, attempt])
        fsclib.add_segment(stream, fmt, [0] * sc.frames, rng, esn0_db=ESN0, freq=FREQ,
                           phase0=rng.uniform(-np.pi, np.pi), lead=LEAD,
                           erase=[(drop_end - DROPOUT, DROPOUT)], patch=patch, rate=rate)
        missed, unintended = _windows(stream, start, fmt, expected, search)
        if missed:
            raise ValueError("%s: the windows ending at symbols %s are not accepted with margin"
                             % (sc.label(), missed))
        if not unintended:
            break
        print("  %s: random data near the correlator threshold at symbols %s, drawing again"
              % (sc.label(), unintended), flush=True)
        _truncate(stream, start)
    else:
        raise ValueError("%s: no clean draw in %d attempts" % (sc.label(), ATTEMPTS))
    print("segment %d: %s, %d-symbol dropout ending at position %d of frame %d, false runs ending "
          "at positions %s of that frame, %.2f items per clock, the model accepts every unique "
          "word and false run and nothing else while the unit searches"
          % (number, sc.label(), DROPOUT, sc.erase_end, sc.drop_frame, ends, rate), flush=True)


def generate(args, scenarios):
    stream = fsclib.Stream()
    fsclib.write_cfgs(args.out, [cfg_block(sc) for sc in scenarios])
    rng = np.random.default_rng(args.seed + 7 * args.lanes)
    for number, sc in enumerate(scenarios):
        if number:
            stream.mark_op(fsclib.OP_RESET | fsclib.OP_CFG_NEXT)
        add_scenario(stream, sc, args.lanes, args.seed, number)
    fsclib.write_stim(args.out, stream, args.lanes, rng)


# Checks

class Segment:
    """Output, truth and events of one scenario, with the clock at which each symbol arrived."""

    def __init__(self, sc, res, truth, events):
        self.sc = sc
        self.fmt = frame_format(sc)
        self.res = res
        self.truth = truth
        self.events = events
        self.label = sc.label()
        self.item = {}
        for k in range(len(res["cycle"])):
            if not truth["mid"][k] and truth["frame"][k] >= 0:
                self.item.setdefault((int(truth["frame"][k]), int(truth["pos"][k])), k)

    def arrival(self, frame, pos):
        """Clock in which the on-time item of a symbol reached the unit."""
        k = self.item.get((frame, pos))
        if k is None:
            fsclib.fail("%s: no output item of frame %d position %d" % (self.label, frame, pos))
        return int(self.res["cycle"][k]) - LATENCY

    def times(self, name):
        return [c for c, kind, _ in self.events if kind == name]

    def nearest_word(self, cycle):
        """Frame whose unique word arrived last before a clock."""
        best = None
        for frame in range(self.sc.frames):
            k = self.item.get((frame, self.sc.uw_len - 1))
            if k is not None and int(self.res["cycle"][k]) - LATENCY <= cycle:
                best = frame
        return best


def check_first_lock(seg):
    """Lock from reset in frame CONFIRM_N, lost once in the dropout."""
    first = fsclib.check_lock_start(seg.label, seg.res, seg.truth, seg.sc.confirm_n,
                                    seg.sc.uw_len)
    unlocks = seg.times("unlock")
    erased = symbol_index(seg.sc.drop_frame, seg.sc.erase_end) - DROPOUT - LEAD
    drop_start = seg.arrival(erased // FRAME_LEN, erased % FRAME_LEN)
    if len(unlocks) != 1 or unlocks[0] < drop_start:
        fsclib.fail("%s: losses of lock at clocks %s, expected one in the dropout from clock %d"
                    % (seg.label, unlocks, drop_start))
    early = [c for c in seg.times("unconfirmed") if c < unlocks[0]]
    if early:
        fsclib.fail("%s: candidate rejected at clock %d before the dropout" % (seg.label, early[0]))
    print("%s: locked in frame %d at clock %d, lock lost at clock %d in the dropout from clock %d"
          % (seg.label, seg.sc.confirm_n, seg.res["cycle"][first], unlocks[0], drop_start),
          flush=True)
    return unlocks[0]


def pilot_ends(seg, end):
    """Clocks at which the last symbol of each pilot block arrived under the flywheel that a false
    run ending at frame position end of frame D places, over that frame and the next."""
    sc = seg.sc
    layout = seg.fmt.layout()
    last = [p for p in range(len(layout) - 1)
            if layout[p] == wf.TYPE_PILOT and layout[p + 1] != wf.TYPE_PILOT]
    if layout[-1] == wf.TYPE_PILOT:
        last.append(len(layout) - 1)
    origin = sc.drop_frame * FRAME_LEN + end - (sc.uw_len - 1)
    out = []
    for lap in (0, 1):
        for p in last:
            frame, pos = divmod(origin + lap * FRAME_LEN + p, FRAME_LEN)
            if (frame, pos) in seg.item:
                out.append(seg.arrival(frame, pos))
    return out


def check_rejections(seg, unlock):
    """Each false run is rejected once, at one of the pilot blocks its flywheel places or at its own
    expected window one frame later, and nothing else is rejected."""
    sc = seg.sc
    ends = run_ends(sc, seg.fmt)
    checks = [seg.arrival(sc.drop_frame + 1, end) for end in ends]
    pilots = [pilot_ends(seg, end) for end in ends]
    rejected = [c for c in seg.times("unconfirmed") if c > unlock]
    used = set()
    for cycle in rejected:
        match = []
        for k, due in enumerate(checks):
            if k in used:
                continue
            if due <= cycle <= due + VERDICT_CLOCKS:
                match.append((k, "its expected window one frame later", due))
            else:
                for block in pilots[k]:
                    if block <= cycle <= block + VERDICT_CLOCKS and block < due:
                        match.append((k, "the end of a pilot block of its flywheel", block))
                        break
        if not match:
            frame = seg.nearest_word(cycle)
            word = seg.arrival(frame, sc.uw_len - 1)
            fsclib.fail("%s: candidate rejected at clock %d, %d clocks after the unique word of "
                        "frame %d arrived, which is neither the expected window nor a pilot block "
                        "of a false run (their windows arrive at clocks %s)"
                        % (seg.label, cycle, cycle - word, frame, checks))
        k, where, when = match[0]
        used.add(k)
        print("%s: false run ending at position %d of frame %d rejected at clock %d, %d clocks "
              "after %s arrived" % (seg.label, ends[k], sc.drop_frame, cycle, cycle - when, where),
              flush=True)
    if len(rejected) != len(ends):
        fsclib.fail("%s: %d candidates rejected after the dropout, expected %d, one per false run"
                    % (seg.label, len(rejected), len(ends)))


def check_relock(seg, unlock):
    """Lock at the unique word of frame CONFIRM_N after the first clean unique word, the frame
    taken tentatively from its start."""
    sc = seg.sc
    res, truth = seg.res, seg.truth
    # Items tagged before the loss of lock still leave locked after it
    gone = np.nonzero((res["cycle"] > unlock) & (res["lock"] == 0))[0]
    after = np.nonzero((np.arange(len(res["lock"])) > (gone[0] if len(gone) else 0))
                       & (res["lock"] == 1))[0]
    if len(gone) == 0 or len(after) == 0:
        fsclib.fail("%s: no lock after the dropout" % seg.label)
    first = after[0]
    frame, pos = int(truth["frame"][first]), int(truth["pos"][first])
    if frame != sc.lock_frame or pos < sc.uw_len - 1:
        fsclib.fail("%s: lock after the dropout began in frame %d at position %d, expected frame %d "
                    "after its unique word, CONFIRM_N frames after the first clean unique word "
                    "(frame %d)" % (seg.label, frame, pos, sc.lock_frame, sc.clean_frame))
    if np.any(res["lock"][first:] == 0):
        k = first + int(np.nonzero(res["lock"][first:] == 0)[0][0])
        fsclib.fail("%s: lock dropped at frame %d position %d"
                    % (seg.label, truth["frame"][k], truth["pos"][k]))
    locks = [c for c in seg.times("lock") if c > unlock]
    word = seg.arrival(sc.lock_frame, sc.uw_len - 1)
    if len(locks) != 1 or not word <= locks[0] <= word + VERDICT_CLOCKS:
        fsclib.fail("%s: lock events at clocks %s after the dropout, expected one within %d clocks "
                    "of clock %d, when the unique word of frame %d arrived"
                    % (seg.label, locks, VERDICT_CLOCKS, word, sc.lock_frame))

    # The lock frame leaves tentative from its first item until lock is declared, unless at
    # CONFIRM_N 1 it started less than 16 clocks after the check window of the false run rejected
    # last reached the unit, when the interface says it has begun before the word is taken
    flags = sorted((c, v[0]) for c, kind, v in seg.events if kind == "tentative_out")
    start = seg.item[(sc.lock_frame, 0)]
    if sc.confirm_n == 1 and sc.runs:
        check = seg.arrival(sc.drop_frame + 1, run_ends(sc, seg.fmt)[-1])
        gap = seg.arrival(sc.lock_frame, 0) - check
        rejected = [c for c in seg.times("unconfirmed") if c > unlock]
        if rejected and max(rejected) >= check and gap < 16:
            if any(value for when, value in flags if when <= int(res["cycle"][first])
                   and when >= int(res["cycle"][start])):
                fsclib.fail("%s: lock frame %d started %d clocks after the last false run's check "
                            "window and was tentative, which it cannot be by the interface"
                            % (seg.label, sc.lock_frame, gap))
            print("%s: lock frame %d started %d clocks after the last false run's check window, "
                  "so it is not tentative and frame %d is the first delivered"
                  % (seg.label, sc.lock_frame, gap, sc.lock_frame + 1), flush=True)
            return
    for k in range(start, first):
        cycle = int(res["cycle"][k])
        state = 0
        for when, value in flags:
            if when > cycle:
                break
            state = value
        if not state:
            fsclib.fail("%s: item of frame %d position %d left neither locked nor tentative"
                        % (seg.label, truth["frame"][k], truth["pos"][k]))
    delay = (symbol_index(sc.lock_frame, 0) - symbol_index(sc.drop_frame, sc.erase_end)) / FRAME_LEN
    print("%s: lock declared at clock %d, first locked item at frame %d position %d, the frame "
          "tentative from its start %.3f frame lengths after the end of the dropout"
          % (seg.label, locks[0], frame, pos, delay), flush=True)


def check_positions(seg, unlock):
    """Every item from the acquisition on has the position and type it was sent with."""
    sc = seg.sc
    res, truth = seg.res, seg.truth
    since = max([seg.arrival(sc.clean_frame, sc.uw_len - 1)]
                + [c for c in seg.times("unconfirmed") if c > unlock]) + VERDICT_CLOCKS
    begin = int(np.nonzero(res["cycle"] - LATENCY >= since)[0][0])
    if truth["frame"][begin] > sc.lock_frame:
        fsclib.fail("%s: the positions are checked only from frame %d position %d"
                    % (seg.label, truth["frame"][begin], truth["pos"][begin]))
    bad = np.nonzero((res["pos"][begin:] != truth["pos"][begin:])
                     | (res["type"][begin:] != truth["kind"][begin:]))[0]
    if len(bad):
        k = begin + bad[0]
        fsclib.fail("%s: item of frame %d position %d (type %d) left with position %d type %d"
                    % (seg.label, truth["frame"][k], truth["pos"][k], truth["kind"][k],
                       res["pos"][k], res["type"][k]))
    print("%s: %d items with exact position and type from frame %d position %d on"
          % (seg.label, len(res["cycle"]) - begin, truth["frame"][begin], truth["pos"][begin]),
          flush=True)


def run_checks(args, scenarios, verdicts_first=False):
    parts = fsclib.segments(args.out)
    if len(parts) != len(scenarios):
        fsclib.fail("%d segments for %d scenarios" % (len(parts), len(scenarios)))
    for sc, (res, truth, events) in zip(scenarios, parts):
        seg = Segment(sc, res, truth, events)
        unlock = check_first_lock(seg)
        if verdicts_first:
            check_rejections(seg, unlock)
            check_relock(seg, unlock)
        else:
            check_relock(seg, unlock)
            check_rejections(seg, unlock)
        check_positions(seg, unlock)
    print("TEST PASSED", flush=True)
