Symbol timing recovery
======================

The timing unit ``pkd_str`` resamples the matched-filter output at twice the symbol rate. An NCO at the
input rate decides, for every input sample, whether a T/2 strobe falls between two of the samples before
it and where. A cubic Farrow interpolator in each lane computes the strobe's sample, a Gardner detector
measures the timing error of every completed symbol, and a PI loop steers the NCO once per clock. A lock
detector compares the timing error at the on-time and midpoint phases, and a phase monitor watches the loop for whole-symbol
movements, which are reported as slips.

You can use input at 2 to 8 samples per symbol, arriving at 0 to ``LANES`` samples per clock in any
pattern. The unit places at most one strobe per input sample, so it gives up to ``LANES`` T/2 items per
clock. Items are packed from lane 0 in the order of their strobes.

The unit is split into five modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``pkd_str``
     - Configuration registers, the interpolator lanes, the label delay line, the monitor's slip
       marks and timing erasure, output registers, status
   * - ``pkd_str_nco``
     - Input register, sample history, NCO, strobe selection and slip codes, lane packing, fractional
       interval
   * - ``pkd_str_farrow``
     - One cubic interpolator for one component, eight pipeline stages
   * - ``pkd_str_loop``
     - Gardner detector, PI loop filter, step clamp and multiples, phase monitor
   * - ``pkd_str_lock``
     - Lock detector

Pipeline
--------

Clock numbers count from the clock in which a sample is presented on ``mf_smp_*``.

.. list-table::
   :header-rows: 1

   * - Clock
     - Work
   * - 0
     - Sample presented at the port
   * - 1
     - Input register. The NCO steps once for every sample of the clock and the history shifts.
   * - 2
     - Strobe counts and phase fractions registered per lane
   * - 3
     - Strobe selection by parity, overrun drops, slip codes
   * - 4
     - Packing of the emitted strobes from lane 0, tap windows and tags
   * - 5
     - Phase fraction times ``RECIP``
   * - 6
     - Fractional interval ``mu`` saturated or forced
   * - 7 to 14
     - Farrow interpolator. At clock 8 the phase monitor's slip codes and timing erasure join the
       labels.
   * - 15
     - Item on ``str_t2_*``

An item therefore leaves exactly 15 clocks after the clock of the newest sample it uses (``make test``,
``str_farrow``). Every multiplier has registers on its inputs and its output, every product is at most
16 x 16 bits, and no stage holds more than one 16 x 16 product or two adds. The interpolator's multiply
stages each form a 6 x 16 product of the high part beside their 16 x 16 product (Interpolator, below).

For the front-end loop hold the unit also gives ``str_t2_at`` beside each clock's items: the input
sample index, counted from reset modulo 2^16, and the top 8 bits of the fractional interval of the
first on-time item of the clock. The strobe of window position ``j`` interpolates between window
samples ``j + 1`` and ``j + 2``, which are input samples ``n + j - 2`` and ``n + j - 1`` when ``n``
samples came before the clock's group, so the item sits at ``n + j - 2 + mu``. The value is don't-care
in a clock without an on-time item.

NCO
---

The NCO phase ``eta`` is an unsigned fraction of 30 bits in units of one strobe interval (T/2), so one
strobe is ``2^30``. It decreases by the step ``W`` for every input sample, and a strobe falls in the
interval of a sample each time the phase crosses an integer. ``W`` is the loop's step, which is ``STEP``
plus the loop frequency, clamped to ``0x0C00_0000`` to ``0x6FFF_FFFF`` (3/16 to 7/4 strobes per sample).
For ``s`` samples per symbol you program ``STEP = round(2^31 / s)``.

In a clock with ``c`` samples, lane ``j`` (sample ``j`` of the clock) sees the phases

* ``e_0 = eta``
* ``e_j = eta - K - j*W`` for ``j`` of 1 to ``c``

where ``K`` is the pending phase kick of the loop, applied in the first clock that carries samples and
then cleared. Lane ``j`` holds ``n_j = floor(e_j) - floor(e_(j+1))`` strobes, 0, 1 or 2, and the phase
after the clock is the fraction of ``e_c``. The fraction ``f`` of a lane is the top 16 bits of the
fraction of ``e_j``, and the fractional interval is

``mu = min(2^15 - 1, floor(f * RECIP / 2^14))``

with ``RECIP`` the unsigned reciprocal of ``STEP`` with 13 fraction bits (``round(2^13 * s / 2)``). The
reciprocal is of the nominal step, so no divider is needed, and the error it leaves is the loop's
frequency offset relative to ``STEP``, which is a few parts in ``10^4`` of ``mu``. With ``MU_FORCE`` set,
every strobe takes ``mu = MU_VALUE`` instead.

The strobe of the sample ``x[s]`` (the newest sample of lane ``j``) lies between ``x[s-2]`` and
``x[s-1]`` at ``mu / 2^15`` of the way from ``x[s-2]``. Its taps are ``x[s-3]``, ``x[s-2]``, ``x[s-1]`` and
``x[s]``, and its tag is the OR of their four tags. After reset the three history samples are tagged, so
the first items carry the tag.

Strobe parity and drops
~~~~~~~~~~~~~~~~~~~~~~~

Strobes alternate between on-time and midpoint by the NCO's own parity, starting with an on-time strobe
after reset or ``RESTART``. The unit emits at most one strobe per sample. When a sample holds two strobes
(the NCO overran), the whole symbol concerned is dropped, so the stream keeps complete pairs. A flag
remembers that the next midpoint strobe belongs to a dropped symbol and must be dropped too. The lanes are
handled in order.

.. list-table::
   :header-rows: 1

   * - Strobes in the sample
     - Parity of the first
     - Action
   * - 1
     - on-time
     - Emit it, with a pending slip code (below)
   * - 1
     - midpoint
     - Emit it, unless the drop flag is set, which is then cleared
   * - 2
     - on-time
     - Drop both (one whole symbol), count one pending skip
   * - 2
     - midpoint
     - Emit the midpoint unless the drop flag is set, drop the on-time strobe, set the drop flag, count one
       pending skip
   * - 1
     - on-time, with a label swap pending
     - Drop it and keep the parity, so the next strobe is on-time (Lock detector, below)

Every emitted on-time item takes one pending skip if there is one and carries it as its slip code, so
two drops in a row mark two consecutive on-time items. Up to seven skips can wait, and a drop while seven
wait is not counted. That needs a step of about 1.3 strobes per sample or more, below the supported 2
samples per symbol, and the open-loop model comparison runs one at 1.375 (``make test``, ``str_model``). The monitor's slips join the labels later (Phase
monitor and slips, below). At exactly 2 samples per symbol the step sits at the strobe limit, so a fast symbol clock or loop
jitter makes the NCO overrun now and then. Every such drop is a marked skip, and the number of on-time items
plus marked skips equals the number of symbols sent (``make test``, ``str_track``).

Interpolator
------------

The interpolator is the cubic convolution kernel with ``a = -1/2`` in Farrow form, evaluated in Horner
order with integers. With taps ``xm1``, ``x0``, ``x1``, ``x2`` (16-bit) and ``mu`` (15 bits), and ``>>`` an
arithmetic shift that rounds toward minus infinity:

.. code-block:: text

   d  = x0 - x1               e  = x2 - xm1
   h  = xm1 - x0              c1 = x1 - xm1
   c3 = e + 3*d               c2 = h - e - 4*d
   a2 = ((c3 * mu + 2^14) >> 15) + c2
   a1 = ((a2 * mu + 2^14) >> 15) + c1
   y  = ((a1 * mu + 2^15) >> 16) + x0,  saturated to -32768 .. 32767

The coefficients are twice those of the kernel, so the last shift also halves. ``c3`` needs 19 bits,
``c2`` 20 bits, and ``a2`` and ``a1`` 21 bits, and no intermediate value overflows. I and Q use the same
``mu``. Every output item is bit-exact to this arithmetic (``make test``, ``str_farrow``).

To keep every product within 16 x 16 bits, each wide factor ``a`` (``c3``, ``a2`` or ``a1``) is split into
its low 15 bits ``a_lo`` (unsigned) and the rest ``a_hi = a >> 15`` (signed, 4 bits for ``c3`` and 6 for
the others). The multiply stage forms ``a_lo * mu`` (16 x 16 with the sign bits) and ``a_hi * mu``
(6 x 16) side by side, and the next stage adds ``a_hi * mu * 2^15``, ``a_lo * mu``, the rounding constant
and the next coefficient times ``2^15`` (``x0`` times ``2^16`` in the last step) in one sum before the
shift. This is exactly the arithmetic above, because the added coefficient is a multiple of the divisor.

Timing error detector
---------------------

The detector works on the T/2 items as they leave. For every on-time item ``o`` with the midpoint item
``m`` and the on-time item ``p`` just before it in the stream, the error is

``e = m_I * (o_I - p_I) + m_Q * (o_Q - p_Q)``

which is positive when the strobes are late. A symbol gives no error when ``m`` is not a midpoint item
or ``p`` is not an on-time item, when any of the three items is tagged, when ``o`` carries a skip code,
when the three items do not all belong to the current run (after reset or ``RESTART``), while
``OPEN_LOOP`` is set, and while an injected step and its hold run. The errors of one clock are summed
into ``E``. Here a tag is the tag of the item's taps. The timing erasure (below) does not count, because
the loop must keep pulling a phase that sits near the half-symbol point.

The unit's own stream alternates, except that the old run can end on an on-time item after
``RESTART`` and the first on-time item of the new run then follows it. The kind check keeps that item
and any other break in the order from giving an error. Every error sum is checked against this rule
on item streams with broken alternation, tags and skip codes (``make test``, ``str_gardner``).

Loop filter
-----------

``E`` drives a proportional phase kick and an integral frequency term, both scaled by shifts.

.. list-table::
   :header-rows: 1

   * - Term
     - Update, once per clock with an error
     - Units
   * - kick ``k``
     - ``k = clamp(floor(E * 2^8 / 2^p), -2^25, 2^25 - 1)``, added to the pending kick ``K``
     - ``2^-30`` strobe
   * - integrator ``G``
     - ``G = clamp(G + floor(E * 2^16 / 2^i), -2^35, 2^35 - 1)``
     - ``2^-38`` strobe per sample
   * - frequency ``F``
     - ``F = floor(G / 2^8)``, and ``W = clamp(STEP + F)``
     - ``2^-30`` strobe per sample

Here ``p`` and ``i`` are the proportional and integral shifts in use, ``KP_SHIFT`` and ``KI_SHIFT`` plus
the offsets of the lock state (Acquisition and tracking gains, below). The pending kick is clamped to the
same range as ``k``. The integrator is clamped once, on the sum, so an error that calls for a larger
step than the whole range takes ``G`` from one limit to the other. ``k``, ``E``, ``F`` and ``W`` follow
these equations exactly through every clamp, with shifts from 0 to 21 (``make test``,
``str_loop_sat``).

The kick clamp of 1/32 strobe is far above the kick of any timing error on a clean signal, so it acts on
noise peaks of the error only. It keeps the phase step of the sample that takes the kick below one strobe
from about 2.07 samples per symbol up, so a noise peak cannot make the NCO overrun and drop a symbol.
With a clamp of 1/8 strobe, single kicks reached 0.077 strobe at Es/N0 of 10 dB and 2.13 samples per
symbol in the large build, where the step is 0.94 strobe and two errors share a clock, and one of them
dropped a symbol after lock. Clipping the peaks also lowers the loop jitter at low roll-off. Because the kick moves the phase once per symbol
error, the proportional gain per symbol does not depend on how many samples arrive per clock.

The loop has a fixed latency. The error of an on-time item that leaves in clock ``t`` changes the phase of
the samples presented from clock ``t + 6`` on, through the kick, and the step used for the samples
presented from clock ``t + 7`` on, through the integrator. Counted from the newest sample of the on-time
item, that is 21 and 22 clocks.

For on-time items of RMS magnitude ``A`` (LSB) and a raised-cosine pulse of roll-off 0.35, the detector
slope is close to ``1.05 * A^2`` per symbol of timing error. The proportional gain per symbol is then
``1.05 * A^2 * 2^(8 - p) / 2^31`` and the integral gain per symbol is
``1.05 * A^2 * 2^(16 - i) * s / 2^39``. For ``A = 8192`` the settings below, taken with zero offsets,
give a loop noise bandwidth of about 0.0025 of the symbol rate with a damping near 1. The reset
acquisition offsets double the proportional gain, to 0.015 per symbol at roll-off 0.35. At 2 symbols per
clock the loop latency is then about 44 symbols, which costs 0.67 radian (38 degrees) of phase at the
crossover, and the strong damping of acquisition keeps the rest of the phase margin.

.. list-table::
   :header-rows: 1

   * - Samples per symbol
     - ``KP_SHIFT``
     - ``KI_SHIFT``
   * - 2 to 2.5
     - 10
     - 20
   * - 3 to 4
     - 10
     - 21
   * - 8
     - 10
     - 22

Acquisition and tracking gains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shifts that the loop uses are ``KP_SHIFT`` and ``KI_SHIFT`` plus signed offsets chosen by the lock
state. While ``str_lock`` is low (after reset, after ``RESTART`` and after a loss of lock) the loop
acquires with ``KP_SHIFT + ACQ_KP`` and ``KI_SHIFT + ACQ_KI``. While ``str_lock`` is high it tracks with
``KP_SHIFT + TRACK_KP`` and ``KI_SHIFT + TRACK_KI``. A sum below zero is used as zero. The shifts in use
are registered, so they change in the clock after ``str_lock``. The integrator keeps its value across
the switch, so the frequency found in acquisition carries into tracking.

The reset offsets are ``ACQ_KP`` -1, ``ACQ_KI`` +1, ``TRACK_KP`` 0 and ``TRACK_KI`` +2. Acquisition
therefore has twice the proportional gain of the table above and half of its integral gain, and tracking
has the table's proportional gain and 1/4 of its integral gain. With all four offsets at zero the loop
runs at the table's settings throughout.

The offsets are needed at low roll-off. The detector slope falls in proportion to the roll-off, while
the detector noise at low frequency is set by the thermal noise and hardly changes. For unit-power
symbols at Es/N0 of 10 dB the slope is 0.127 per symbol at roll-off 0.05 and 0.97 at 0.35, and the noise
density near zero frequency is 0.19 and 0.155 per symbol, nearly the same for QPSK to 32APSK. The self
noise at zero frequency is below 0.002 in every case. The loop gains fall with the slope, so the table's
settings leave the loop underdamped at roll-off 0.05, and three effects follow.

* The integrator's frequency noise, ``sqrt(b * a * N / 2)`` for proportional gain ``a``, integral gain
  ``b`` and the noise density divided by the squared slope ``N``, is about 100 ppm of the symbol rate. The proportional path can
  hold a frequency error of only ``a / (2 pi)``, the peak of the sinusoidal S-curve, which is 158 ppm at
  roll-off 0.05. The timing then slides past a quarter symbol whenever the frequency noise peaks.
* Pulling in a timing error ``t`` moves the integrator by ``t * b / a`` before the error is gone, which is
  645 ppm for a third of a symbol at the table's settings, far beyond the hold range at 0.05.
* The jitter variance ``2 * BL * N`` grows with the loop noise bandwidth ``BL = a/4 + b/(4a)``, in which
  the integrator term dominates while the damping is low.

The acquisition offsets double the hold range and cut the pull-in overshoot by 4. The tracking offsets
raise the damping, halve the frequency noise and cut the integrator term of ``BL`` by 4. The figures below
are for 4 samples per symbol at an RMS of 8192 and Es/N0 of 10 dB, with the shifts of the table above.

.. list-table::
   :header-rows: 1

   * - Gains, roll-off
     - Damping
     - ``BL`` (of the symbol rate)
     - Predicted jitter (symbol rms)
     - Hold range (ppm)
     - Frequency noise (ppm rms)
     - Overshoot for 1/3 symbol (ppm)
   * - Table's shifts, 0.05
     - 0.36
     - 0.00074
     - 0.132
     - 158
     - 106
     - 645
   * - Table's shifts, 0.35
     - 0.98
     - 0.00238
     - 0.028
     - 1,206
     - 96
     - 645
   * - Acquisition, 0.05
     - 1.02
     - 0.00062
     - 0.122
     - 316
     - 106
     - 161
   * - Acquisition, 0.35
     - 2.77
     - 0.00391
     - 0.036
     - 2,412
     - 96
     - 161
   * - Tracking, 0.05
     - 0.71
     - 0.00037
     - 0.093
     - 158
     - 53
     - 161
   * - Tracking, 0.35
     - 1.97
     - 0.00202
     - 0.026
     - 1,206
     - 48
     - 161

The integrator's time constant is ``2^(i - p) / s`` symbols, about 2,700 in acquisition at 3 samples per
symbol, so the integrator holds about half of a clock offset at the first lock decision. The integral gain
of acquisition is set for this at the cost of twice the frequency noise, because the proportional path
must hold the rest with half its hold range once locked (Clock offset range, below).

The predicted jitter is the linear figure, which holds only while the loop does not slide. The slope and
noise density were evaluated in NumPy on framed symbols sampled at the exact strobe times.

Clock offset range
~~~~~~~~~~~~~~~~~~

The tracking gains halve the proportional gain at lock, and with it the hold range of the proportional
path, to 158 ppm at roll-off 0.05 and 10 dB. At lock the integrator holds about half of the clock offset,
and the proportional path the rest, with the frequency noise on top. The supported range is therefore
100 ppm of either sign at every roll-off, and 500 ppm from roll-off 0.2 up, where the detector slope and
the hold range are several times larger (interface specification, timing recovery).

The reset loop holds both ranges in both builds. At roll-off 0.05 and 10 dB, QPSK at 2.13 and 4 samples
per symbol and 8PSK at 3, and at the wide range QPSK at 2.13 samples per symbol (roll-off 0.2) and 16APSK
at 3 (roll-off 0.35), each at both signs, lock within 2,082 symbols, mark no slip and never lose lock
(``make test``, ``str_lock_offset``). The lowest margins are on 8PSK at +100 ppm, 8.70 and 6.67 times
``LOCK_OFF`` after lock and 3.05 and 2.32 times ``LOCK_ON`` once settled, small and large build.

Two changes brought the roll-off 0.05 cases into the range. With a kick clamp of 1/8 strobe, QPSK at 2.13
samples per symbol and +100 ppm dropped a symbol after lock in the large build, because a noise peak of
the error kicked the NCO past one strobe per sample (Loop filter, above). With ``ACQ_KI`` +3, 8PSK at
+100 ppm fell to 1.92 times ``LOCK_ON`` after lock, because the integrator had taken only a fifth of the
offset and the proportional path held the rest with a lasting timing error. With the clamp of 1/32 strobe, the lowest
settled margin over this test and ``str_lock_low_rolloff`` was 1.97, 2.32 and 2.06 times ``LOCK_ON`` for
``ACQ_KI`` 0, +1 and +2 with ``TRACK_KI`` +2, 2.08 and 2.28 for ``ACQ_KI`` +1 and +2 with ``TRACK_KI`` +3,
and 1.35 for ``ACQ_KI`` +3 with ``TRACK_KI`` +1, so ``ACQ_KI`` +1 with ``TRACK_KI`` +2 is the reset.
Offsets beyond 100 ppm at roll-off 0.05 are outside the specification.

``OPEN_LOOP`` holds ``G`` at zero and discards every error, so the NCO runs at ``STEP`` and the strobe
sequence follows from the NCO arithmetic alone. With ``OPEN_LOOP``, ``STEP = 0x4000_0000`` and
``MU_FORCE``, every input sample gives one item at the fixed interval ``MU_VALUE``, which is how you drive
the interpolator with a chosen ``mu``.

Phase monitor and slips
-----------------------

The monitor tracks the loop's phase against a slow second-order reference of its own. Per clock it adds
the phase that the NCO applied beyond the reference frequency,

``x = c * (W - STEP - g / 2^16) + K + R``

to its phase ``theta``, subtracts ``theta / 2^MON_SHIFT`` (taken two clocks late) and adds
``theta * 2^16 / 2^(2*MON_SHIFT + 2)`` to its frequency ``g``. ``R`` is the phase that an injected step
(below) added in the clock. A constant clock offset is absorbed by ``g``, and a phase excursion that
returns decays away. The monitor runs only while ``str_lock`` is high. While unlocked, ``theta`` is zero
and ``g`` follows the loop frequency, so lock starts the monitor from the current state.

``theta`` is kept within the sector of half a symbol (one strobe) on either side of the reference. An
on-time strobe more than half a symbol from the symbol it sampled before belongs to the neighbouring
symbol, so the symbol concerned by a slip is the one whose strobe first lies beyond the sector edge.
When ``theta`` reaches ``+1`` strobe the NCO has run half a symbol ahead, an insert is counted and
``theta`` drops by one symbol (two strobes). When it reaches ``-1`` strobe a skip is counted and
``theta`` rises by one symbol. The edge that was just crossed then moves out to ``SLIP_THR / 64``
strobes, so a crossing back counts the opposite slip only once ``theta`` is that far beyond it. The
edge returns to one strobe when ``theta`` comes within half a strobe of the reference. A phase that
hovers on the edge therefore gives matched skip and insert pairs, one pair for each swing wider than
``SLIP_THR / 64 - 1`` strobes, and never a pair per clock. Values of ``SLIP_THR`` below 64 act as 64.

The monitor decides six clocks after the NCO clock whose phase it has just added (the monitor
pipeline, the reference and the edge compare). The items of that NCO clock are then one stage into
the interpolator, and the slip code is written there, on the first on-time item of that clock that
carries no overrun skip. A clock without such an item passes the code to the next on-time items, in
the same order as overrun skips, and up to seven codes of each kind can wait. Overrun skips are marked
earlier, in strobe selection.

``MON_SHIFT`` trades two errors. The reference must follow the loop's own frequency changes, or a
frequency transient after lock builds up phase in ``theta`` (about ``dW * sqrt(c) * 2^(MON_SHIFT+1)``
strobes for a step ``dW`` per sample at ``c`` samples per clock, so 0.5 strobe for 500 ppm at 2 samples per
symbol in the large build). It must also be slow against the slips it is meant to catch. The monitor
cannot tell a loop slip from a channel delay change of a whole symbol that is that fast, and it reports
both.

.. list-table::
   :header-rows: 1

   * - Slip code on an on-time item
     - Cause
     - Meaning downstream
   * - ``PKD_SLIP_SKIP``
     - NCO overrun drop, or monitor phase at the lower sector edge
     - One symbol is missing before this one
   * - ``PKD_SLIP_INSERT``
     - Monitor phase at the upper sector edge
     - This symbol is extra

Mark placement
~~~~~~~~~~~~~~

A mark can land away from the symbol concerned for three reasons.

* The crossing can fall on a later sample of its clock than the first on-time item, so the mark can be
  up to one on-time item of the clock early. This happens only when a clock holds two on-time items,
  below 4 samples per symbol in the large build.
* The reference moves with the loop during the excursion, so ``theta`` reaches the edge after the
  strobes have. For an excursion that takes ``t`` clocks from the stable point to the sector edge the
  delay is about ``t^2 / 2^(MON_SHIFT+1)`` clocks, which is below half a clock for ``t`` up to 16 clocks
  at the reset ``MON_SHIFT`` of 8.
* A code that waits for an on-time item lands on the next symbol, which is the symbol concerned when
  the clock had none.

The bound below holds for injected steps, and for loop slips whose delay stays below one symbol. It is
the number of on-time items between the mark and the first item past the sector edge, negative when the
mark is early. The sequencer erases ``SLIP_ERASE`` symbols on each
side of a repair, and its reset value of 2 covers every entry. The estimate of the first item past the
edge is taken from the decisions on either side of the mark, so it is exact only where the ramp is
short (``make test``, ``str_events``, which fails when a mark lies more than 2 items from it).

.. list-table::
   :header-rows: 1

   * - Build, samples per symbol
     - Bound, on-time items
     - Measured, injected skip and insert (``str_events``)
   * - small, 2 to 8 (150 Mbaud at 2.13)
     - 0 to +1
     - -1 and 0 at 2.13 (32APSK 0 and 0), 0 and 0 at 4, 0 and 0 at 8
   * - large, 2 to 4 (600 Mbaud at 2.13)
     - -1 to +1
     - 0 and +1 at 2.13 (32APSK -2 and 0), 0 and -1 at 4
   * - large, 4 to 8
     - 0 to +1
     - 0 and -1 at 8

The entries beyond the bound are estimates more than bounds missed. At 2.13 samples per symbol the
strobes of a 30-symbol insert ramp move by only 1/30 symbol per symbol, and on the steps at 8 and 2.13
samples per symbol the decisions on either side of the mark fit both alignments almost equally, so the
estimate of the first item past the edge is uncertain by one or two items. Every entry lies within the
reset ``SLIP_ERASE``, and no wrong decision near a mark was left unerased.

A loop slip that creeps across the edge over many clocks is marked later, by the delay above, and its
symbols near the edge are sampled close to half a symbol off, so they can be decided wrong whatever the
mark. This holds for injected inserts below 2.29 samples per symbol too, because their ramp lasts about
30 symbols (below). The sequencer erases only ``SLIP_ERASE`` symbols on each side, and these symbols are
covered by the timing erasure instead.

Timing erasure
~~~~~~~~~~~~~~

While the monitor runs, it also compares ``|theta|`` with ``ERASE_THR / 256`` strobe. Every item of an
NCO clock whose ``theta`` is at or beyond that distance from the reference leaves with its erasure tag
set, so the symbols sampled away from the symbol centres are flagged for as long as the timing error
lasts, whatever the slip mark. The decision is taken beside the slip codes, in the same clock and with
the same alignment to the items, and it passes through the last six stages of the label delay line.
The tag reaches the sequencer on the ordinary per-item tag of the T/2 stream, and no downstream unit
treats it differently from a blanked sample. Only the tags of the items' taps feed the detector and the
lock sums. An erased item must still drive the loop, or a phase held near the half-symbol point would
never be pulled back.

The threshold trades erasures in tracking against timing errors left unflagged. On the 32APSK insert
ramp at 2.13 samples per symbol, 16 of its 30 symbols were decided wrong at 30 dB. On the test's own
draw, thresholds up to 64 (a quarter strobe) flag every wrong decision near both steps in both builds,
and ``top_corner`` passes at 64 in both builds, while 72 leaves one unflagged on the insert ramp in the
large build. Four more draws of the waveform, run only to measure this edge, pass at 72 except draw 4,
on which 64 already leaves one unflagged on the insert ramp in the small build. The lowest threshold
that failed is therefore 64, and the edge moves by at least 8 between draws. The reset value of 48
(0.1875 strobe, 0.094 symbol) stays 16 below it and tags about 25 of the 30 symbols. A value of 56
passed every draw but would sit only one such spread below the edge. In the large build, draw 4 also
leaves one wrong decision unflagged next to each 32APSK step at every threshold from 40 to 56, so that
miss does not depend on the threshold. Through the whole
chain the sequencer widens every tag to the windows it touches (``ERASE_REACH``, reset the whole window),
which also covers the symbols that the equalizer spoils from mis-timed neighbours. With a reach of 0
that effect is not covered, and at a threshold of 40 two symbols next to the erased stretch were decided
wrong in the large build.

In clean tracking at 30 to 35 dB the monitor phase stays far below the reset threshold, and no item
is erased. At 10 dB the phase jitters more, and the share of tagged items depends on the build. The
monitor reference follows about ``2^MON_SHIFT`` clocks, which is four times as many symbols in the large
build at the same rate per sample, so the large build keeps more of the slow loop wander in ``theta``.

.. list-table::
   :header-rows: 1

   * - Run
     - Unerased wrong decisions within 64 symbols of a slip
     - Erased in clean tracking, small and large build
     - Test
   * - 32APSK, roll-off 0.35, 30 dB, injected skip and insert, 2.13 samples per symbol
     - 0 of 18 wrong (26 and 25 items tagged around the insert)
     - 0 of 5,445 and 0 of 4,071 on-time items
     - ``str_events``
   * - QPSK, roll-off 0.35, 30 dB, injected steps, 2.13, 4 and 8 samples per symbol
     - 0
     - 0 in every run
     - ``str_events``
   * - QPSK to 32APSK frames, roll-off 0.25, 35 dB, 8 skips and 8 inserts through the whole chain at the
       reset reach, 2.13 samples per symbol
     - 0 (16 and 32 symbols erased around a skip, 48 around an insert)
     - 0 of 7,040 and 0 of 6,880 data symbols
     - ``top_corner``
   * - Same with a reach of 0, 20 skips and 20 inserts swept across window starts, 4 and 4.27 samples
       per symbol
     - 0
     - 0 of 12,552 data symbols in both builds
     - ``top_corner``
   * - QPSK to 32APSK, 10 to 20 dB, roll-offs 0.05 to 0.35, clock offsets to 500 ppm, after lock
     - not applicable
     - at most 0.0001 of the on-time items (small), up to 0.065 at 2.13 samples per symbol, 0.004
       at 3 and 0.001 at 4 and 8 (large)
     - ``str_lock``, ``str_lock_low_rolloff``, ``str_lock_offset``

Timing errors of the size seen at 10 dB spoil few QPSK and 8PSK decisions, while every tag can erase
whole windows downstream. For low-Es/N0 links in the large build you should therefore raise
``ERASE_THR`` (96 to 128) or set it to 0, and rely on the slip repair alone.

Note that the erasure follows the monitor, which runs only while ``str_lock`` is high and measures the
phase against its own slow reference. A timing excursion or slip that the reference follows, slower than
about ``2^MON_SHIFT`` clocks, is neither marked nor erased, and it leaves wrong decisions unflagged. The
monitor sees only the NCO, whose phase moves in the same way for a slow slip as for a drift of the input
timing that the loop follows correctly, so it cannot tell the two apart. At 2.13 samples per symbol the
test below fails in both builds (``make test``, ``str_slow_slip``, a known failure).

.. list-table::
   :header-rows: 1

   * - Run
     - Marks and slips
     - Unflagged wrong decisions, small and large build
   * - 32APSK, roll-off 0.35, 30 dB, symbol clock from -500 to +500 ppm, inside the supported range
     - no slip
     - 104 and 27 (7 and 1,191 items tagged)
   * - QPSK, roll-off 0.05, 20 dB, symbol clock from 0 to +400 ppm, beyond the hold range
     - no whole-symbol slip, one loss of lock in the large build
     - 136 and 711
   * - QPSK, roll-off 0.05, 10 dB, same step
     - three slips of one symbol, none marked, two losses of lock
     - 143 and 130 within 64 symbols of a slip

Injected steps
~~~~~~~~~~~~~~

``STEP_SKIP`` and ``STEP_INSERT`` inject a one-symbol timing step for test. The NCO phase then moves by
one symbol (``2^31``) in equal parts of ``2^(28 - r)`` on each of the next ``2^(3 + r)`` samples, later
(skip) or earlier (insert). The ramp is added to the step multiples of the lanes, so the strobes of a
clock stay evenly spread. The rate ``r`` is the fastest that keeps every sample between no strobe and
one strobe, so the NCO does not overrun on the ramp from about 2.07 samples per symbol up. It is chosen
from ``STEP``.

.. list-table::
   :header-rows: 1

   * - Step
     - ``STEP``
     - ``r``
     - Ramp, samples
   * - skip
     - below ``0x1000_0000``
     - 1
     - 16
   * - skip
     - ``0x1000_0000`` and above
     - 0
     - 8
   * - insert
     - up to ``0x2000_0000`` (4 samples per symbol and above)
     - 0
     - 8
   * - insert
     - up to ``0x3000_0000`` (2.67 and above)
     - 1
     - 16
   * - insert
     - up to ``0x3800_0000`` (2.29 and above)
     - 2
     - 32
   * - insert
     - above ``0x3800_0000``
     - 3
     - 64

The loop discards errors while the ramp runs and for 64 clocks more, so it resumes at the new stable
point. The stream then really lacks or repeats a symbol, and the monitor marks it once (``make test``,
``str_events``). A request while a ramp runs is ignored. Below about 2.07 samples per symbol an injected
insert can make the NCO overrun, and each overrun is a marked skip.

Lock detector
-------------

The detector compares the Gardner timing error at the two strobe phases. At correct timing the on-time
strobes sit on the symbols, and the error that the loop holds near zero stays small. The same detector
with the roles of on-time and midpoint items swapped sees the intersymbol interference of the midpoints
and gives large errors. With the timing half a symbol off the two phases swap roles, and on noise alone
both give errors of the same size. Each error is a product of neighbouring items, so a carrier offset
turns both of its factors and changes it little. An APSK ring change moves the error at both phases
alike, so the measure keeps its sign and most of its size on 16APSK and 32APSK data. An energy measure is
not used, because the energy of the on-time items of APSK varies from ring to ring as much as that of the
midpoints, and the energy contrast between the phases shrinks with the roll-off.

The detector takes the items in stream order. Each item ``x[n]`` with the two items ``x[n-1]`` and
``x[n-2]`` before it gives the term

.. code-block:: text

   d = (x[n] - x[n-2]) >> 1                       per component
   e = x[n-1]_I * d_I + x[n-1]_Q * d_Q
   t = min(65535, (e >= 0 ? e : -e - 1) >> 15)

where ``>>`` rounds toward minus infinity. The term is added to ``S_on`` when ``x[n]`` is an on-time
item (``e`` is then half the error that the loop uses) and to ``S_mid`` when it is a midpoint item. A
term is used only when the three items alternate in kind, none of them is tagged, and the on-time item of
``x[n-1]`` and ``x[n]`` carries no skip code, because a skip means a symbol is missing between them.
Reset and ``RESTART`` clear the history of earlier items, so the first two items after either give no
term. Items of the old run that leave after ``RESTART`` count as items of the new run.

A span closes when the number of on-time terms used reaches ``2^LOCK_SPAN`` (values below 4 act as 4,
and the count can reach one more when two on-time terms complete in one clock). The sums and the count
then restart, and the two averages take the span's sums as

* ``A_on = A_on - (A_on >> LOCK_AVG) + (S_on >> LOCK_AVG)``
* ``A_mid = A_mid - (A_mid >> LOCK_AVG) + (S_mid >> LOCK_AVG)``

so that the decision looks at about ``2^(LOCK_AVG+1)`` spans. Reset and ``RESTART`` set both averages to
zero. ``SPREAD_ON`` and ``SPREAD_MID`` read ``A_on`` and ``A_mid``. From the span in which the run has used
2,048 on-time terms on (span ``2^(11 - LOCK_SPAN)`` with ``LOCK_SPAN`` taken as at least 4, or the first
span from ``LOCK_SPAN`` 11 up), every span closes with a lock decision, compared exactly:

* unlocked to locked when ``256 * (A_mid - A_on) >= LOCK_ON * A_mid``
* locked to unlocked when ``256 * (A_mid - A_on) < LOCK_OFF * A_mid``

A decision with ``256 * (A_mid - A_on) + LOCK_ON * A_mid <= 0``, a measure at or below ``-LOCK_ON``,
means that the on-time strobes sit more than about a quarter symbol from the symbol centres. The loop
pulls in slowly from there at low roll-off, because the detector slope near half a symbol is as small as
near the stable point. Unless ``OPEN_LOOP`` is set, the unit then swaps the strobe labels. The next
on-time strobe is dropped and the parity kept, so the strobe after it, half a symbol later, becomes
on-time, and ``A_on`` and ``A_mid`` swap their values in the clock after the decision. The stream keeps
complete pairs, and the dropped strobe carries no slip code, because such a decision always leaves the
unit unlocked. On noise alone the measure reaches ``-LOCK_ON`` as rarely as ``+LOCK_ON``. With all
gain offsets at zero, QPSK at roll-off 0.05 and 10 dB locked after 2,563 symbols in the small build,
against 3,843 in a run without the swap at the lower ``LOCK_ON`` of 21.

``SPANS`` counts the decisions. Earlier spans only fill the averages, because a single span on noise
alone can come close to ``LOCK_ON``. ``SPREAD_ON`` and ``SPREAD_MID`` take their new values four clocks
after the clock in which the span closes, and ``SPANS`` and ``str_lock`` change together seven clocks
after that. Every span after a decision updates the averages as they stand after its swap. At
``LOCK_SPAN`` of 4 or less with two on-time terms in every clock, the next span can close eight clocks
after the decided one, and its new values then fall in the clock of the swap. The swap is applied
first, so the new ``A_on`` is formed from the old ``A_mid`` and the span's ``S_on`` (``make test``,
``str_lock_exact``). Each sum and each average is below ``2^32``. The products are formed from the two
16-bit halves of ``A_mid`` in four registered 16 x 8 multiplies. The error products are 16 x 16 bits
because the difference ``d`` is halved.

The reset values are ``LOCK_SPAN`` 8 (256 symbols), ``LOCK_AVG`` 4, ``LOCK_ON`` 23 (0.090) and
``LOCK_OFF`` 8 (0.031), so the first decision comes 2,048 used symbols after the run starts and the
decisions look at about 8,000 symbols. The start of the decisions does not depend on ``LOCK_AVG``,
because a longer average would otherwise delay the first decision past the lock time bound, while the
longer average is what keeps the measure on noise alone below half of ``LOCK_ON``. After lock the
measure ``(A_mid - A_on) / A_mid`` is about 0.3 to 0.5 for QPSK and 8PSK at Es/N0 of 10 dB, and about
0.2 to 0.35 for 16APSK and 32APSK. On noise alone its mean is zero. The margins below are the
lowest measure after lock divided by ``LOCK_OFF`` (hold), the lowest measure from the ``2^LOCK_AVG``-th
decision after lock on divided by ``LOCK_ON`` (acquisition, once the average no longer holds spans from
before the loop settled), and for noise alone ``LOCK_ON`` divided by the largest measure. Every case runs
12,800 symbols of 512-symbol frames with a 64-symbol unique word, header runs of 3 and 16 pilots after
every 128 data symbols, with a clock offset of 100 ppm (``make test``, ``str_lock``). The bound for every
margin is 2, and the lock time bound is 4,096 symbols.

.. list-table::
   :header-rows: 1

   * - Data, roll-off, Es/N0, samples per symbol
     - Lock time (symbols), small and large build
     - Hold margin
     - Acquisition margin
   * - QPSK, 0.05, 10 dB, 4
     - 2,051 and 2,059
     - 12.78 and 12.32
     - 4.78 and 4.68
   * - QPSK, 0.20, 10 dB, 2.13
     - 2,055 and 2,079
     - 14.86 and 14.75
     - 5.34 and 5.31
   * - QPSK, 0.35, 10 dB, 8
     - 2,049 and 2,051
     - 15.23 and 15.20
     - 5.31 and 5.31
   * - QPSK, 0.05, 13 dB, 4
     - 2,050 and 2,055
     - 9.08 and 11.34
     - 4.90 and 5.07
   * - 8PSK, 0.20, 10 dB, 3
     - 2,051 and 2,060
     - 13.04 and 12.29
     - 5.16 and 5.11
   * - 8PSK, 0.35, 10 dB, 4
     - 2,052 and 2,063
     - 12.60 and 12.21
     - 5.26 and 5.22
   * - 16APSK, 0.05, 16 dB, 2.13
     - 2,055 and 2,082
     - 12.37 and 6.99
     - 4.45 and 4.04
   * - 16APSK, 0.20, 10 dB, 4
     - 2,050 and 2,055
     - 9.97 and 10.00
     - 3.47 and 3.48
   * - 16APSK, 0.35, 10 dB, 3
     - 2,051 and 2,062
     - 10.64 and 10.60
     - 3.70 and 3.69
   * - 32APSK, 0.05, 20 dB, 4
     - 2,050 and 2,057
     - 9.60 and 10.22
     - 3.44 and 3.66
   * - 32APSK, 0.20, 10 dB, 8
     - 2,049 and 2,050
     - 6.95 and 6.85
     - 2.71 and 2.70
   * - 32APSK, 0.35, 10 dB, 2.13
     - 2,055 and 2,079
     - 6.38 and 5.96
     - 2.47 and 2.42
   * - 32APSK, 0.35, 10 dB, 4
     - 2,050 and 2,056
     - 7.02 and 7.05
     - 2.44 and 2.45
   * - 32APSK, 0.35, 20 dB, 4
     - 2,051 and 2,053
     - 9.06 and 9.08
     - 3.23 and 3.23
   * - Noise alone through the matched filter (roll-off 0.2, 2.13 samples per symbol), 512 and 511
       decisions
     - never locked
     - not applicable
     - ``LOCK_ON`` is 2.89 and 2.17 times the largest measure (8.0 and 10.6 in 1/256)

The largest measure on noise alone changes with the noise draw and with the loop gains, because the
loop wanders on noise alone and the measure follows it. In the four draws run while the lock settings
were chosen, with all gain offsets at zero, it lay between 8.2 and 10.7 (in 1/256). With the reset offsets
it is 8.0 and 10.6 in the draws of this test, so ``LOCK_ON`` keeps a margin of 2.17.

At roll-off 0.05 and Es/N0 of 10 dB the loop holds timing least well, for the reasons given under
Acquisition and tracking gains. These cases run in their own test with the same bounds and settings
(``make test``, ``str_lock_low_rolloff``).

.. list-table::
   :header-rows: 1

   * - Data, roll-off, Es/N0, samples per symbol
     - Lock time (symbols), small and large build
     - Hold margin
     - Acquisition margin
   * - 8PSK, 0.05, 10 dB, 3
     - 2,051 and 2,058
     - 12.94 and 13.28
     - 4.61 and 4.70
   * - 16APSK, 0.05, 10 dB, 2.13
     - 2,055 and 2,079
     - 9.53 and 9.26
     - 3.32 and 3.22
   * - 32APSK, 0.05, 10 dB, 4
     - 2,051 and 2,055
     - 5.80 and 5.88
     - 2.68 and 2.63
   * - 32APSK, 0.05, 10 dB, 2.13
     - 2,055 and 2,081
     - 6.65 and 6.35
     - 2.35 and 2.63

Every case holds lock in both builds with a margin of at least 2.35. The timing tests draw the sample
count of every input clock from a generator of their own, apart from the one that draws the symbols, the
noise, the sampling offset and ``PHASE_INIT``, so both builds see one waveform and differ only in how the
samples are packed into clocks.

With the earlier kick clamp of 1/8 strobe and ``ACQ_KI`` +3, both builds lost lock once on 32APSK at 2.13
samples per symbol, and the settled measure of the 32APSK case at 4 samples per symbol was 2.48 and 2.55
times ``LOCK_ON``. The clamp alone lifted the lowest measure after lock
of the 2.13 case from below zero to 1.9 and 2.1 times ``LOCK_ON``, and the acquisition gain brought it to
the figures above. The measure itself is unchanged. With all four offsets at zero the test failed in both
builds, and offsets that narrow the loop only once it is locked (``TRACK_KP`` 3 or 4 with ``TRACK_KI``
twice that, or ``TRACK_KI`` 4 to 6 alone) failed too, because the frequency error left by acquisition
exceeds the hold range of the narrower loop and the timing slides until the slow integrator catches up.

Erasures, reset and restart
---------------------------

Items with tagged taps never feed the detector or the lock sums, so a blanked burst or a dropout leaves the loop at
its last frequency and the NCO free-runs through it. The integrator keeps its value to the bit across a
burst, and timing is kept across a 2,000-sample burst at 3 samples per symbol (``make test``,
``str_events``).

``RESTART`` starts a new run without reset. The samples presented in the clock of the control strobe enter
the history but take no NCO step. The samples of the next clock are the first of the new run, stepped
from ``eta = PHASE_INIT * 2^14``, and the first strobe is on-time. Parity, the drop flag, the pending
slips and kick, the integrator, the monitor and the lock detector are cleared. Items already in the
pipeline still leave, so the old run can end on an on-time item without its midpoint. That item is the
last of its clock, and the clock of the strobe gives no item. The frame flywheel counts it as a frame
position, and the sequencer forms an erased symbol from it (sequencer design, Symbol repair and
quantization), so every frame keeps its length. Clearing the lock detector drops ``str_lock``, and frame
sync leaves lock at that fall, because the new run can start at any symbol offset from the old one and
nothing marks it (frame sync design, lock rules). Reset does the same with ``eta = 0`` and drops every item
in flight.

The input-idle flag comes from the matched filter (``mf_input_idle``), which passes it on behind its last
output sample before the stop. ``pkd_str`` carries it through 14 registers beside the item pipeline, gives
that copy to frame sync as ``str_input_idle`` and registers it once more (``str_idle_r``), so the flag
takes effect on the items in stream order, after the last item of the samples before the stop. While
``str_idle_r`` is high, ``str_lock`` is forced low and the lock detector is left alone. No item reaches
the detector during a stop, so its averages, span count and lock decision are kept, and a lock held at the
stop returns in the clock after the flag falls. Frame sync can then search on the first symbols after the resume, which is what brings relock after
an input stop within the 4-frame target. The timing loop sees the forced-low lock and takes its
acquisition gains and a cleared phase monitor for the stop, as it does outside lock. The input after a stop
is not assumed to continue the old one. A changed signal is rejected by frame sync's confirmation, and the
detector drops the lock at the end of the first span whose average falls below ``LOCK_OFF``.

Measured results
----------------

The tests run QPSK at Es/N0 of 30 dB through a raised-cosine pulse of roll-off 0.35 at an RMS of 8192,
with a random timing offset, a random initial phase and the settings in the table above. They check these
bounds, which are the specification's for this unit.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bound
     - Measured, both builds (``make test``, ``str_track``)
   * - Lock time, symbols after the first sample
     - 4,096
     - 2,049 to 2,082
   * - RMS timing error in 64-symbol blocks, from 1,024 symbols after lock
     - 0.02 symbol
     - 0.003 to 0.013 symbol
   * - On-time EVM over the same symbols
     - -25 dB
     - -28.6 to -31.1 dB
   * - Slips and lock losses while tracking
     - none
     - none

These hold at 2.13, 3, 4 and 8 samples per symbol with symbol-clock offsets of -100 and +100 ppm. The
lock time is set by the lock detector, whose first decision comes 2,048 used symbols after the run starts.
The largest timing error is at 3 samples per symbol, where the on-time and midpoint strobes sit half a sample
apart in fractional interval, so the interpolator's error enters the detector unequally and follows the
slowly drifting timing phase. At
exactly 2 samples per symbol with a clock offset of +100 or +500 ppm and Es/N0 of 15 dB, 14 to 28
symbols of about 12,850 are dropped, and every one of them is a marked skip.
