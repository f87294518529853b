"""Transaction-level model of the receive chain from ADC codes to LLRs.

The front end, decimation, Farrow interpolation, quantization, engine,
post-processing and demapper are the unit models and are bit-exact for
given inputs. The loops are behavioural: the matched filter is a direct
convolution with the programmed coefficients (rounded to 16 bits, within
the 45 dB SQNR target of the FFT filter), timing recovery places every
strobe at the true symbol time and takes the Farrow interpolator's result,
and carrier recovery fits one phase line per frame to the unique word and
pilots. A T/2 sample of the RTL can therefore differ from the model by the
filter's rounding and by the residual timing and phase error of the loops,
so top-level checks compare hard decisions, counts, order and flags, never
LLR values.

The symbols sit in the filtered stream at the sent time plus the front
end's GUARD_PRE, the centre taps of the halfband stages and the filter's
centre tap h[64]. Strobes whose interpolator taps fall outside the stream
give zero, so the last symbols of a waveform that ends right after its
last frame are missing. Such items are marked outside, the carrier fit
leaves them out, and a window that reads one is not complete.
"""

import dataclasses

import numpy as np

from . import common, dec, dmap, fe, network, waveform
from . import str as timing_model

MF_N = 256
MF_TAPS = 129
MF_ONE = 1 << 14
MF_DELAY = 64
EQ_AMP = 64


@dataclasses.dataclass
class ChainConfig:
    lanes: int = 1
    sps: float = 4.0
    beta: float = 0.25
    dec_stages: int = 0
    qshift: int = 7
    k1: int = 48
    lead: int = 8
    step: int = 16
    fmt: waveform.FrameFormat = dataclasses.field(default_factory=waveform.FrameFormat)


# Matched filter coefficients

def bitrev8(value):
    return int("{:08b}".format(value)[::-1], 2)


def rrc_coefficients(beta, sps, taps=MF_TAPS):
    """Taps of DC gain 1 and the 256 coefficient words in address order."""
    span = (taps - 1) / sps
    h = waveform.rrc_taps(beta, sps, span)[:taps]
    h = h / np.sum(h)
    spectrum = np.fft.fft(np.concatenate([h, np.zeros(MF_N - len(h))]))
    words = []
    for address in range(MF_N):
        value = spectrum[bitrev8(address)]
        ci = common.saturate(int(round(MF_ONE * value.real)), 16)
        cq = common.saturate(int(round(MF_ONE * value.imag)), 16)
        words.append((ci, cq))
    return h, words


def coefficient_taps(words):
    """Impulse response that the programmed coefficients give."""
    spectrum = np.zeros(MF_N, dtype=complex)
    for address, (ci, cq) in enumerate(words):
        spectrum[bitrev8(address)] = (ci + 1j * cq) / MF_ONE
    return np.fft.ifft(spectrum)[:MF_TAPS]


def matched_filter(samples_i, samples_q, words):
    x = np.asarray(samples_i, float) + 1j * np.asarray(samples_q, float)
    y = np.convolve(x, coefficient_taps(words))[:len(x)]
    out_i = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
    out_q = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
    return out_i, out_q


# Front end and decimation

def front(adc_i, adc_q, cfg):
    unit = fe.FrontEnd(cfg.lanes, stages=cfg.dec_stages)
    count = len(adc_i) - len(adc_i) % cfg.lanes
    out_i, out_q, tags, events = unit.run_groups(adc_i[:count], adc_q[:count])
    return dec.chain(out_i.ravel(), out_q.ravel(), tags.ravel(), cfg.dec_stages), events


def front_delay(stages):
    """Delay of the front end and the halfband stages in samples at the filter's input rate.

    A halfband output m is centred on input 2m - 6, so each stage maps input time t to t/2 + 3.
    """
    delay = float(fe.config()["GUARD_PRE"])
    for _ in range(dec.effective_stages(stages)):
        delay = delay / 2 + (dec.HB_TAPS - 3) // 4
    return delay


# Symbols in flight from the front end's loop stage to the frame unit
# The matched filter's full-rate latency is the one mf_stream measures, and a block holds 128 new
# samples. The path term is the 4 clocks of a decision from the flywheel to the loop stage.
MF_FULL_CLOCKS = {1: 510, 4: 174}
MF_SLOT_CLOCKS = {1: 128, 4: 32}
MF_BLOCK = 128
REF_GUARD = 8
HOLD_PATH_CLOCKS = 4
STR_CLOCKS = 15
STR_SAMPLES = 1.5
HB_SAMPLES = 7
HB_CLOCKS = 5


def hold_lead(lanes, sps, stages, frame_len):
    """Symbols by which the front end's loop stage leads the frame unit's flywheel at sps ADC samples
    per symbol, reduced modulo the frame length, as an estimate for placing events in a frame.

    The clocks are the hold path, the front-end output register, the halfband stages and the output
    register of decimation, the matched filter, timing recovery and the frame unit's input register.
    The samples are the centre taps of the halfband stages, of the matched filter and of the Farrow
    interpolator, in ADC samples.
    """
    used = dec.effective_stages(stages)
    rate = lanes / float(1 << used)
    mf_clocks = MF_FULL_CLOCKS[lanes]
    if used:
        mf_clocks += MF_BLOCK / rate - MF_BLOCK / lanes + MF_SLOT_CLOCKS[lanes] / 2
    clocks = HOLD_PATH_CLOCKS + 1 + HB_CLOCKS * used + 1 + mf_clocks + STR_CLOCKS + 1
    samples = HB_SAMPLES * ((1 << used) - 1) + (MF_DELAY + STR_SAMPLES) * (1 << used)
    lead = clocks * lanes / sps + samples / sps
    return int(round(lead)) % frame_len


# Timing, behavioural

def strobe_times(symbols, period, offset, lead_symbols, delay=0):
    """Sample times of the on-time and midpoint items of every symbol after the lead."""
    k = np.arange(lead_symbols, lead_symbols + symbols)
    on_time = (k + offset) * period + MF_DELAY + delay
    return np.stack([on_time, on_time + period / 2.0], axis=1).ravel()


def inside_stream(times, length):
    """True for every strobe time whose four interpolator taps lie in a stream of ``length``."""
    base = np.floor(np.asarray(times, float)).astype(np.int64)
    return (base - 1 >= 0) & (base + 2 <= length - 1)


def interpolate(samples_i, samples_q, times):
    """Farrow interpolation at the given sample times, zero outside the stream."""
    out = np.zeros(len(times), dtype=complex)
    last = len(samples_i) - 1
    for index, t in enumerate(times):
        base = int(np.floor(t))
        mu = min(timing_model.MU_MAX, int(round((t - base) * (1 << 15))))
        if base - 1 < 0 or base + 2 > last:
            continue
        taps_i = [int(samples_i[base + d]) for d in (-1, 0, 1, 2)]
        taps_q = [int(samples_q[base + d]) for d in (-1, 0, 1, 2)]
        out[index] = (timing_model.farrow(*taps_i, mu) + 1j * timing_model.farrow(*taps_q, mu))
    return out


# Carrier, behavioural

def derotate(t2, fmt, frames, inside=None):
    """Remove one phase line per frame fitted to its unique word and pilots.

    Known blocks with an on-time item outside the stream are left out of the fit.
    """
    layout = fmt.layout()
    reference = np.zeros(fmt.frame_len, dtype=complex)
    reference[:fmt.uw_len] = fmt.uw_symbols()
    reference[layout == waveform.TYPE_PILOT] = 1.0
    known = np.flatnonzero(reference != 0)
    out = np.array(t2, dtype=complex)
    if inside is None:
        inside = np.ones(len(out), dtype=bool)
    for frame in range(frames):
        symbols = out[2 * frame * fmt.frame_len:2 * (frame + 1) * fmt.frame_len:2]
        present = inside[2 * frame * fmt.frame_len:2 * (frame + 1) * fmt.frame_len:2]
        if len(symbols) < fmt.frame_len:
            break
        blocks = [block for block in np.split(known, np.flatnonzero(np.diff(known) > 1) + 1)
                  if np.all(present[block])]
        if not blocks:
            continue
        centres, angles = [], []
        for block in blocks:
            centres.append(np.mean(block))
            angles.append(np.angle(np.sum(symbols[block] * np.conj(reference[block]))))
        angles = np.unwrap(angles)
        slope, intercept = np.polyfit(centres, angles, 1) if len(blocks) > 1 else (0.0, angles[0])
        position = np.arange(2 * fmt.frame_len) / 2.0
        phase = intercept + slope * position
        start = 2 * frame * fmt.frame_len
        out[start:start + 2 * fmt.frame_len] *= np.exp(-1j * phase)
    return out


# Sequencer quantization and windows

def quantize(t2, qshift):
    real = common.requantize(np.round(t2.real).astype(np.int64), qshift, 8)
    imag = common.requantize(np.round(t2.imag).astype(np.int64), qshift, 8)
    return real + 1j * imag


def windows(t2_int8, cfg, frames):
    """Window inputs [frames * windows per frame, K1], frame-aligned, zero before the stream."""
    per_frame = cfg.fmt.frame_len // cfg.step
    padded = np.concatenate([np.zeros(cfg.lead, complex), t2_int8,
                             np.zeros(2 * cfg.k1, complex)])
    out = np.zeros((frames * per_frame, cfg.k1), dtype=complex)
    for index in range(frames * per_frame):
        start = 2 * cfg.step * index
        out[index] = padded[start:start + cfg.k1]
    return out


def window_complete(inside, cfg, frames):
    """True for every window whose K1 inputs are all strobes inside the stream.

    The first window of the first frame reads LEAD items before the frame, which the model
    fills with zeros, so it is never complete.
    """
    per_frame = cfg.fmt.frame_len // cfg.step
    padded = np.concatenate([np.zeros(cfg.lead, bool), np.asarray(inside, bool),
                             np.zeros(2 * cfg.k1, bool)])
    out = np.zeros(frames * per_frame, dtype=bool)
    for index in range(frames * per_frame):
        start = 2 * cfg.step * index
        out[index] = bool(np.all(padded[start:start + cfg.k1]))
    return out


# Demapper, hard decisions

def hard_labels(symbols, page, modulation):
    """Label of the nearest constellation point of every INT8 symbol."""
    points = dmap.points(page, modulation)
    labels = dmap.labels(page, modulation)
    out = []
    for value in symbols:
        dist = dmap.distances(int(value.real), int(value.imag), points)
        out.append(labels[int(np.argmin(dist))])
    return np.array(out, dtype=np.int64)


# Whole chain

def receive_items(wave, cfg, frames):
    """Derotated 16-bit T/2 samples of the frames and whether each lies inside the stream."""
    (smp_i, smp_q, _), _ = front(wave["adc_i"], wave["adc_q"], cfg)
    words = rrc_coefficients(cfg.beta, cfg.sps / (1 << cfg.dec_stages))[1]
    filt_i, filt_q = matched_filter(smp_i, smp_q, words)
    period = wave["period"] / (1 << cfg.dec_stages)
    delay = front_delay(cfg.dec_stages)
    times = strobe_times(frames * cfg.fmt.frame_len, period, wave["timing_offset"],
                         wave["lead_symbols"], delay)
    t2 = interpolate(filt_i, filt_q, times)
    inside = inside_stream(times, len(filt_i))
    return derotate(t2, cfg.fmt, frames, inside), inside


def receive_t2(wave, cfg, frames):
    """Derotated 16-bit T/2 samples of the frames, two per symbol from frame 0 position 0."""
    return receive_items(wave, cfg, frames)[0]


def run(wave, cfg, net=None, page=None):
    """Equalized symbols and hard decisions of every frame in a generated waveform.

    ``complete`` marks the windows whose inputs all lie inside the received stream.
    """
    frames = len(wave["modes"])
    t2, inside = receive_items(wave, cfg, frames)
    t2_int8 = quantize(t2, cfg.qshift)
    result = {"t2": t2, "t2_int8": t2_int8, "windows": windows(t2_int8, cfg, frames),
              "inside": inside, "complete": window_complete(inside, cfg, frames)}
    if net is None:
        return result
    page = page or dmap.page_from_words(dmap.CFG_RESET)
    symbols = network.forward(net, result["windows"]).reshape(frames, cfg.fmt.frame_len)
    layout = cfg.fmt.layout()
    labels = []
    for frame in range(frames):
        modulation = cfg.fmt.mode_table[int(wave["modes"][frame])]
        data = symbols[frame][layout == waveform.TYPE_DATA]
        labels.append(hard_labels(data, page, modulation))
    result.update(symbols=symbols, labels=labels)
    return result


def llr_frames(result, wave, cfg, page=None):
    """LLR beats of every frame through the demapper model, one bank, one page.

    The noise variance starts from the demapper's reset estimate and follows
    the equalized pilots, so the values hold only for this seed of the
    carrier unit's estimate.
    """
    page = page or dmap.page_from_words(dmap.CFG_RESET)
    layout = cfg.fmt.layout()
    frames = len(wave["modes"])
    descriptors = []
    for frame in range(frames):
        mode = int(wave["modes"][frame])
        descriptors.append(dmap.Descriptor(frame=frame, mode=mode,
                                           modulation=dmap.modulation_of_mode(page, mode), page=0))
    unit = dmap.Demapper(cfg.lanes, [page, page], descriptors)
    out = []
    for frame in range(frames):
        symbols = result["symbols"][frame]
        beats = []
        for first in range(0, cfg.fmt.frame_len, cfg.lanes):
            items = []
            for n in range(first, min(first + cfg.lanes, cfg.fmt.frame_len)):
                items.append(dmap.Item(i=int(symbols[n].real), q=int(symbols[n].imag), erase=False,
                                       kind=int(layout[n]), desc=frame, bank=0, fstart=n == 0,
                                       flast=n == cfg.fmt.frame_len - 1,
                                       wlast=n % cfg.step == cfg.step - 1))
            beats += unit.beat(items)[0]
        out.append(beats)
    return out


def beat_labels(beats, lanes):
    """Hard-decision labels from the LLR signs of a frame's beats."""
    labels = []
    for beat in beats:
        for slot in range(lanes):
            if not (beat["user"] >> slot) & 1:
                continue
            word = beat["data"] >> (36 * slot)
            label = 0
            for k in range(dmap.SLOTS):
                if (word >> (6 * k + 5)) & 1:
                    label |= 1 << k
            labels.append(label)
    return np.array(labels, dtype=np.int64)


def training_targets(wave, cfg):
    """Targets of every window: the sent symbols at the equalizer output amplitude."""
    frames = len(wave["modes"])
    sent = wave["symbols"][:frames * cfg.fmt.frame_len]
    return EQ_AMP * sent.reshape(-1, cfg.step)


def bit_errors(received, sent, bits):
    """Label bits that differ between two label arrays."""
    diff = np.bitwise_xor(np.asarray(received, np.int64), np.asarray(sent, np.int64))
    diff &= (1 << bits) - 1
    return int(sum(bin(int(value)).count("1") for value in diff))


def on_time_gain(result, wave, skip_frames, frame_len):
    """Complex gain from the sent symbols to the on-time INT8 samples, after skip_frames frames."""
    on = result["t2_int8"][0::2]
    sent = wave["symbols"][:len(on)]
    keep = slice(skip_frames * frame_len, len(on) - frame_len)
    return complex(np.sum(on[keep] * np.conj(sent[keep])) / np.sum(np.abs(sent[keep]) ** 2))
