"""Decimation chain model"""

import numpy as np

from .common import ROUND_HALF_UP, saturate, shift_right

HB_TAPS = 15
HB_SHIFT = 12
HB_COEFFS = (-10, 0, 69, 0, -277, 0, 1242, 2048, 1242, 0, -277, 0, 69, 0, -10)
STAGE_N = 4
STAGE_LATENCY = 5
OUTPUT_LATENCY = 1
SMP_W = 16


def halfband(samples_i, samples_q, tags):
    """One halfband stage on a whole item stream from reset.

    Inputs before the first item are zero and tagged. Output m is formed when input 2m + 1 arrives, so an
    odd trailing input gives no output yet.
    """
    data_i = np.asarray(samples_i, dtype=np.int64)
    data_q = np.asarray(samples_q, dtype=np.int64)
    flags = np.asarray(tags, dtype=bool)
    pad = HB_TAPS - 1
    hist_i = np.concatenate([np.zeros(pad, np.int64), data_i])
    hist_q = np.concatenate([np.zeros(pad, np.int64), data_q])
    hist_t = np.concatenate([np.ones(pad, bool), flags])
    count = len(data_i) // 2
    acc_i = np.zeros(count, np.int64)
    acc_q = np.zeros(count, np.int64)
    tag = np.zeros(count, bool)
    for k, coeff in enumerate(HB_COEFFS):
        # input index 2m + 1 - k sits at history index 2m + 1 - k + pad
        index = 2 * np.arange(count) + 1 - k + pad
        acc_i += coeff * hist_i[index]
        acc_q += coeff * hist_q[index]
        tag |= hist_t[index]
    out_i = saturate(shift_right(acc_i, HB_SHIFT, ROUND_HALF_UP), SMP_W)
    out_q = saturate(shift_right(acc_q, HB_SHIFT, ROUND_HALF_UP), SMP_W)
    return out_i, out_q, tag


def effective_stages(stages):
    return min(int(stages), STAGE_N)


def chain(samples_i, samples_q, tags, stages):
    """Item stream after DEC_STAGES halfband stages."""
    data_i = np.asarray(samples_i, dtype=np.int64)
    data_q = np.asarray(samples_q, dtype=np.int64)
    flags = np.asarray(tags, dtype=bool)
    for _ in range(effective_stages(stages)):
        data_i, data_q, flags = halfband(data_i, data_q, flags)
    return data_i, data_q, flags


def last_input(index, stages):
    """Index of the last chain input that output item index depends on."""
    for _ in range(effective_stages(stages)):
        index = 2 * index + 1
    return index


def latency(stages):
    """Clocks from the last input on fe_smp to the output on dec_smp."""
    return STAGE_LATENCY * effective_stages(stages) + OUTPUT_LATENCY


def response(stages, points=4096):
    """Magnitude response of the chain in dB at the chain input rate, for documentation checks."""
    taps = np.array([1.0])
    for stage in range(effective_stages(stages)):
        # a later stage runs at 2^stage times lower rate, so its taps spread out
        up = np.zeros((HB_TAPS - 1) * (1 << stage) + 1)
        up[:: 1 << stage] = np.array(HB_COEFFS, float) / (1 << HB_SHIFT)
        taps = np.convolve(taps, up)
    spectrum = np.fft.rfft(taps, 2 * points)
    return 20 * np.log10(np.maximum(np.abs(spectrum), 1e-12))
