#!/usr/bin/env python3
"""Answers of the backup measurement against the derotated stimulus."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import CASES, FRAME_LEN, HDR_REP, HEADER_END, PILOT_LEN, PILOT_SPACING, UW_LEN  # noqa: E402

CORR_SHIFT = 7
ANGLE_TOL = 4
# The sums' angles against those of an exact derotation, in 2^-16 turn (frame sync design, Backup
# measurement: about 1 LSB rms for the word and 2 for the header from the 12-bit rotator input)
SUM_ANGLE_TOL = 6
SHD_ATAN = [32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20]
SHD_KINV = 9949
FREQ_EN = 1
MODE = 5


def load_items(out, lanes):
    """On-time items of the stimulus in order, with their symbol numbers."""
    items = []
    with open(os.path.join(out, "stim.txt")) as handle:
        for line in handle:
            fields = [int(v, 16) for v in line.split()]
            op, count = fields[0], fields[1]
            if op & 1:
                continue
            for lane in range(count):
                vi, vq, flag = fields[2 + 3 * lane:5 + 3 * lane]
                items.append((vi - 65536 if vi >= 32768 else vi, vq - 65536 if vq >= 32768 else vq,
                              flag))
    return items


def load_log(out):
    log = []
    with open(os.path.join(out, "shadow.txt")) as handle:
        for line in handle:
            parts = line.split()
            log.append((int(parts[0]), parts[1], [int(v) for v in parts[2:]]))
    return log


def field(value, low, width=16):
    """Signed bits low + width - 1 to low of a two's complement value."""
    part = (value >> low) & ((1 << width) - 1)
    return part - (1 << width) if part >> (width - 1) else part


def corr_angle(fmt, si, sq):
    """Angle of the correlator sum of one window, in 2^-16 turn, from the 8-bit symbols."""
    half = 1 << (CORR_SHIFT - 1)
    ai = np.clip((np.asarray(si) + half) >> CORR_SHIFT, -127, 127)
    aq = np.clip((np.asarray(sq) + half) >> CORR_SHIFT, -127, 127)
    dr = (ai[1:] * ai[:-1] + aq[1:] * aq[:-1]) >> 4
    di = (aq[1:] * ai[:-1] - ai[1:] * aq[:-1]) >> 4
    uw = fmt.uw_symbols().astype(int)
    sign = uw[1:] * uw[:-1]
    return np.angle(np.sum(sign * dr) + 1j * np.sum(sign * di)) / (2 * np.pi) * 65536


def rotate_shd(phase, i, q):
    """Derotate (i, q) by phase (2^-16 turn) as the backup measurement's rotator does: inputs
    rounded to 12 bits, 3 guard bits, 12 iterations with the arctangents in 2^-18 turn and the
    inverse gain 9949 / 2^14, the result rounded on the 16-bit scale."""
    parts = [min((v >> 4) + ((v >> 3) & 1), 2047) for v in (i, q)]
    angle = (-phase) & 0xFFFF
    quad = ((angle >> 14) + ((angle >> 13) & 1)) & 3
    rest = angle & 0x3FFF
    if rest >= 0x2000:
        rest -= 0x4000
    i, q = parts
    x, y = [(i, q), (-q, i), (-i, -q), (q, -i)][quad]
    x <<= 3
    y <<= 3
    z = rest << 2
    for k in range(12):
        if z >= 0:
            x, y, z = x - (y >> k), y + (x >> k), z - SHD_ATAN[k]
        else:
            x, y, z = x + (y >> k), y - (x >> k), z + SHD_ATAN[k]
    return tuple(max(-32768, min(32767, (v * SHD_KINV + 4096) >> 13)) for v in (x, y))


def rotate_exact(phase, i, q):
    y = (i + 1j * q) * np.exp(-2j * np.pi * phase / 65536.0)
    return y.real, y.imag


def sum_angles(sums):
    return [np.angle(sums[2 * k] + 1j * sums[2 * k + 1]) / (2 * np.pi) * 65536 for k in range(5)]


def expected_sums(fmt, span, freq, rotate=rotate_shd):
    """Sums of the span's on-time items derotated at freq, as the measurement forms them."""
    half = 16 if UW_LEN < 64 else (32 if UW_LEN < 128 else 64)
    uw = [0, 0]
    plus = [0, 0]
    h1 = [0, 0]
    h2 = [0, 0]
    hb = [[0, 0] for _ in range(4)]
    for p, (vi, vq, flag) in span:
        yi, yq = rotate((freq * p) & 0xFFFF, vi, vq)
        if flag & 1:
            continue
        if p < UW_LEN:
            sign = 1 - 2 * ((fmt.uw_pattern >> p) & 1)
            uw = [uw[0] + sign * yi, uw[1] + sign * yq]
            if sign > 0:
                plus = [plus[0] + yi, plus[1] + yq]
            if p < half:
                h1 = [h1[0] + sign * yi, h1[1] + sign * yq]
            elif p < 2 * half:
                h2 = [h2[0] + sign * yi, h2[1] + sign * yq]
        else:
            bit = (p - UW_LEN) // HDR_REP
            hb[bit] = [hb[bit][0] + yi, hb[bit][1] + yq]

    # Vote each header bit against the word, as the carrier loop votes
    ref = (field(int(uw[0]), 8), field(int(uw[1]), 8))
    hdr = [0, 0]
    mode = 0
    for bit in range(4):
        vote = field(int(hb[bit][0]), 4) * ref[0] + field(int(hb[bit][1]), 4) * ref[1]
        sign = -1 if vote < 0 else 1
        mode |= (vote < 0) << bit
        hdr = [hdr[0] + sign * hb[bit][0], hdr[1] + sign * hb[bit][1]]
    middle = (UW_LEN - 1) // 2
    phase = (freq * middle + (0 if UW_LEN % 2 else freq >> 1)) & 0xFFFF
    return uw + h1 + h2 + hdr + plus, phase, mode


def main():
    args = fsclib.parse_args()
    case = CASES[args.case]
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    truth = fsclib.load_truth(args.out)
    items = load_items(args.out, args.lanes)
    log = load_log(args.out)
    if len(items) != len(truth["pos"]):
        fsclib.fail("%d stimulus items for %d truth items" % (len(items), len(truth["pos"])))

    # Number the on-time symbols as the flywheel counts them
    on = np.nonzero(truth["mid"] == 0)[0]
    steps = np.array([2 if truth["slip"][k] == fsclib.SLIP_SKIP else
                      (0 if truth["slip"][k] == fsclib.SLIP_INSERT else 1) for k in on])
    numbers = np.cumsum(steps) - 1
    number_of = dict(zip(on.tolist(), (numbers & 0xFFFF).tolist()))

    def last_symbol(frame, pos):
        hit = np.nonzero((truth["frame"] == frame) & (truth["pos"] == pos) & (truth["mid"] == 0))[0]
        return number_of[int(hit[0])]

    rebases = [(c, v) for c, name, v in log if name == "rebase"]
    switches = [(c, v[1]) for c, v in rebases if v[0] == 1]
    loads = [(c, v) for c, name, v in log if name == "load"]
    answers = [(c, v) for c, name, v in log if name == "answer"]
    arms = [(c, v) for c, name, v in log if name == "arm"]
    drops = [(c, v) for c, name, v in log if name == "drop"]
    print("%s: %d switches, %d coarse loads, %d answers, %d targets armed" % (
        args.case, len(switches), len(loads), len(answers), len(arms)), flush=True)

    # One answer per coarse load of a switch, after it and before the next coarse load
    load_cycles = [c for c, _ in loads] + [1 << 62]
    switch_loads = [(k, c, v) for k, (c, v) in enumerate(loads) if v[0] == 1]
    if len(switch_loads) != len(answers):
        fsclib.fail("%d coarse loads of switches, %d answers" % (len(switch_loads), len(answers)))
    for (k, cycle, _), (answer_cycle, _) in zip(switch_loads, answers):
        if not cycle <= answer_cycle < load_cycles[k + 1]:
            fsclib.fail("answer at clock %d for the coarse load at clock %d, next load at %d" % (
                answer_cycle, cycle, load_cycles[k + 1]))

    if len(switches) < len(case["switches"]):
        fsclib.fail("%d switches, expected at least %d" % (len(switches), len(case["switches"])))
    if not case["switches"]:
        if switches:
            fsclib.fail("switch to a backup at clock %d" % switches[0][0])
        # The copy is armed as the only backup and dropped when its queue empties
        copy = last_symbol(case["runs"][0][0], case["runs"][0][1] + UW_LEN - 1)
        armed = [c for c, v in arms if v[0] == copy]
        dropped = [c for c, v in drops if v[0] == copy and v[1] == 1]
        if not armed or not dropped or dropped[0] < armed[0]:
            fsclib.fail("copy ending at symbol %d armed at %s and dropped before its word at %s" % (
                copy, armed, dropped))
        print("%s: copy ending at symbol %d armed at clock %d, dropped at clock %d" % (
            args.case, copy, armed[0], dropped[0]), flush=True)
        if answers:
            fsclib.fail("answer without a switch at clock %d" % answers[0][0])

    for index, (frame, pos, usable) in enumerate(case["switches"]):
        cycle, taken = switches[index]
        backup = last_symbol(frame, pos)
        if taken != backup:
            fsclib.fail("switch %d took symbol %d, expected %d (frame %d position %d)" % (
                index, taken, backup, frame, pos))
        load = [(c, v) for c, v in loads if c > cycle][0]
        answer_cycle, answer = [(c, v) for c, v in answers if c >= load[0]][0]
        print("%s: switch %d at clock %d to symbol %d, coarse load at clock %d angle %d, answer at "
              "clock %d ok %d" % (args.case, index, cycle, taken, load[0], load[1][1], answer_cycle,
                                  answer[0]), flush=True)
        if answer[0] != int(usable):
            fsclib.fail("switch %d answered ok %d, expected %d" % (index, answer[0], int(usable)))
        if not usable:
            continue

        # The coarse angle of the backup, against the correlator sum of its window
        armed = [(c, v) for c, v in arms if v[0] == backup]
        if not armed:
            fsclib.fail("backup ending at symbol %d never armed" % backup)
        angle = armed[-1][1][1]
        window = [k for k in on if backup - UW_LEN < number_of[int(k)] <= backup]
        model = corr_angle(fmt, [items[k][0] for k in window], [items[k][1] for k in window])
        if abs(angle - model) > ANGLE_TOL:
            fsclib.fail("coarse angle %d of the backup, correlator sum gives %.2f" % (angle, model))
        if angle != load[1][1]:
            fsclib.fail("measured at angle %d, the switch loaded %d" % (angle, load[1][1]))
        freq = angle if FREQ_EN else 0

        # The word and header that end a frame after the backup
        start = (backup + FRAME_LEN - (UW_LEN - 1)) & 0xFFFF
        span = [((number_of[int(k)] - start) & 0xFFFF, items[k]) for k in on]
        span = [(p, item) for p, item in span if p < HEADER_END]
        if len(span) != HEADER_END:
            fsclib.fail("%d symbols in the measured span" % len(span))
        want, phase, mode = expected_sums(fmt, span, freq)
        names = ["uw_i", "uw_q", "h1_i", "h1_q", "h2_i", "h2_q", "hdr_i", "hdr_q", "plus_i", "plus_q"]
        for name, got, value in zip(names, answer[1:9] + answer[10:12], want):
            if got != value:
                fsclib.fail("%s is %d, expected %d" % (name, got, value))
        if answer[9] != phase:
            fsclib.fail("phase at the word's centre is %d, expected %d" % (answer[9], phase))
        if mode != MODE:
            fsclib.fail("header bits vote mode %d, sent %d" % (mode, MODE))

        # The sums are as accurate as those of the main rotator
        exact = sum_angles(expected_sums(fmt, span, freq, rotate_exact)[0])
        errors = [(a - b + 32768) % 65536 - 32768 for a, b in zip(sum_angles(want), exact)]
        main = [(a - b + 32768) % 65536 - 32768 for a, b in
                zip(sum_angles(expected_sums(fmt, span, freq, fsclib.rotate)[0]), exact)]
        print("%s: switch %d angle errors of the word, half-word, header and +1-symbol sums %s, "
              "the main rotator's %s (2^-16 turn)"
              % (args.case, index, " ".join("%+.2f" % e for e in errors),
                 " ".join("%+.2f" % e for e in main)), flush=True)
        if max(abs(e) for e in errors) > SUM_ANGLE_TOL:
            fsclib.fail("sum angles off the exact derotation by %s" % errors)
        print("%s: switch %d sums and centre phase %d exact, %d erased symbols left out, angle %d "
              "against %.2f" % (args.case, index, phase, sum(item[2] & 1 for _, item in span),
                                angle, model), flush=True)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
