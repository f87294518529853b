"""Front-end model

The feed-forward path (DC removal, IQ correction, guard delay, AGC gain, clip, impulse and dropout
detection, guards, tags and blanking) is bit-exact while the loop states are constant. The DC, IQ and AGC
loops follow the update equations of the design section, but every update is applied before the next group
instead of after the pipeline delay, so the loops are behavioural. Their tolerances are in LOOP_TOLERANCE.
The dropout reference REF is stepped the same way, so dropout decisions are exact only while REF sits on
the DC state (after reset with no DC, or after a DC load with the loop frozen). A change of DROP_SHIFT
or GUARD_PRE while running is not modelled.

The halfband stage count of the decimation unit scales the loops: each stage in use adds one to DC_SHIFT,
IQ_SHIFT, AGC_SHIFT and PWR_SHIFT and doubles the relearn length, up to four stages.
"""

import numpy as np

from .common import saturate, saturate_unsigned, wrap

SMP_W = 16
ADC_W = 12
STATE_W = 32
GUARD_PRE_MAX = 64
RUN_MAX = 511
BURST_MAX = (1 << 23) - 1
STAGES_MAX = 4
DROP_SHIFT_MIN = 2
DROP_SHIFT_MAX = 6
LATENCY = 12
IDLE_UNIT = 64
IDLE_RUN_MAX = (1 << 14) - 1
EVENT_LATENCY = 9

# Reset states
IQ_GAIN_RESET = 0x40000000
AGC_GAIN_RESET = 0x01000000
AGC_PWR_RESET = 0x04000000
# Lowest AGC gain an update leaves, an applied gain of 4
AGC_GAIN_MIN = 0x00040000

# Configuration fields at reset
CFG_RESET = {
    "CLIP_EN": 1,
    "IMP_EN": 1,
    "DROP_EN": 1,
    "BLANK_EN": 1,
    "GUARD_PRE": 32,
    "GUARD_POST": 8,
    "CLIP_LEVEL": 2047,
    "IMP_MULT": 0xA0,
    "DROP_LEVEL": 512,
    "DROP_SHIFT": 4,
    "AGC_TARGET": 1024,
    "AGC_SHIFT": 7,
    "PWR_SHIFT": 10,
    "DC_SHIFT": 12,
    "IQ_SHIFT": 11,
    "RELEARN": 6144,
    "IDLE_TIMEOUT": 16,
}

# Field positions as (word, lsb, width)
CFG_FIELDS = {
    "CLIP_EN": (0, 0, 1),
    "IMP_EN": (0, 1, 1),
    "DROP_EN": (0, 2, 1),
    "BLANK_EN": (0, 3, 1),
    "GUARD_PRE": (0, 8, 7),
    "GUARD_POST": (0, 16, 8),
    "CLIP_LEVEL": (1, 0, 12),
    "IMP_MULT": (1, 16, 8),
    "IDLE_TIMEOUT": (1, 24, 8),
    "DROP_LEVEL": (2, 0, 24),
    "DROP_SHIFT": (2, 24, 4),
    "AGC_TARGET": (3, 0, 15),
    "AGC_SHIFT": (3, 16, 5),
    "PWR_SHIFT": (3, 24, 5),
    "DC_SHIFT": (4, 0, 5),
    "IQ_SHIFT": (4, 8, 5),
    "RELEARN": (4, 16, 16),
}
CFG_WORDS = 5
CTL_WORDS = 7
STAT_WORDS = 8

# Control word 0 bits
CTL_DC_FREEZE = 0
CTL_IQ_FREEZE = 1
CTL_AGC_FREEZE = 2
CTL_DC_LOAD = 8
CTL_IQ_LOAD = 9
CTL_AGC_LOAD = 10

# Loop tolerances of the behavioural model
LOOP_TOLERANCE = {
    "dc_mean": 0.01,
    "iq_power_ratio": 0.01,
    "iq_correlation": 0.01,
    "agc_power": 0.02,
}


def config(**fields):
    cfg = dict(CFG_RESET)
    for name, value in fields.items():
        if name not in cfg:
            raise KeyError(name)
        cfg[name] = int(value)
    return cfg


def pack_config(cfg):
    """Configuration words, word 0 first."""
    words = [0] * CFG_WORDS
    for name, (word, lsb, width) in CFG_FIELDS.items():
        value = int(cfg[name])
        if value < 0 or value >= (1 << width):
            raise ValueError("%s = %d does not fit %d bits" % (name, value, width))
        words[word] |= value << lsb
    return words


def unpack_config(words):
    cfg = {}
    for name, (word, lsb, width) in CFG_FIELDS.items():
        cfg[name] = (int(words[word]) >> lsb) & ((1 << width) - 1)
    return cfg


# Plain integers take a scalar path, which keeps the per-group model fast
def _clamp(value, low, high):
    if isinstance(value, (int, np.integer)):
        return max(low, min(high, int(value)))
    return None


def sat16(value):
    clamped = _clamp(value, -(1 << (SMP_W - 1)), (1 << (SMP_W - 1)) - 1)
    return saturate(value, SMP_W) if clamped is None else clamped


def sat_s32(value):
    clamped = _clamp(value, -(1 << (STATE_W - 1)), (1 << (STATE_W - 1)) - 1)
    return saturate(value, STATE_W) if clamped is None else clamped


def sat_u32(value):
    clamped = _clamp(value, 0, (1 << STATE_W) - 1)
    return saturate_unsigned(value, STATE_W) if clamped is None else clamped


def applied(state):
    """Upper 16 bits of a 32-bit state, signed."""
    if isinstance(state, (int, np.integer)):
        upper = (int(state) >> 16) & 0xFFFF
        return upper - (1 << 16) if upper >= (1 << 15) else upper
    return wrap((state >> 16) & 0xFFFF, 16)


def applied_unsigned(state):
    return (state >> 16) & 0xFFFF


class FrontEnd:
    """Front end from reset, one call of step per valid group."""

    def __init__(self, lanes, cfg=None, stages=0):
        if lanes not in (1, 2, 4):
            raise ValueError("lanes must be 1, 2 or 4")
        self.lanes = lanes
        self.stages = min(int(stages), STAGES_MAX)
        self.log2_lanes = lanes.bit_length() - 1
        self.cfg = config() if cfg is None else dict(cfg)
        self.dc_i = 0
        self.dc_q = 0
        self.iq_gain = IQ_GAIN_RESET
        self.iq_phase = 0
        self.agc_gain = AGC_GAIN_RESET
        self.agc_pwr = AGC_PWR_RESET
        self.drop_pwr = 0
        self.drop_ref = [0, 0]
        self.block_sum = 0
        self.block_fill = 0
        self.block_seen = False
        self.dc_freeze = False
        self.iq_freeze = False
        self.agc_freeze = False
        self.burst_len = 0
        self.burst_input = RUN_MAX
        self.relearn_act = False
        self.relearn_events = 0
        self.drop_act = False
        self.tag_act = False
        self.run = RUN_MAX
        self.last_detect = {"clip": False, "impulse": False, "dropout": False}
        self.delay = []
        self.input_count = 0
        self.groups = 0

    # State access
    def freeze(self, dc=None, iq=None, agc=None):
        if dc is not None:
            self.dc_freeze = bool(dc)
        if iq is not None:
            self.iq_freeze = bool(iq)
        if agc is not None:
            self.agc_freeze = bool(agc)

    def load(self, dc_i=None, dc_q=None, iq_gain=None, iq_phase=None, agc_gain=None,
             agc_pwr=None):
        if dc_i is not None:
            self.dc_i = wrap(dc_i, STATE_W)
            self.drop_ref[0] = self.dc_i & ~0xFFFF
        if dc_q is not None:
            self.dc_q = wrap(dc_q, STATE_W)
            self.drop_ref[1] = self.dc_q & ~0xFFFF
        if iq_gain is not None:
            self.iq_gain = wrap(iq_gain, STATE_W)
        if iq_phase is not None:
            self.iq_phase = wrap(iq_phase, STATE_W)
        if agc_gain is not None:
            self.agc_gain = int(agc_gain) & 0xFFFFFFFF
        if agc_pwr is not None:
            self.agc_pwr = int(agc_pwr) & 0xFFFFFFFF

    def states(self):
        return {
            "DC_I": self.dc_i,
            "DC_Q": self.dc_q,
            "IQ_GAIN": self.iq_gain,
            "IQ_PHASE": self.iq_phase,
            "AGC_GAIN": self.agc_gain,
            "AGC_PWR": self.agc_pwr,
            "DROP_PWR": self.drop_pwr,
        }

    def guard_pre(self):
        return min(self.cfg["GUARD_PRE"], GUARD_PRE_MAX)

    def impulse_threshold(self):
        return (self.agc_pwr * self.cfg["IMP_MULT"]) >> 4

    def drop_shift(self):
        return min(max(self.cfg["DROP_SHIFT"], DROP_SHIFT_MIN), DROP_SHIFT_MAX)

    def shift(self, name):
        """Loop shift in use, the field plus the halfband stages."""
        return self.cfg[name] + self.stages

    def relearn_len(self):
        return (4 * self.cfg["RELEARN"]) << self.stages

    def drop_ref_shift(self):
        return max(self.shift("DC_SHIFT") + 2 - self.log2_lanes, 0)

    def drop_residual(self, adc_i, adc_q):
        """Summed squared distance of a group's ADC codes from REF[31:20]."""
        r_i = self.drop_ref[0] >> 20
        r_q = self.drop_ref[1] >> 20
        return sum((int(a_i) - r_i) ** 2 + (int(a_q) - r_q) ** 2 for a_i, a_q in zip(adc_i, adc_q))

    def drop_group(self, adc_i, adc_q):
        """Dropout decision of one group, then the block power and the REF step.

        The decision comes from the latest whole block, so it is the same for every sample of the group.
        """
        dropout = bool(self.cfg["DROP_EN"]) and self.block_seen and self.drop_pwr < self.cfg["DROP_LEVEL"]
        shift = self.drop_shift()
        self.block_sum += self.drop_residual(adc_i, adc_q)
        self.block_fill += self.lanes
        if self.block_fill >= (1 << shift):
            self.drop_pwr = self.block_sum >> shift
            self.block_seen = True
            self.block_sum = 0
            self.block_fill = 0
        if not dropout:
            step = self.drop_ref_shift()
            for k, state in enumerate((self.dc_i, self.dc_q)):
                target = applied(state) << 16
                self.drop_ref[k] += (target - self.drop_ref[k]) >> step
        return dropout

    # One valid group
    def step(self, adc_i, adc_q, hold=False):
        """Take one group of ADC codes and return the output group and event counts.

        hold is the frame unit's reference hold as seen by this group at the loop stage. It stops the
        DC and IQ updates of the group and leaves the AGC running.

        Returns (out_i, out_q, out_tag, events) with events a dict of clip, impulse and dropout counts.
        """
        cfg = self.cfg
        lanes = self.lanes
        d_i = applied(self.dc_i)
        d_q = applied(self.dc_q)
        k_g = applied(self.iq_gain)
        k_p = applied(self.iq_phase)
        k_a = applied_unsigned(self.agc_gain)
        level = cfg["CLIP_LEVEL"]
        t_imp = self.impulse_threshold()

        # Correct and measure the input group
        corrected = []
        for lane in range(lanes):
            a_i = int(adc_i[lane])
            a_q = int(adc_q[lane])
            e_i = sat16(16 * a_i - d_i)
            e_q = sat16(16 * a_q - d_q)
            y_i = e_i
            y_q = sat16((k_g * e_q + k_p * e_i) >> 14)
            power = y_i * y_i + y_q * y_q
            clip = bool(cfg["CLIP_EN"]) and (a_i >= level or a_i <= -level or a_q >= level
                                             or a_q <= -level)
            impulse = bool(cfg["IMP_EN"]) and power > t_imp
            corrected.append((y_i, y_q, power, clip, impulse))

        # Decide the dropout from the latest whole block
        dropout = self.drop_group(adc_i, adc_q)
        self.drop_act = dropout

        # Count run starts and extend the guard runs, the burst run for clip and impulse only
        events = {"clip": 0, "impulse": 0, "dropout": 0, "relearn": 0}
        span = self.guard_pre() + cfg["GUARD_POST"]
        tags_in = []
        bursts_in = []
        for y_i, y_q, power, clip, impulse in corrected:
            detect = {"clip": clip, "impulse": impulse, "dropout": dropout}
            for kind, hit in detect.items():
                if hit and not self.last_detect[kind]:
                    events[kind] += 1
                self.last_detect[kind] = hit
            if clip or impulse or dropout:
                self.run = 0
            elif self.run < RUN_MAX:
                self.run += 1
            if clip or impulse:
                self.burst_input = 0
            elif self.burst_input < RUN_MAX:
                self.burst_input += 1
            self.delay.append((y_i, y_q, power))
            tags_in.append(self.run <= span)
            bursts_in.append(self.burst_input <= span)
        self.input_count += lanes

        # Take the delayed group, with fill before the first input
        # The guard run is evaluated on the input side, so the tag is not delayed with the sample.
        pre = self.guard_pre()
        out = []
        first = self.groups * lanes - pre
        for lane in range(lanes):
            index = first + lane
            if index < 0:
                out.append((0, 0, 0, True, True))
                self.burst_len = 0
            else:
                y_i, y_q, power = self.delay[index]
                out.append((y_i, y_q, power, tags_in[lane], False))
                self.burst_len = min(self.burst_len + 1, BURST_MAX) if bursts_in[lane] else 0
        self.groups += 1

        # Relearn while the burst run is longer than 4 * RELEARN
        relearn = cfg["RELEARN"] != 0 and self.burst_len > self.relearn_len()
        if relearn and not self.relearn_act:
            events["relearn"] = 1
            self.relearn_events += 1
        self.relearn_act = relearn

        # Apply the AGC gain and blank
        out_i = []
        out_q = []
        out_tag = []
        loop_terms = []
        for y_i, y_q, power, tag, fill in out:
            z_i = sat16((y_i * k_a) >> 8)
            z_q = sat16((y_q * k_a) >> 8)
            if fill or (tag and cfg["BLANK_EN"]):
                out_i.append(0)
                out_q.append(0)
            else:
                out_i.append(z_i)
                out_q.append(z_q)
            out_tag.append(bool(tag))
            loop_terms.append((y_i, y_q, z_i, z_q, power))
        self.tag_act = any(out_tag)
        self._update_loops(loop_terms, self.tag_act, k_a, hold)
        return out_i, out_q, out_tag, events

    def _update_loops(self, terms, tagged, k_a, hold=False):
        cfg = self.cfg
        if not tagged:
            sum_y_i = sum(item[0] for item in terms)
            sum_y_q = sum(item[1] for item in terms)
            sum_cross = sum(item[2] * item[3] for item in terms)
            sum_diff = sum(item[3] * item[3] - item[2] * item[2] for item in terms)
            sum_agc = sum(cfg["AGC_TARGET"] - ((item[2] * item[2] + item[3] * item[3]) >> 16)
                          for item in terms)
            dc_shift = self.shift("DC_SHIFT")
            iq_shift = self.shift("IQ_SHIFT")
            if not self.dc_freeze and not hold:
                self.dc_i = sat_s32(self.dc_i + ((sum_y_i << 16) >> dc_shift))
                self.dc_q = sat_s32(self.dc_q + ((sum_y_q << 16) >> dc_shift))
            if not self.iq_freeze and not hold:
                self.iq_phase = sat_s32(self.iq_phase - (sum_cross >> iq_shift))
                self.iq_gain = sat_s32(self.iq_gain - (sum_diff >> iq_shift))
            if not self.agc_freeze:
                self.agc_gain = max(AGC_GAIN_MIN, sat_u32(
                    self.agc_gain + ((k_a * sum_agc) >> self.shift("AGC_SHIFT"))))

        # Power estimate, which also relearns on tagged groups during a long burst
        if self.agc_freeze:
            return
        mean = sum(item[4] for item in terms) >> self.log2_lanes
        if not tagged or self.relearn_act:
            self.agc_pwr = sat_u32(self.agc_pwr + ((mean - self.agc_pwr) >> self.shift("PWR_SHIFT")))

    def run_groups(self, adc_i, adc_q, hold=None):
        """Run a block of groups, arrays of shape (groups, lanes), with an optional hold per group."""
        adc_i = np.asarray(adc_i, dtype=np.int64).reshape(-1, self.lanes)
        adc_q = np.asarray(adc_q, dtype=np.int64).reshape(-1, self.lanes)
        out_i = np.zeros(adc_i.shape, np.int64)
        out_q = np.zeros(adc_q.shape, np.int64)
        out_tag = np.zeros(adc_i.shape, bool)
        events = np.zeros((adc_i.shape[0], 3), np.int64)
        for group in range(adc_i.shape[0]):
            held = bool(hold[group]) if hold is not None else False
            values_i, values_q, tags, counts = self.step(adc_i[group], adc_q[group], held)
            out_i[group] = values_i
            out_q[group] = values_q
            out_tag[group] = tags
            events[group] = (counts["clip"], counts["impulse"], counts["dropout"])
        return out_i, out_q, out_tag, events


    def run_frozen(self, adc_i, adc_q):
        """Vectorized run_groups from reset with every loop frozen, for long bit-exact vectors."""
        if self.groups or not (self.dc_freeze and self.iq_freeze and self.agc_freeze):
            raise ValueError("run_frozen needs a fresh model with every loop frozen")
        cfg = self.cfg
        lanes = self.lanes
        adc_i = np.asarray(adc_i, dtype=np.int64).reshape(-1, lanes)
        adc_q = np.asarray(adc_q, dtype=np.int64).reshape(-1, lanes)
        groups = adc_i.shape[0]
        count = groups * lanes

        # Correct and measure every sample
        a_i = adc_i.reshape(-1)
        a_q = adc_q.reshape(-1)
        e_i = sat16(16 * a_i - applied(self.dc_i))
        e_q = sat16(16 * a_q - applied(self.dc_q))
        y_i = e_i
        y_q = sat16((applied(self.iq_gain) * e_q + applied(self.iq_phase) * e_i) >> 14)
        power = y_i * y_i + y_q * y_q
        level = cfg["CLIP_LEVEL"]
        clip = (a_i >= level) | (a_i <= -level) | (a_q >= level) | (a_q <= -level)
        clip &= bool(cfg["CLIP_EN"])
        impulse = (power > self.impulse_threshold()) & bool(cfg["IMP_EN"])

        # Run the dropout blocks, vectorized while REF sits on the frozen DC state
        drop_group = self._drop_frozen(adc_i, adc_q)
        self.drop_act = bool(drop_group[-1])
        dropout = np.repeat(drop_group, lanes)

        # Count run starts
        events = np.zeros((groups, 3), np.int64)
        for column, (kind, hits) in enumerate((("clip", clip), ("impulse", impulse),
                                               ("dropout", dropout))):
            before = np.concatenate([[self.last_detect[kind]], hits[:-1]])
            events[:, column] = (hits & ~before).reshape(groups, lanes).sum(axis=1)
            self.last_detect[kind] = bool(hits[-1])

        # Tag from the run since the latest detection
        detect = clip | impulse | dropout
        index = np.arange(count)
        latest = np.maximum.accumulate(np.where(detect, index, -(1 << 20)))
        run = np.minimum(index - latest, RUN_MAX)
        if self.run < RUN_MAX:
            run = np.where(latest < 0, np.minimum(index + 1 + self.run, RUN_MAX), run)
        tag_in = run <= self.guard_pre() + cfg["GUARD_POST"]
        self.run = int(run[-1])

        # Burst run from clip and impulse detections alone, which goes on while frozen
        hits = np.flatnonzero(clip | impulse)
        latest = np.full(count, -(1 << 20), np.int64)
        latest[hits] = hits
        latest = np.maximum.accumulate(latest)
        burst_run = np.minimum(index - latest, RUN_MAX)
        if self.burst_input < RUN_MAX:
            burst_run = np.where(latest < 0, np.minimum(index + 1 + self.burst_input, RUN_MAX),
                                 burst_run)
        burst = (burst_run <= self.guard_pre() + cfg["GUARD_POST"]) & (index >= self.guard_pre())
        self.burst_input = int(burst_run[-1])
        breaks = np.flatnonzero(~burst)
        if len(breaks):
            self.burst_len = min(count - 1 - int(breaks[-1]), BURST_MAX)
        else:
            self.burst_len = min(self.burst_len + count, BURST_MAX)
        self.relearn_act = cfg["RELEARN"] != 0 and self.burst_len > self.relearn_len()

        # Delay, gain and blank
        pre = self.guard_pre()
        source = index - pre
        fill = source < 0
        source = np.maximum(source, 0)
        k_a = applied_unsigned(self.agc_gain)
        z_i = sat16((y_i[source] * k_a) >> 8)
        z_q = sat16((y_q[source] * k_a) >> 8)
        tags = tag_in | fill
        blank = fill | (tags & bool(cfg["BLANK_EN"]))
        out_i = np.where(blank, 0, z_i).reshape(groups, lanes)
        out_q = np.where(blank, 0, z_q).reshape(groups, lanes)
        out_tag = tags.reshape(groups, lanes)
        self.tag_act = bool(out_tag[-1].any())
        self.groups += groups
        self.input_count += count
        return out_i, out_q, out_tag, events


    def _drop_frozen(self, adc_i, adc_q):
        groups = adc_i.shape[0]
        targets = [applied(self.dc_i) << 16, applied(self.dc_q) << 16]
        shift = self.drop_shift()
        block = 1 << shift
        whole = (groups * self.lanes) // block
        if self.drop_ref != targets or whole == 0:
            return np.array([self.drop_group(adc_i[g], adc_q[g]) for g in range(groups)], bool)

        # Take block powers and apply each block's decision to the next block
        r_i = self.drop_ref[0] >> 20
        r_q = self.drop_ref[1] >> 20
        residual = (adc_i.reshape(-1) - r_i) ** 2 + (adc_q.reshape(-1) - r_q) ** 2
        powers = residual[:whole * block].reshape(whole, block).sum(axis=1) >> shift
        per_block = np.concatenate([[False], powers < self.cfg["DROP_LEVEL"]])
        sample_block = np.arange(groups * self.lanes) // block
        drop_sample = per_block[sample_block] & bool(self.cfg["DROP_EN"])
        self.drop_pwr = int(powers[-1])
        self.block_seen = True
        self.block_sum = int(residual[whole * block:].sum())
        self.block_fill = groups * self.lanes - whole * block
        return drop_sample.reshape(groups, self.lanes)[:, 0].copy()


def detections_to_tags(detect, guard_pre, guard_post):
    """Tag of each output sample from per-input-sample detections, independent of the run counter.

    Output sample n (input index n - guard_pre after the delay) is tagged when a detection lies at m with
    n - guard_post <= m <= n + guard_pre, in input numbering n = output index - guard_pre.
    """
    detect = np.asarray(detect, bool)
    pre = min(guard_pre, GUARD_PRE_MAX)
    count = len(detect)
    tags = np.zeros(count, bool)
    for out_index in range(count):
        sample = out_index - pre
        if sample < 0:
            tags[out_index] = True
            continue
        low = max(0, sample - guard_post)
        high = min(count - 1, sample + pre)
        tags[out_index] = detect[low:high + 1].any()
    return tags


def settled_dc(adc_mean_i, adc_mean_q):
    """DC states that null the mean of y for an ADC mean in codes, as 32-bit states."""
    return int(round(16 * adc_mean_i * 65536)), int(round(16 * adc_mean_q * 65536))


def input_idle(valid, timeout, reset=None):
    """fe_input_idle after every clock, given adc_valid, IDLE_TIMEOUT and reset of that clock.

    The timeout is armed by the first valid clock after reset, so a stop before any sample
    declares nothing.
    """
    run = 0
    armed = False
    idle = []
    for clock, high in enumerate(valid):
        if reset is not None and reset[clock]:
            run = 0
            armed = False
            idle.append(False)
            continue
        if high:
            run = 0
            armed = True
            idle.append(False)
            continue
        run = min(run + 1, IDLE_RUN_MAX)
        limit = int(timeout[clock]) * IDLE_UNIT
        idle.append(armed and limit != 0 and run >= limit)
    return idle
