"""Command files, vectors and expected frames for the chain dialect of tb_cap_player (+chain)."""

import itertools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from pkd_model import chain, dmap, network, waveform  # noqa: E402
from pkd_model import str as timing_model  # noqa: E402

ADC_RATE = {1: 320e6, 4: 1280e6}
# BPSK symbols ahead of the first frame of every waveform
LEAD_SYMBOLS = 64
STORE_SIZE = {1: 1024, 4: 4096}
IMAGE_BASE = 0x0001_0000
QSHIFT = 7

# Register addresses
A_COMMIT = 0x000C
A_CST = 0x0010
A_STATUS = 0x001C
A_DEC = 0x0400
A_MF_COEF_ADDR = 0x0700
A_MF_COEF_DATA = 0x0704
A_MF_STATUS = 0x0780
A_STR_STEP = 0x0800
A_STR_WORD1 = 0x0804
A_STR_CTL = 0x0900
A_FSC_FORMAT = 0x0A10
A_FSC_LAYOUT = 0x0A14
A_FSC_SPACING = 0x0A18
A_FSC_ACCEPT = 0x0A1C
A_FSC_CARRIER = 0x0A24
A_SEQ_WORD0 = 0x0C00
A_SEQ_CTL = 0x0D00
A_DMAP = 0x1000
BASE_CNT = 0x1200

# Counter indices
CNT = dict(FRAME_LOCK=0, FRAME_LOST=1, TIMING_SKIP=2, TIMING_INSERT=3, CYCLE_SLIP=4, ERASED_SYM=5,
           FB_WINDOW=6, OVERFLOW_SEG=8, FRAME_OUT=14, NO_BANK=20, FRAME_DROP=25)

# Groups
FRONT = 1
FRAME = 2
SEQ = 4

# Slips one run of erasures may hold, when they come close together
MAX_SLIPS_PER_RUN = 3

MODE_TABLE = tuple(dmap.modulation_of_mode(dmap.page_from_words(dmap.CFG_RESET), m)
                   for m in range(16))


class Script:
    """Lines of the bench's command file."""

    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def say(self, text):
        self.add("say", text)

    def phase(self, name, budget):
        self.add("phase", name)
        self.add("budget", budget)

    def wr(self, addr, data):
        self.add("wr", "%04x" % addr, "%08x" % (data & 0xFFFFFFFF))

    def rmw(self, addr, mask, data):
        self.add("rmw", "%04x" % addr, "%08x" % mask, "%08x" % (data & mask))

    def expect(self, addr, value, mask):
        self.add("expect", "%04x" % addr, "%08x" % value, "%08x" % mask)

    def commit(self, groups, budget=4000):
        self.add("commit", "%x" % groups, budget)

    def counter(self, name, op, value=0):
        self.add("counter", CNT[name], op, value)

    def save(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def page_words(page):
    return [(page >> (32 * i)) & 0xFFFFFFFF for i in range(dmap.CFG_WORDS)]


def page_modulations(page):
    return tuple(dmap.modulation_of_mode(page, m) for m in range(16))


def custom_page(seed):
    """A page with its own ring radii, phases and shuffled labels, every modulation kept usable."""
    rng = np.random.default_rng(seed)
    page = dmap.page_from_words(dmap.CFG_RESET)
    page = dmap.set_field(page, "QPSK_RAD", 136)
    page = dmap.set_field(page, "QPSK_PHASE", 20)
    page = dmap.set_field(page, "8PSK_RAD", 124)
    page = dmap.set_field(page, "8PSK_PHASE", 12)
    page = dmap.set_field(page, "16APSK_RAD1", 60)
    page = dmap.set_field(page, "16APSK_RAD2", 148)
    page = dmap.set_field(page, "16APSK_PHASE2", 16)
    page = dmap.set_field(page, "32APSK_RAD1", 34)
    page = dmap.set_field(page, "32APSK_RAD2", 92)
    page = dmap.set_field(page, "32APSK_RAD3", 160)
    page = dmap.set_field(page, "32APSK_PHASE3", 6)
    for modulation in range(4):
        labels = rng.permutation(1 << dmap.MOD_BITS[modulation])
        page = dmap.set_labels(page, modulation, [int(v) for v in labels])
    return page


def constellations(page):
    return {m: waveform.constellation(m, page) for m in range(4)}


# Front gain from the model

def front_gain(sps, beta, lanes, seed, esn0_db=35.0):
    """Complex gain from a sent symbol to its on-time INT8 sample, from the chain model.

    The model runs without decimation at the post-decimation rate, because the halfband stages have
    unit gain in the signal band. The AGC normalizes the total power at the ADC rate, so the gain is
    scaled for the noise the decimation stages remove.
    """
    fmt = waveform.FrameFormat(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16,
                               pilot_spacing=128)
    post = min(sps, 8.0)
    cfg = chain.ChainConfig(lanes=1, sps=post, beta=beta, fmt=fmt)
    wave = waveform.generate(fmt, [0] * 8, post, beta, seed,
                             channel=waveform.Channel(esn0_db=esn0_db, phase=0.4))
    wave["period"] = post
    wave["timing_offset"] = 0.0
    gain = chain.on_time_gain(chain.run(wave, cfg), wave, 4, fmt.frame_len)
    noise = 10.0 ** (-esn0_db / 10.0)
    return gain * np.sqrt((1.0 + post * noise) / (1.0 + sps * noise))


def decimation_for(sps):
    """Halfband stages that bring the ADC samples per symbol to at most 8."""
    stages = 0
    while sps / (1 << stages) > 8.0 + 1e-9 and stages < 4:
        stages += 1
    return stages


# Configuration

def configure(script, lanes, sps, beta, fmt, page, erase_reach=255, batch=0, slip_erase=2,
              image=IMAGE_BASE, stages=None, banks=2):
    """Reset, then every group and both banks, for a rate of sps ADC samples per symbol.

    stages overrides the halfband stage count that decimation_for chooses. With banks of 1 only
    bank 0 is loaded, and it stays primary with fallback allowed, as after reset.
    """
    if stages is None:
        stages = decimation_for(sps)
    post = sps / (1 << stages)
    script.add("reset")
    script.say("FRONT group: %d halfband stages, %.4f samples per symbol at the filter" %
               (stages, post))
    script.wr(A_DEC, stages)
    script.wr(A_STR_STEP, timing_model.step_for(post))
    script.rmw(A_STR_WORD1, 0xFFFF, timing_model.recip_for(post))
    script.wr(A_MF_COEF_ADDR, 0)
    for ci, cq in chain.rrc_coefficients(beta, post)[1]:
        script.wr(A_MF_COEF_DATA, ((cq & 0xFFFF) << 16) | (ci & 0xFFFF))
    script.commit(FRONT)
    script.expect(A_MF_STATUS, 1, 5)

    script.say("FRAME group: frame of %d symbols, page and mode table" % fmt.frame_len)
    script.rmw(A_FSC_FORMAT, 0xFFF, fmt.uw_len | (fmt.hdr_rep << 8))
    guard = chain.REF_GUARD
    script.wr(A_FSC_LAYOUT, fmt.frame_len | (fmt.pilot_len << 16) | (guard << 24))
    script.wr(A_FSC_SPACING, fmt.pilot_spacing)
    script.say("front-end loop hold over the reference symbols, guard %d" % guard)
    script.rmw(A_FSC_FORMAT, 1 << 30, 1 << 30)
    script.rmw(A_FSC_CARRIER, 0x0F000000, QSHIFT << 24)
    write_page(script, page)
    script.commit(FRAME)

    script.say("SEQ group: quantization shift, erasure reach %d" % erase_reach)
    script.wr(A_SEQ_WORD0, QSHIFT | (slip_erase << 4) | (batch << 8) | (erase_reach << 16) | (48 << 24))
    script.commit(SEQ)
    script.expect(A_CST, 0, 0x000FFF00)

    # Load bank 0 alone when asked
    if banks == 1:
        script.say("reference network into bank 0 alone")
        script.add("load", "%x" % image, 0, 1)
        script.expect(A_STATUS, 0x08, 0x38)
        script.add("fillsize", STORE_SIZE[lanes])
        return

    # Load bank 1, make it primary, then load bank 0
    script.say("reference network into both banks, bank 1 primary, fallback off")
    script.add("load", "%x" % image, 1, 1)
    script.wr(A_SEQ_CTL, 1)
    script.add("load", "%x" % image, 0, 1)
    script.expect(A_STATUS, 0x18, 0x38)
    script.add("fillsize", STORE_SIZE[lanes])


def write_page(script, page):
    for index, word in enumerate(page_words(page)):
        script.wr(A_DMAP + 4 * index, word)


def write_network(out, sps, beta, lanes, seed, base=IMAGE_BASE, fresh=True):
    """Reference network for the rate into mem.hex at base, returning the network."""
    gain = front_gain(sps, beta, lanes, seed)
    net = network.reference_network(gain)
    layer = net.layers[0]
    print("  front gain %.2f at %.1f degrees, layer 1 weight %s scale %d shift %d" % (
        abs(gain), np.degrees(np.angle(gain)), layer.weights[0, 8], int(layer.scale[0]),
        layer.shift), flush=True)
    beats = network.image(net)
    assert network.image(network.parse_image(beats)) == beats
    path = os.path.join(out, "mem.hex")
    if fresh and os.path.exists(path):
        os.remove(path)
    network.write_memfile(path, beats, base)
    return net


# Stimulus

def make_wave(out, name, fmt, modes, sps, lanes, seed, beta=0.25, esn0_db=35.0, pages=None,
              symbol_ppm=0.0, timing_offset=0.0, freq=0.0):
    """ADC vectors and expected frames for a list of modes.

    pages gives the demapper page of every frame (the mode table, the constellation and the labels
    the frame is sent with). Returns the waveform.
    """
    pages = pages or [dmap.page_from_words(dmap.CFG_RESET)] * len(modes)

    # Build frames page by page, so each keeps its own constellation
    groups = []
    start = 0
    for index in range(1, len(modes) + 1):
        if index == len(modes) or pages[index] != pages[start]:
            groups.append((start, index))
            start = index
    symbols, labels = [], []
    rng = np.random.default_rng(seed)
    for first, last in groups:
        page = pages[first]
        group_fmt = waveform.FrameFormat(frame_len=fmt.frame_len, uw_len=fmt.uw_len,
                                         uw_pattern=fmt.uw_pattern, hdr_rep=fmt.hdr_rep,
                                         pilot_len=fmt.pilot_len,
                                         pilot_spacing=fmt.pilot_spacing,
                                         mode_table=page_modulations(page))
        built = waveform.build_frames(group_fmt, list(modes[first:last]), rng, constellations(page))
        symbols.append(built["symbols"])
        labels.append(built["labels"])
    channel = waveform.Channel(esn0_db=esn0_db, freq=freq, phase=0.4)
    lead = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, LEAD_SYMBOLS))
    sent = np.concatenate([lead] + symbols)
    samples = int(np.ceil(len(sent) * sps))
    x = waveform.shape(sent, sps, beta, samples, symbol_ppm=symbol_ppm, timing_offset=timing_offset)
    adc_i, adc_q, _ = waveform.apply_channel(x, sps, channel, rng)
    clocks = waveform.write_adc(os.path.join(out, "adc_%s.hex" % name), adc_i, adc_q, lanes)
    layout = fmt.layout()
    data = layout == waveform.TYPE_DATA
    all_labels = np.concatenate(labels)
    with open(os.path.join(out, "expected_%s.txt" % name), "w") as handle:
        for frame, mode in enumerate(modes):
            modulation = page_modulations(pages[frame])[mode]
            frame_labels = all_labels[frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
            handle.write("frame %d %d %d\n" % (mode, int(np.count_nonzero(data)),
                                                waveform.MOD_BITS[modulation]))
            for label in frame_labels[data]:
                handle.write("%x\n" % label)
    print("  %s: %d frames of %d symbols, %.4f samples per symbol, %d ADC clocks" % (
        name, len(modes), fmt.frame_len, sps, clocks), flush=True)
    return dict(symbols=sent[64:], labels=all_labels, modes=np.asarray(modes), clocks=clocks)


def rate_runs(out, lanes, seed, runs, beta=0.25):
    """Command file that locks and checks a few clean frames at each rate, after a reset each.

    runs holds (name, baud, frame format, modes, frames to check) per rate.
    """
    script = Script()
    script.add("mem", "mem.hex")
    for index, (name, baud, fmt, modes, checked) in enumerate(runs):
        sps = ADC_RATE[lanes] / baud
        base = IMAGE_BASE + 0x10000 * index
        print("%s: %.1f Mbaud, %.4f samples per symbol, %d halfband stages" % (
            name, baud / 1e6, sps, decimation_for(sps)), flush=True)
        write_network(out, sps, beta, lanes, seed + 100 + index, base=base, fresh=index == 0)
        wave = make_wave(out, name, fmt, modes, sps, lanes, seed + index, beta=beta)
        script.add("section", name)
        script.phase("%s configure" % name, 300000)
        configure(script, lanes, sps, beta, fmt, dmap.page_from_words(dmap.CFG_RESET), image=base)
        script.phase("%s frames" % name, 2 * wave["clocks"] + 200000)
        script.add("fec", "expected_%s.txt" % name, 0)
        script.add("bp", 100, 512, 1)
        script.add("play", "adc_%s.hex" % name)
        script.add("lock", 2 * wave["clocks"])
        script.add("frames", checked, 2 * wave["clocks"])
        script.add("locked")
        script.add("drain", 4000)
        script.add("check", 0, 0)
        for counter in ("OVERFLOW_SEG", "FRAME_LOST", "FRAME_DROP", "NO_BANK"):
            script.counter(counter, "eq", 0)
        script.counter("ERASED_SYM", "erased")
        script.counter("FRAME_OUT", "frames")
    script.save(os.path.join(out, "script.txt"))


# Slip repair checks on the frames the bench dumped

def read_dump(path):
    """Frames of a dump: (expected frame index, mode, [(erased, received label, sent label)]).

    The frame that the idle flush completed after the input stop keeps only its symbols ahead of
    its final erased run, which the bench names in a tail line.
    """
    frames = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words[0] == "frame":
                frames.append((int(words[1]), int(words[2]), []))
            elif words[0] == "tail":
                index, kept = int(words[1]), int(words[2])
                if not frames or frames[-1][0] != index:
                    raise ValueError("tail line for frame %d after frame %s" % (
                        index, frames[-1][0] if frames else None))
                print("dump: frame %d closed after the input stop, its last %d symbols left out" %
                      (index, len(frames[-1][2]) - kept))
                del frames[-1][2][kept:]
            else:
                frames[-1][2].append(tuple(int(w) for w in words))
    return frames


def repair_offsets(fmt, slip_erase, kind):
    """Frame positions the model's slip repair erases around one slip, relative to the slip.

    A skip is placed at the missing position p, an insert at the position q that the symbol after
    the dropped one takes. The slip is put in the middle of the second of three frames.
    """
    from pkd_model import seq
    cfg = seq.SeqConfig(slip_erase=slip_erase, frame_len=fmt.frame_len, uw_len=fmt.uw_len,
                        hdr_rep=fmt.hdr_rep, pilot_len=fmt.pilot_len,
                        pilot_spacing=fmt.pilot_spacing)
    where = fmt.frame_len + fmt.frame_len // 2
    items = []
    for pos in range(3 * fmt.frame_len):
        slip = seq.SLIP_NONE
        if kind == "skip" and pos == where:
            continue
        if kind == "skip" and pos == where + 1:
            slip = seq.SLIP_SKIP
        if kind == "insert" and pos == where:
            for mid in (False, True):
                items.append(seq.Item(i=0, q=0, tag=False, mid=mid,
                                      slip=seq.SLIP_INSERT if not mid else seq.SLIP_NONE,
                                      type=0, pos=pos, desc=0, lock=True))
        for mid in (False, True):
            items.append(seq.Item(i=0, q=0, tag=False, mid=mid,
                                  slip=slip if not mid else seq.SLIP_NONE,
                                  type=0, pos=pos % fmt.frame_len, desc=0, lock=True))
    symbols = seq.repair(items, cfg)[0].symbols
    return sorted(n - where for n, s in enumerate(symbols) if s.erased or s.tag_on)


def explain_run(run, offsets, present, width):
    """Slips whose repairs erase exactly the data positions of a run, or None."""
    candidates = [(kind, p) for kind in ("skip", "insert")
                  for p in range(run[0] - width, run[-1] + width + 1)]

    # Slips close together erase the union of their repairs
    for count in range(1, MAX_SLIPS_PER_RUN + 1):
        for group in itertools.combinations(candidates, count):
            if len({p for _, p in group}) != count:
                continue
            union = set()
            for kind, p in group:
                union |= {p + o for o in offsets[kind]}
            if union & present == set(run):
                return sorted(group, key=lambda item: item[1])

    # A longer burst of drops is accepted when it erases every data symbol of its span, and it
    # needs at least one skip per repair width
    span = run[-1] - run[0] + 1
    if span >= width and set(range(run[0], run[-1] + 1)) & present == set(run):
        return [("burst", run[0] + 2 + width * n) for n in range(-(-span // width))]
    return None


def slip_runs(frames, fmt, slip_erase):
    """Match every run of erased data symbols against slips of the model's repair rule.

    Returns the matches as (kind, global position) and the runs no slips explain. A run that takes
    more than MAX_SLIPS_PER_RUN slips is matched as a burst of the fewest skips that can erase it.
    """
    data = np.flatnonzero(fmt.layout() == waveform.TYPE_DATA)
    erased = set()
    present = set()
    for index, mode, symbols in frames:
        for n, (flag, _, _) in enumerate(symbols):
            position = index * fmt.frame_len + int(data[n])
            present.add(position)
            if flag:
                erased.add(position)
    offsets = {kind: repair_offsets(fmt, slip_erase, kind) for kind in ("skip", "insert")}
    width = max(len(v) for v in offsets.values())
    runs = []
    for position in sorted(erased):
        if runs and position - runs[-1][-1] <= width:
            runs[-1].append(position)
        else:
            runs.append([position])
    matches, unexplained = [], []
    for run in runs:
        found = explain_run(run, offsets, present, width)
        if found is None:
            # Groups of slips a few symbols apart explain the run piece by piece
            pieces, piece = [], [run[0]]
            for position in run[1:]:
                if set(range(piece[-1] + 1, position)) & present:
                    pieces.append(piece)
                    piece = []
                piece.append(position)
            pieces.append(piece)
            parts = [explain_run(p, offsets, present, width) for p in pieces]
            if len(pieces) > 1 and all(part is not None for part in parts):
                found = [slip for part in parts for slip in part]
        if found:
            matches += found
        else:
            unexplained.append(run)
    return matches, unexplained, offsets


def decision_errors(frames, fmt):
    """Global frame positions of unerased data symbols whose label differs from the sent one."""
    data = np.flatnonzero(fmt.layout() == waveform.TYPE_DATA)
    wrong = []
    for index, mode, symbols in frames:
        for n, (flag, received, sent) in enumerate(symbols):
            if not flag and received != sent:
                wrong.append(index * fmt.frame_len + int(data[n]))
    return wrong


def counter_from_log(path, index):
    """First value the bench printed for a counter."""
    with open(path) as handle:
        for line in handle:
            if line.startswith("[chain] counter %d reads " % index):
                return int(line.split()[4])
    return None
