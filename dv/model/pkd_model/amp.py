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
