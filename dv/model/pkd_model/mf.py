"""Matched filter model: fixed-point overlap-save with the 256-point transform"""

import numpy as np

N = 256
HOP = 128
TAPS_MAX = 129
K = np.array([16384, 16069, 15137, 13623, 11585, 9102, 6270, 3196, 0], dtype=np.int64)
POS = np.arange(N)
BIT = [(POS >> b) & 1 for b in range(8)]


def bitrev8(m):
    m = np.asarray(m)
    out = np.zeros_like(m)
    for b in range(8):
        out |= ((m >> b) & 1) << (7 - b)
    return out


def sat(v):
    return np.clip(v, -32768, 32767)


def rnd14(v):
    return sat((v + 8192) >> 14)


# W256 table, c = round(16384 cos), d = round(-16384 sin)
_ANGLE = 2.0 * np.pi * np.arange(N) / N
W256_C = np.floor(16384.0 * np.cos(_ANGLE) + 0.5).astype(np.int64)
W256_D = np.floor(-16384.0 * np.sin(_ANGLE) + 0.5).astype(np.int64)


def quarter(re, im, mask):
    """Multiply by -j where mask is set."""
    return np.where(mask, im, re), np.where(mask, sat(-re), im)


def w32(re, im, exponent):
    e = np.asarray(exponent) % 32
    q = e >> 3
    r = e % 8
    a = np.select([q == 1, q == 2, q == 3], [im, -re, -im], re)
    b = np.select([q == 1, q == 2, q == 3], [-re, -im, re], im)
    x = a * K[r] + b * K[8 - r]
    y = b * K[r] - a * K[8 - r]
    return rnd14(x), rnd14(y)


def w256(re, im, exponent):
    e = np.asarray(exponent) % N
    c = W256_C[e]
    d = W256_D[e]
    return rnd14(re * c - im * d), rnd14(re * d + im * c)


def butterfly(re, im, stage, scaled):
    distance = 1 << (8 - stage)
    low = (POS & distance) == 0
    u_re, u_im = re[low], im[low]
    v_re, v_im = re[~low], im[~low]
    out_re = re.copy()
    out_im = im.copy()
    if scaled:
        out_re[low], out_im[low] = sat((u_re + v_re + 1) >> 1), sat((u_im + v_im + 1) >> 1)
        out_re[~low], out_im[~low] = sat((u_re - v_re + 1) >> 1), sat((u_im - v_im + 1) >> 1)
    else:
        out_re[low], out_im[low] = sat(u_re + v_re), sat(u_im + v_im)
        out_re[~low], out_im[~low] = sat(u_re - v_re), sat(u_im - v_im)
    return out_re, out_im


def twiddle(re, im, step):
    n7, n6, n5, n4, n3, n2, n1, n0 = (BIT[b] for b in range(7, -1, -1))
    if step == 1:
        return quarter(re, im, (n7 & n6) == 1)
    if step == 2:
        return w32(re, im, 4 * n5 * (n7 + 2 * n6))
    if step == 3:
        return w256(re, im, (POS % 32) * (n7 + 2 * n6 + 4 * n5))
    if step == 4:
        return quarter(re, im, (n4 & n3) == 1)
    if step == 5:
        return w32(re, im, 4 * n2 * (n4 + 2 * n3))
    if step == 6:
        return w32(re, im, (2 * n1 + n0) * (n4 + 2 * n3 + 4 * n2))
    return quarter(re, im, (n1 & n0) == 1)


def forward(re, im):
    """Natural order in, bin bitrev8(m) / 256 at position m out."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    for stage in range(1, 9):
        re, im = butterfly(re, im, stage, True)
        if stage < 8:
            re, im = twiddle(re, im, stage)
    return re, im


def inverse(re, im):
    """Transposed pipeline with swapped parts, permuted order in, natural out."""
    re, im = np.asarray(im, dtype=np.int64), np.asarray(re, dtype=np.int64)
    for stage in range(8, 0, -1):
        re, im = butterfly(re, im, stage, False)
        if stage > 1:
            re, im = twiddle(re, im, stage - 1)
    return im, re


def product(re, im, coef_re, coef_im):
    return rnd14(re * coef_re - im * coef_im), rnd14(re * coef_im + im * coef_re)


def coefficients(taps):
    """Coefficient words in address order for taps h[0] to h[128]."""
    taps = np.asarray(taps, dtype=float)
    assert len(taps) <= TAPS_MAX
    spectrum = np.fft.fft(np.concatenate([taps, np.zeros(N - len(taps))]))
    bins = spectrum[bitrev8(POS)]
    coef_re = np.clip(np.floor(16384.0 * bins.real + 0.5), -32768, 32767).astype(np.int64)
    coef_im = np.clip(np.floor(16384.0 * bins.imag + 0.5), -32768, 32767).astype(np.int64)
    return coef_re, coef_im


def filter_block(block_re, block_im, coef_re, coef_im):
    """Kept outputs of one 256-sample block."""
    re, im = forward(block_re, block_im)
    re, im = product(re, im, coef_re, coef_im)
    re, im = inverse(re, im)
    return re[HOP:], im[HOP:]


def tag_window(tag_delay, tag_span):
    """Oldest and newest input offsets behind y[n] whose tags reach it."""
    span = min(tag_span, 64)
    offset = min(max(tag_delay - span, 0), 128)
    return offset + 2 * span, offset


def run(x_re, x_im, tags, pages, page_of_block, tag_delay=64, tag_span=64):
    """Whole stream from reset. pages is a list of (coef_re, coef_im), and
    page_of_block(b) names the page that block b uses."""
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    count = len(x_re) - len(x_re) % HOP
    pad_re = np.concatenate([np.zeros(HOP, dtype=np.int64), x_re[:count]])
    pad_im = np.concatenate([np.zeros(HOP, dtype=np.int64), x_im[:count]])
    y_re = np.zeros(count, dtype=np.int64)
    y_im = np.zeros(count, dtype=np.int64)
    for b in range(count // HOP):
        coef_re, coef_im = pages[page_of_block(b)]
        re, im = filter_block(pad_re[HOP * b:HOP * b + N], pad_im[HOP * b:HOP * b + N],
                              coef_re, coef_im)
        y_re[HOP * b:HOP * (b + 1)] = re
        y_im[HOP * b:HOP * (b + 1)] = im
    oldest, newest = tag_window(tag_delay, tag_span)
    tags = np.asarray(tags, dtype=bool)
    y_tag = np.zeros(count, dtype=bool)
    for n in range(count):
        low = max(0, n - oldest)
        high = n - newest
        if high >= 0:
            y_tag[n] = tags[low:high + 1].any()
    return y_re, y_im, y_tag
