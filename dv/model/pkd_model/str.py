"""Timing recovery model: Farrow interpolator, open-loop NCO, behavioural loop and monitor"""

import dataclasses

PHASE_F = 30
ONE = 1 << PHASE_F
STEP_MIN = 0x0C00_0000
STEP_MAX = 0x6FFF_FFFF
MU_MAX = (1 << 15) - 1
LATENCY = 15

SLIP_NONE = 0
SLIP_SKIP = 1
SLIP_INSERT = 2

# Reset gain offsets on KP_SHIFT and KI_SHIFT before and after lock
ACQ_KP = -1
ACQ_KI = 1
TRACK_KP = 0
TRACK_KI = 2

# Reset phase monitor settings, and the timing erasure threshold in 1/256 strobe
MON_SHIFT = 8
SLIP_THR = 80
ERASE_THR = 48


def saturate16(value):
    return max(-32768, min(32767, value))


def farrow(xm1, x0, x1, x2, mu):
    """Cubic interpolation between x0 and x1 at mu / 2^15, Horner order."""
    d = x0 - x1
    e = x2 - xm1
    h = xm1 - x0
    c1 = x1 - xm1
    c3 = e + 3 * d
    c2 = h - e - 4 * d
    a2 = ((c3 * mu + (1 << 14)) >> 15) + c2
    a1 = ((a2 * mu + (1 << 14)) >> 15) + c1
    return saturate16(((a1 * mu + (1 << 15)) >> 16) + x0)


def fractional_interval(phase, recip):
    """mu of a lane from the fraction of its phase and RECIP."""
    fraction = (phase % ONE) >> (PHASE_F - 16)
    return min(MU_MAX, (fraction * recip) >> 14)


def recip_for(samples_per_symbol):
    return int(round(2 ** 13 * samples_per_symbol / 2))


def step_for(samples_per_symbol):
    return int(round(2 ** 31 / samples_per_symbol))


@dataclasses.dataclass
class Item:
    i: int
    q: int
    tag: bool
    mid: bool
    slip: int
    clock: int
    known: bool
    erased: bool = False

    @property
    def out_tag(self):
        """Erasure tag on the T/2 stream: the input tag or the timing erasure."""
        return self.tag or self.erased


class OpenLoop:
    """Strobe placement, parity, drops and interpolation with the loop open.

    clock() takes the samples of one input clock, each (i, q, tag), and
    returns the items whose newest sample is in that clock. known is False
    for items whose taps reach the history from before reset, whose values
    are not defined.
    """

    def __init__(self, step, recip, mu_force=None, phase=0):
        self.step = max(STEP_MIN, min(STEP_MAX, step))
        self.recip = recip
        self.mu_force = mu_force
        self.eta = phase
        self.history = [(0, 0, True, False)] * 3
        self.on_time = True
        self.drop = False
        self.skips = 0
        self.clock_index = 0

    def clock(self, samples):
        out = []
        phases = [self.eta - j * self.step for j in range(len(samples) + 1)]
        for j, (i, q, tag) in enumerate(samples):
            taps = self.history[-3:] + [(i, q, tag, True)]
            self.history = taps[1:]
            count = (phases[j] // ONE) - (phases[j + 1] // ONE)
            if count == 0:
                continue
            mu = self.mu_force if self.mu_force is not None else fractional_interval(
                phases[j], self.recip)
            emit = False
            if count == 1:
                if self.on_time:
                    emit = True
                elif self.drop:
                    self.drop = False
                else:
                    emit = True
                mid = not self.on_time
                self.on_time = not self.on_time
            else:
                if self.on_time:
                    self.skips += 1
                else:
                    emit = not self.drop
                    self.drop = True
                    self.skips += 1
                mid = True
            if not emit:
                continue
            slip = SLIP_NONE
            if not mid and self.skips:
                slip = SLIP_SKIP
                self.skips -= 1
            out.append(Item(
                farrow(taps[0][0], taps[1][0], taps[2][0], taps[3][0], mu),
                farrow(taps[0][1], taps[1][1], taps[2][1], taps[3][1], mu),
                any(t[2] for t in taps), mid, slip, self.clock_index,
                all(t[3] for t in taps)))
        if samples:
            self.eta = phases[-1] % ONE
        self.clock_index += 1
        return out


class PhaseMonitor:
    """Phase monitor of the timing-recovery design section, one call per clock while locked.

    update() takes the clock's sample count, the loop frequency W - STEP, the phase kick and the
    injected ramp phase of the clock, all in 2^-30 strobe, and returns (skip, insert, erase) for
    the items of that clock. It leaves out the unit's pipeline delays.
    """

    STROBE = 1 << 30

    def __init__(self, mon_shift=MON_SHIFT, slip_thr=SLIP_THR, erase_thr=ERASE_THR):
        self.mon_shift = mon_shift
        self.slip_thr = max(64, slip_thr)
        self.erase_thr = erase_thr
        self.restart(0)

    def restart(self, frequency):
        """Lock rise: zero phase, reference frequency at the loop frequency."""
        self.theta = 0
        self.freq = frequency << 16
        self.back_up = self.back_down = False

    def update(self, count, frequency, kick, ramp=0):
        self.theta += (count * (frequency - (self.freq >> 16)) + kick + ramp
                       - (self.theta >> self.mon_shift))
        self.freq += (self.theta << 16) >> (2 * self.mon_shift + 2)
        back = self.slip_thr << 24
        up = self.theta >= (back if self.back_up else self.STROBE)
        down = self.theta <= -(back if self.back_down else self.STROBE)
        limit = self.erase_thr << 22
        erase = self.erase_thr != 0 and abs(self.theta) >= limit
        settled = abs(self.theta) < self.STROBE // 2
        self.back_up, self.back_down = (down or (self.back_up and not up and not settled),
                                        up or (self.back_down and not down and not settled))
        if up:
            self.theta -= 2 * self.STROBE
        elif down:
            self.theta += 2 * self.STROBE
        return down, up, erase


class ClosedLoop(OpenLoop):
    """Behavioural timing loop: Gardner detector and PI filter on the NCO.

    It follows the loop equations of the timing-recovery design section but
    applies each clock's correction to the next clock instead of after the
    unit's fixed latency, so it matches the hardware only in its statistics.
    The caller sets lock from a lock detector, which selects the tracking
    gain offsets instead of the acquisition ones and runs the phase monitor,
    whose timing erasure marks the items of its clock. Only the input tags
    keep an item from the detector.
    """

    def __init__(self, step, recip, kp_shift=10, ki_shift=20, acq_kp=ACQ_KP, acq_ki=ACQ_KI,
                 track_kp=TRACK_KP, track_ki=TRACK_KI, erase_thr=ERASE_THR):
        super().__init__(step, recip)
        self.monitor = PhaseMonitor(erase_thr=erase_thr)
        self.monitor_on = False
        self.nominal = step
        self.kp_shift = kp_shift
        self.ki_shift = ki_shift
        self.acq = (acq_kp, acq_ki)
        self.track = (track_kp, track_ki)
        self.lock = False
        self.integrator = 0
        self.kick = 0
        self.items = []

    def shifts(self):
        """Proportional and integral shifts in use, after the gain offsets."""
        kp_add, ki_add = self.track if self.lock else self.acq
        return max(0, self.kp_shift + kp_add), max(0, self.ki_shift + ki_add)

    def clock(self, samples):
        kick = self.kick
        self.eta -= self.kick
        self.kick = 0
        out = super().clock(samples)
        if self.lock and not self.monitor_on:
            self.monitor.restart(self.step - self.nominal)
        self.monitor_on = self.lock
        if self.lock:
            _, _, erase = self.monitor.update(len(samples), self.step - self.nominal, kick)
            for item in out:
                item.erased = erase
        total = 0
        for item in out:
            self.items.append(item)
            if item.mid or len(self.items) < 3:
                continue
            previous, middle = self.items[-3], self.items[-2]
            if previous.mid or not middle.mid or item.slip == SLIP_SKIP:
                continue
            if previous.tag or middle.tag or item.tag:
                continue
            total += middle.i * (item.i - previous.i) + middle.q * (item.q - previous.q)
        self.items = self.items[-3:]
        if total:
            kp_shift, ki_shift = self.shifts()
            limit = 1 << 25
            self.kick = max(-limit, min(limit - 1, (total << 8) >> kp_shift))
            bound = 1 << 35
            self.integrator = max(-bound, min(bound - 1,
                                               self.integrator + ((total << 16) >> ki_shift)))
            self.step = max(STEP_MIN, min(STEP_MAX, self.nominal + (self.integrator >> 8)))
        return out


class LockDetector:
    """Lock detector on the Gardner error magnitude at the on-time and midpoint phases.

    clock() takes the items of one clock in stream order and returns the lock level after the
    clock. A span closes at the end of the clock in which its on-time term count reaches
    2^LOCK_SPAN, and the level changes with it here, ahead of the unit's decision latency. swap
    is set after a decision that swaps the strobe labels, which the caller applies to the stream.
    """

    WARM_TERMS = 1 << 11

    def __init__(self, lock_span=8, lock_avg=4, lock_on=23, lock_off=8):
        self.span = 1 << max(lock_span, 4)
        self.warm = max(1, self.WARM_TERMS // self.span)
        self.avg = lock_avg
        self.lock_on = lock_on
        self.lock_off = lock_off
        self.lock = False
        self.spans = 0
        self.decisions = 0
        self.average_on = 0
        self.average_mid = 0
        self.restart()

    def restart(self):
        """Reset and RESTART: clear the history, the sums, the averages and lock."""
        self.lock = False
        self.history = []
        self.sum_on = self.sum_mid = self.count = 0
        self.average_on = self.average_mid = 0
        self.spans = 0
        self.decisions = 0
        self.swap = False

    @staticmethod
    def term(newest, middle, oldest):
        d_i = (newest.i - oldest.i) >> 1
        d_q = (newest.q - oldest.q) >> 1
        e = middle.i * d_i + middle.q * d_q
        return min(65535, (e if e >= 0 else -e - 1) >> 15)

    def clock(self, items):
        self.swap = False
        for item in items:
            self.history = (self.history + [item])[-3:]
            if len(self.history) < 3:
                continue
            oldest, middle, newest = self.history
            if not (oldest.mid == newest.mid != middle.mid):
                continue
            if any(x.tag for x in self.history):
                continue
            on_time = middle if newest.mid else newest
            if on_time.slip == SLIP_SKIP:
                continue
            value = self.term(newest, middle, oldest)
            if newest.mid:
                self.sum_mid += value
            else:
                self.sum_on += value
                self.count += 1
        if self.count >= self.span:
            self.average_on += (self.sum_on >> self.avg) - (self.average_on >> self.avg)
            self.average_mid += (self.sum_mid >> self.avg) - (self.average_mid >> self.avg)
            self.sum_on = self.sum_mid = self.count = 0
            self.spans += 1
            if self.spans >= self.warm:
                contrast = 256 * (self.average_mid - self.average_on)
                threshold = self.lock_off if self.lock else self.lock_on
                self.lock = contrast >= threshold * self.average_mid
                self.decisions = (self.decisions + 1) & 0xFF
                if contrast + self.lock_on * self.average_mid <= 0:
                    self.swap = True
                    self.average_on, self.average_mid = self.average_mid, self.average_on
        return self.lock
