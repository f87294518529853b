"""Bank choice and fallback model"""

import dataclasses

import numpy as np

NEURAL = 0
FALLBACK = 1

HELD = "held"
OUT = "out"
IN = "in"

NO_BANK = None

COUNTERS = ("FB_WINDOW", "FB_ENTRY", "MIXED_FB", "FB_REDIRECT", "NO_BANK", "SWAP_REFUSED")


@dataclasses.dataclass
class FallbackConfig:
    """SEQ fallback fields, active copy."""
    pwr_lo: int = 0x0100
    pwr_hi: int = 0x4000
    hyst_enter: int = 4
    hyst_exit: int = 4
    fill_mark: int = 768
    dist_lo: tuple = (0, 0)
    dist_hi: tuple = (0xFFFF, 0xFFFF)
    dist_lag: int = 48


@dataclasses.dataclass
class Report:
    """Decision-distance report of one finished window."""
    total: int
    count: int
    bank: int


@dataclasses.dataclass
class Choice:
    """Bank choice of one window at assignment and after its batch is issued."""
    index: int
    klass: str
    desired: int
    assigned: object
    bank: object = None
    primary: int = 0
    redirect: bool = False
    forced: bool = False
    state_after: int = NEURAL
    power: int = 0
    distance: object = None


def window_power(inputs):
    """Sum of I squared plus Q squared over the INT8 inputs of a window."""
    values = np.asarray(inputs)
    real = np.round(values.real).astype(np.int64)
    imag = np.round(values.imag).astype(np.int64)
    return int(np.sum(real * real + imag * imag))


def power_in_range(power, k1, cfg):
    return cfg.pwr_lo * k1 <= power <= cfg.pwr_hi * k1


def distance_in_range(report, cfg):
    """True or False against the report's own bank range, None for no distance."""
    if report is None or report.count == 0:
        return None
    bank = report.bank
    return cfg.dist_lo[bank] * report.count <= report.total <= cfg.dist_hi[bank] * report.count


def classify(power, k1, held, report, cfg):
    if held:
        return HELD
    if not power_in_range(power, k1, cfg):
        return OUT
    if distance_in_range(report, cfg) is False:
        return OUT
    return IN


class BankChooser:
    """Hysteresis state, primary bank and counters of the sequencer's bank choice.

    Windows are offered in assignment order with assign(), and each batch is closed
    with issue(). Reports are indexed by the window count since the last flush or
    commit, the same count assign() uses.
    """

    def __init__(self, cfg, k1, primary=0, fb_en=True):
        self.cfg = cfg
        self.k1 = k1
        self.primary = primary
        self.primary_written = primary
        self.fb_en = fb_en
        self.counts = {name: 0 for name in COUNTERS}
        self.commit(cfg)

    # Commit and flush

    def commit(self, cfg=None, k1=None):
        if cfg is not None:
            self.cfg = cfg
        if k1 is not None:
            self.k1 = k1
        self.state = NEURAL
        self.run = 0
        self.flush()

    def flush(self):
        self.window = 0
        self.reports = {}

    # Control writes

    def write_primary(self, bank, usable):
        """PRIMARY write, refused when the named bank is not usable. True when accepted.

        A write that names the primary bank in use is no swap request and changes nothing.
        """
        self.primary_written = bank
        if bank == self.primary:
            return True
        if not usable[bank]:
            self.counts["SWAP_REFUSED"] += 1
            return False
        self.primary = bank
        return True

    def write_fb_en(self, enable):
        self.fb_en = bool(enable)
        if not self.fb_en:
            self.state = NEURAL
            self.run = 0

    # Distance history

    def report(self, index, total, count, bank):
        self.reports[index] = Report(total=int(total), count=int(count), bank=int(bank))

    def lagged(self, index):
        """Report used for window ``index``, None for no distance. KeyError if it is not in."""
        source = index - self.cfg.dist_lag
        if source < 0:
            return None
        return self.reports[source]

    # Assignment

    def hysteresis(self, klass):
        """Advance the state and run count by one window class, True on an entry."""
        entered = False
        if klass == HELD:
            return entered
        if self.state == NEURAL:
            if klass == OUT and self.fb_en:
                self.run += 1
                if self.run >= self.cfg.hyst_enter:
                    self.state = FALLBACK
                    self.run = 0
                    entered = True
            else:
                self.run = 0
        else:
            if klass == IN:
                self.run += 1
                if self.run >= self.cfg.hyst_exit:
                    self.state = NEURAL
                    self.run = 0
            else:
                self.run = 0
        return entered

    def assign(self, inputs, held, usable, report=KeyError):
        """Choice for the next window. ``report`` overrides the lagged history."""
        index = self.window
        distance = self.lagged(index) if report is KeyError else report
        power = window_power(inputs)
        klass = classify(power, self.k1, held, distance, self.cfg)
        if self.hysteresis(klass):
            self.counts["FB_ENTRY"] += 1
        primary = self.primary
        desired = 1 - primary if self.state == FALLBACK else primary
        redirect = False
        if usable[desired]:
            assigned = desired
        elif usable[1 - desired]:
            assigned = 1 - desired
            redirect = True
            self.counts["FB_REDIRECT"] += 1
        else:
            assigned = NO_BANK
            self.counts["NO_BANK"] += 1
        self.window += 1
        return Choice(index=index, klass=klass, desired=desired, assigned=assigned,
                      bank=assigned, primary=primary, redirect=redirect, state_after=self.state,
                      power=power, distance=distance)

    def issue(self, choices, above_mark):
        """Final banks of a batch at issue, applying the fill-mark rule.

        A forced batch runs on the bank other than the primary of its last window's assignment.
        """
        banks = {c.assigned for c in choices if c.assigned is not NO_BANK}
        mixed = len(banks) == 2
        forced = mixed and above_mark
        fallback = 1 - choices[-1].primary if choices else 0
        for c in choices:
            if forced and c.assigned is not NO_BANK:
                c.bank = fallback
                c.forced = c.bank != c.assigned
            else:
                c.bank = c.assigned
            if c.bank is not NO_BANK and c.bank != c.primary:
                self.counts["FB_WINDOW"] += 1
        if forced:
            self.counts["MIXED_FB"] += 1
        return mixed, forced

    @property
    def primary_now(self):
        return self.primary
