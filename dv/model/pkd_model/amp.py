"""Transponder channel with a Saleh travelling-wave tube amplifier"""

import dataclasses

import numpy as np
from scipy import signal

from . import dmap, waveform

# Saleh's fitted travelling-wave tube constants, input and output amplitude normalized
SALEH_AA = 2.1587
SALEH_BA = 1.1517
SALEH_AP = 4.0033
SALEH_BP = 9.1040
OVERSAMPLE = 8


@dataclasses.dataclass
class Transponder:
    """Pulse shaping, input filter, amplifier at an input back-off, output filter, noise."""
    beta: float = 0.2
    input_backoff_db: float = 1.0
    imux_order: int = 4
    imux_ripple_db: float = 0.5
    imux_band: float = 0.55
    omux_order: int = 4
    omux_ripple_db: float = 0.3
    omux_band: float = 0.7
    esn0_db: float = 30.0
    span: int = 16


def saleh(x):
    """AM/AM and AM/PM of the amplifier on a complex envelope."""
    r = np.abs(x)
    gain = SALEH_AA / (1.0 + SALEH_BA * r * r)
    phase = SALEH_AP * r * r / (1.0 + SALEH_BP * r * r)
    return x * gain * np.exp(1j * phase)


def saturation_input():
    """Input amplitude of the AM/AM peak."""
    return 1.0 / np.sqrt(SALEH_BA)


def _mux(order, ripple_db, band):
    """Chebyshev low-pass of the envelope, band edge in symbol rates at the oversampled rate."""
    return signal.cheby1(order, ripple_db, band / (OVERSAMPLE / 2.0))


def transmit(symbols, channel, rng):
    """Receiver-filtered envelope at OVERSAMPLE samples per symbol, symbol k at sample k * OVERSAMPLE."""
    taps = waveform.rrc_taps(channel.beta, OVERSAMPLE, channel.span)
    delay = (len(taps) - 1) // 2
    up = np.zeros(len(symbols) * OVERSAMPLE, dtype=complex)
    up[::OVERSAMPLE] = symbols
    x = np.convolve(up, taps)[delay:delay + len(up)] / np.sqrt(OVERSAMPLE)
    x = signal.lfilter(*_mux(channel.imux_order, channel.imux_ripple_db, channel.imux_band), x)
    level = saturation_input() * 10.0 ** (-channel.input_backoff_db / 20.0)
    x = saleh(x * level / np.sqrt(np.mean(np.abs(x) ** 2)))
    x = signal.lfilter(*_mux(channel.omux_order, channel.omux_ripple_db, channel.omux_band), x)
    x /= np.sqrt(np.mean(np.abs(x) ** 2))
    sigma = np.sqrt(OVERSAMPLE * 10.0 ** (-channel.esn0_db / 10.0) / 2.0)
    x = x + sigma * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))
    y = np.convolve(x, taps)[delay:delay + len(x)] / np.sqrt(OVERSAMPLE)
    return y


def align(symbols, received):
    """Delay in samples and complex gain that best map the received on-time samples to the symbols."""
    best = None
    count = len(symbols) - 64
    for delay in range(0, 4 * OVERSAMPLE):
        taken = received[delay:delay + count * OVERSAMPLE:OVERSAMPLE]
        gain = np.vdot(taken, symbols[:count]) / np.vdot(taken, taken)
        error = np.mean(np.abs(gain * taken - symbols[:count]) ** 2)
        if best is None or error < best[0]:
            best = (error, delay, gain)
    return best[1], best[2]


def points_32apsk():
    """The demapper's reset 32APSK points in INT8 units, indexed by label."""
    page = dmap.page_from_words(dmap.CFG_RESET)
    table = np.zeros(32, dtype=complex)
    for (x, y), label in zip(dmap.points(page, waveform.MOD_32APSK),
                             dmap.labels(page, waveform.MOD_32APSK)):
        table[label] = (x + 1j * y) / 2.0
    return table


def windows(count, channel, seed, k1=48, lead=8, step=16, input_rms=28.0):
    """INT8 T/2 windows [count, k1] and their INT8 target symbols [count, step] through the channel.

    Window w takes the T/2 samples from 8 before the on-time sample of symbol step * w, and its
    targets are the ideal points of symbols step * w to step * w + step - 1.
    """
    rng = np.random.default_rng(seed)
    table = points_32apsk()
    margin = 8
    total = (count + 2 * margin) * step
    labels = rng.integers(0, 32, total)
    ideal = table[labels]
    unit = ideal / np.sqrt(np.mean(np.abs(table) ** 2))
    received = transmit(unit, channel, rng)
    delay, gain = align(unit, received)
    half = received[delay::OVERSAMPLE // 2] * gain
    scale = input_rms / np.sqrt(np.mean(np.abs(half) ** 2))
    quantized = np.clip(np.round(half.real * scale), -128, 127) + 1j * np.clip(
        np.round(half.imag * scale), -128, 127)
    inputs = np.zeros((count, k1), dtype=complex)
    targets = np.zeros((count, step), dtype=complex)
    for w in range(count):
        first_symbol = (w + margin) * step
        start = 2 * first_symbol - lead
        inputs[w] = quantized[start:start + k1]
        targets[w] = ideal[first_symbol:first_symbol + step]
    return inputs, targets


def evm_db(outputs, targets):
    """Error vector magnitude against the ideal points, in dB of the mean point power."""
    error = np.mean(np.abs(np.asarray(outputs) - targets) ** 2)
    return 10.0 * np.log10(error / np.mean(np.abs(targets) ** 2))


# Framed waveform through the transponder and the receive chain

CHAIN_SPS = 4
CHAIN_BETA = 0.2
CHAIN_QSHIFT = 8
# AGC target that gives INT8 T/2 samples at rms 28 after the chip's RRC filter and CHAIN_QSHIFT
CHAIN_AGC_TARGET = 838
# ADC level at which the AGC's reset gain of 1.0 already gives CHAIN_AGC_TARGET
CHAIN_ADC_RMS = 463.0
CHAIN_PHASE = 0.4
CHAIN_FREQ = 1.0e-6
CHAIN_LEAD_SYMBOLS = 64


def envelope(symbols, channel):
    """Transponder output at OVERSAMPLE samples per symbol and unit power, before noise.

    Symbol k sits at sample k * OVERSAMPLE at the input of the shaping filter, so the
    multiplexer filters add their group delay on top.
    """
    taps = waveform.rrc_taps(channel.beta, OVERSAMPLE, channel.span)
    delay = (len(taps) - 1) // 2
    up = np.zeros(len(symbols) * OVERSAMPLE, dtype=complex)
    up[::OVERSAMPLE] = symbols
    x = np.convolve(up, taps)[delay:delay + len(up)] / np.sqrt(OVERSAMPLE)
    x = signal.lfilter(*_mux(channel.imux_order, channel.imux_ripple_db, channel.imux_band), x)
    level = saturation_input() * 10.0 ** (-channel.input_backoff_db / 20.0)
    x = saleh(x * level / np.sqrt(np.mean(np.abs(x) ** 2)))
    x = signal.lfilter(*_mux(channel.omux_order, channel.omux_ripple_db, channel.omux_band), x)
    return x / np.sqrt(np.mean(np.abs(x) ** 2))


def frames_32apsk(fmt, count, rng):
    """Frames of the waveform.build_frames layout whose header names the 32APSK mode."""
    mode = list(fmt.mode_table).index(waveform.MOD_32APSK)
    return waveform.build_frames(fmt, [mode] * count, rng)


def join_frames(*parts):
    """Frame dicts of waveform.build_frames joined in order."""
    out = {}
    for key in ("symbols", "types", "positions", "frames", "labels", "modes"):
        out[key] = np.concatenate([part[key] for part in parts])
    return out


def adc_wave(frames, channel, rng, sps=CHAIN_SPS, rms=CHAIN_ADC_RMS, phase=CHAIN_PHASE,
             freq=CHAIN_FREQ, lead_symbols=CHAIN_LEAD_SYMBOLS, offset=1):
    """ADC codes of frames sent through the transponder, in the dict layout of waveform.generate.

    The envelope is taken at sps samples per symbol from sample ``offset`` of the OVERSAMPLE
    grid, turned by the carrier phase and frequency (cycles per ADC sample), and the noise of
    the channel's Es/N0 is added at the ADC rate.
    """
    lead = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, lead_symbols))
    x = envelope(np.concatenate([lead, frames["symbols"]]), channel)[offset::OVERSAMPLE // sps]
    n = np.arange(len(x))
    x = x * np.exp(1j * (phase + 2.0 * np.pi * freq * n))
    sigma = np.sqrt(sps * 10.0 ** (-channel.esn0_db / 10.0) / 2.0)
    x = (x + sigma * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))) * rms
    out = dict(frames)
    out.update(adc_i=np.clip(np.round(x.real), waveform.ADC_MIN, waveform.ADC_MAX).astype(np.int64),
               adc_q=np.clip(np.round(x.imag), waveform.ADC_MIN, waveform.ADC_MAX).astype(np.int64),
               lead_symbols=lead_symbols, period=float(sps), timing_offset=0.0)
    return out


def cubic(y, t):
    """Cubic interpolation of y at the real sample times t, the Farrow polynomial in float."""
    base = np.clip(np.floor(t).astype(np.int64), 1, len(y) - 3)
    mu = t - base
    xm1, x0, x1, x2 = y[base - 1], y[base], y[base + 1], y[base + 2]
    d = x0 - x1
    e = x2 - xm1
    c3 = e + 3 * d
    c2 = xm1 - x0 - e - 4 * d
    return ((c3 * mu / 2 + c2 / 2) * mu + (x1 - xm1) / 2) * mu + x0


def gardner_phase(y, first, symbols, sps, count=8000):
    """Sample time of the on-time item of each symbol where the Gardner detector settles.

    The integer delay comes from the correlation peak with the sent symbols, then the mean
    detector output of the timing unit is searched for its zero crossing within a sample.
    """
    count = min(count, len(symbols) - 1)
    k = np.arange(count)
    best = None
    for delay in range(0, 32 * sps):
        taken = y[np.minimum(first * sps + delay + k * sps, len(y) - 1)]
        value = np.abs(np.vdot(symbols[:count], taken)) / np.sqrt(np.vdot(taken, taken).real + 1e-9)
        if best is None or value > best[0]:
            best = (value, delay)
    offsets = np.arange(-1.5, 1.5, 1.0 / 64)
    errors = []
    for tau in offsets:
        t = first * sps + best[1] + tau + k * sps
        on = cubic(y, t)
        mid = cubic(y, t + sps / 2.0)
        errors.append(np.mean(np.real(mid[:-1] * np.conj(on[1:] - on[:-1]))))
    errors = np.array(errors)
    crossings = [n for n in range(len(errors) - 1) if np.sign(errors[n]) != np.sign(errors[n + 1])]
    n = min(crossings, key=lambda c: abs(offsets[c]))
    tau = offsets[n] + (offsets[n + 1] - offsets[n]) * errors[n] / (errors[n] - errors[n + 1])
    return best[1] + tau


def pilot_derotate(t2, fmt, frames):
    """Turn each frame by the phase line fitted to its pilot blocks, as the pilot loop tracks."""
    layout = fmt.layout()
    pilots = np.flatnonzero(layout == waveform.TYPE_PILOT)
    blocks = np.split(pilots, np.flatnonzero(np.diff(pilots) > 1) + 1)
    centres = [np.mean(block) for block in blocks]
    out = np.array(t2, dtype=complex)
    position = np.arange(2 * fmt.frame_len) / 2.0
    for frame in range(frames):
        span = slice(2 * frame * fmt.frame_len, 2 * (frame + 1) * fmt.frame_len)
        on_time = out[span][0::2]
        angles = np.unwrap([np.angle(np.sum(on_time[block])) for block in blocks])
        if len(blocks) > 1:
            slope, intercept = np.polyfit(centres, angles, 1)
        else:
            slope, intercept = 0.0, angles[0]
        out[span] *= np.exp(-1j * (intercept + slope * position))
    return out


def receive_int8(wave, fmt, agc_target=CHAIN_AGC_TARGET, qshift=CHAIN_QSHIFT, beta=CHAIN_BETA):
    """INT8 T/2 samples of the frames, two per symbol from frame 0 position 0.

    The AGC is taken as settled (a gain to AGC_TARGET on the whole record, DC removed), the
    filter is the chip's programmed RRC of DC gain 1, the timing phase is the Gardner
    detector's settling point, and the carrier is removed by a phase line through each
    frame's pilot blocks. The T/2 samples are quantized by QSHIFT as the sequencer does.
    """
    from . import chain
    sps = int(round(wave["period"]))
    x = (wave["adc_i"] + 1j * wave["adc_q"]).astype(complex)
    x -= np.mean(x)
    x *= np.sqrt(agc_target * 65536.0 / np.mean(np.abs(x) ** 2))
    x_i = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    x_q = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    filt_i, filt_q = chain.matched_filter(x_i, x_q, chain.rrc_coefficients(beta, sps)[1])
    y = filt_i + 1j * filt_q
    frames = len(wave["modes"])
    sent = wave["symbols"][:frames * fmt.frame_len]
    first = wave["lead_symbols"]
    start = gardner_phase(y, first + fmt.frame_len, sent[fmt.frame_len:], sps)
    k = np.arange(len(sent)) - fmt.frame_len
    on_time = (first + fmt.frame_len) * sps + start + k * sps
    t2 = cubic(y, np.stack([on_time, on_time + sps / 2.0], axis=1).ravel())
    return chain.quantize(pilot_derotate(t2, fmt, frames), qshift)


def frame_windows(t2_int8, count, k1=48, lead=8, step=16):
    """Window inputs [count, k1] cut from a T/2 stream, window w from 2 * step * w - lead."""
    padded = np.concatenate([np.zeros(lead, complex), t2_int8, np.zeros(2 * k1, complex)])
    index = np.arange(count)[:, None] * 2 * step + np.arange(k1)[None, :]
    return padded[index]


def chain_windows(count, channel, seed, k1=48, lead=8, step=16, fmt=None):
    """INT8 windows [count, k1], INT8 targets [count, step] and data flags of framed 32APSK.

    The frames pass through the transponder at the ADC rate and receive_int8, so the windows
    carry the chain's timing phase, pilot-referenced carrier phase and input level. Targets
    are the sent symbols of every type at the demapper's reset points in INT8 units (pilot at
    PILOT_AMP 64), and the flags mark the data symbols. The first frame is left out.
    """
    fmt = fmt or waveform.FrameFormat()
    rng = np.random.default_rng(seed)
    per_frame = fmt.frame_len // step
    frames = 1 + -(-count // per_frame)
    wave = adc_wave(frames_32apsk(fmt, frames, rng), channel, rng)
    t2 = receive_int8(wave, fmt)
    inputs = frame_windows(t2, frames * per_frame, k1, lead, step)[per_frame:per_frame + count]
    sent = wave["symbols"][:frames * fmt.frame_len].reshape(-1, step)
    kinds = wave["types"][:frames * fmt.frame_len].reshape(-1, step)
    keep = slice(per_frame, per_frame + count)
    return inputs, 64.0 * sent[keep], kinds[keep] == waveform.TYPE_DATA
