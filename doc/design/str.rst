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
     - Configuration registers, the interpolator lanes, the label delay line, output registers, status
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
     - Farrow interpolator
   * - 15
     - Item on ``str_t2_*``

An item therefore leaves exactly 15 clocks after the clock of the newest sample it uses (``make test``,
``str_farrow``). Every multiplier has registers on its inputs and its output, every product is at most
16 x 16 bits, and no stage holds more than one 16 x 16 product or two adds. The interpolator's multiply
stages each form a 6 x 16 product of the high part beside their 16 x 16 product (Interpolator, below).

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

Every emitted on-time item takes one pending skip if there is one, otherwise one pending insert from the
phase monitor, and carries it as its slip code. Two drops in a row therefore mark two consecutive on-time
items. At exactly 2 samples per symbol the step sits at the strobe limit, so a fast symbol clock or loop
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

which is positive when the strobes are late. A symbol gives no error when any of the three items is
tagged, when ``o`` carries a skip code, when the three items do not all belong to the current run (after
reset or ``RESTART``), while ``OPEN_LOOP`` is set, and while an injected step and its hold run. The errors
of one clock are summed into ``E``.

Loop filter
-----------

``E`` drives a proportional phase kick and an integral frequency term, both scaled by shifts.

.. list-table::
   :header-rows: 1

   * - Term
     - Update, once per clock with an error
     - Units
   * - kick ``k``
     - ``k = clamp(floor(E * 2^8 / 2^KP_SHIFT), -2^27, 2^27 - 1)``, added to the pending kick ``K``
     - ``2^-30`` strobe
   * - integrator ``G``
     - ``G = clamp(G + floor(E * 2^16 / 2^KI_SHIFT), -2^35, 2^35 - 1)``
     - ``2^-38`` strobe per sample
   * - frequency ``F``
     - ``F = floor(G / 2^8)``, and ``W = clamp(STEP + F)``
     - ``2^-30`` strobe per sample

The pending kick is clamped to the same range as ``k``. Because the kick moves the phase once per symbol
error, the proportional gain per symbol does not depend on how many samples arrive per clock.

The loop has a fixed latency. The error of an on-time item that leaves in clock ``t`` changes the phase of
the samples presented from clock ``t + 6`` on, through the kick, and the step used for the samples
presented from clock ``t + 7`` on, through the integrator. Counted from the newest sample of the on-time
item, that is 21 and 22 clocks.

For on-time items of RMS magnitude ``A`` (LSB) and a raised-cosine pulse of roll-off 0.35, the detector
slope is close to ``1.05 * A^2`` per symbol of timing error. The proportional gain per symbol is then
``1.05 * A^2 * 2^(8 - KP_SHIFT) / 2^31`` and the integral gain per symbol is
``1.05 * A^2 * 2^(16 - KI_SHIFT) * s / 2^39``. For ``A = 8192`` the settings below give a loop noise
bandwidth of about 0.0025 of the symbol rate with a damping near 1, which leaves enough phase margin for
the loop latency at 2 symbols per clock.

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

``OPEN_LOOP`` holds ``G`` at zero and discards every error, so the NCO runs at ``STEP`` and the strobe
sequence follows from the NCO arithmetic alone. With ``OPEN_LOOP``, ``STEP = 0x4000_0000`` and
``MU_FORCE``, every input sample gives one item at the fixed interval ``MU_VALUE``, which is how you drive
the interpolator with a chosen ``mu``.

Phase monitor and slips
-----------------------

The monitor tracks the loop's phase against a slow second-order reference of its own. Per clock it adds
the phase that the loop applied beyond the reference frequency,

``x = c * (W - STEP - g / 2^16) + K``

to its phase ``theta``, subtracts ``theta / 2^MON_SHIFT`` (taken two clocks late) and adds
``theta * 2^16 / 2^(2*MON_SHIFT + 2)`` to its frequency ``g``. A constant clock offset is absorbed by
``g``, and a phase step shorter than a symbol decays away. When ``theta`` reaches ``+SLIP_THR / 64``
strobes the NCO has run a whole symbol ahead, an insert is counted and ``theta`` drops by one symbol (two
strobes). When it reaches ``-SLIP_THR / 64`` strobes a skip is counted and ``theta`` rises by one symbol.
The monitor runs only while ``str_lock`` is high. While unlocked, ``theta`` is zero and ``g`` follows the
loop frequency, so lock starts the monitor from the current state. A threshold between a half and a whole
symbol (the reset value is 0.75 symbol) keeps a half-symbol step, which the loop resolves either way, from
being counted.

``MON_SHIFT`` trades two errors. The reference must follow the loop's own frequency changes, or a
frequency transient after lock builds up phase in ``theta`` (about ``dW * sqrt(c) * 2^(MON_SHIFT+1)``
strobes for a step ``dW`` per sample at ``c`` samples per clock, so 0.5 strobe for 500 ppm at 2 samples per
symbol in the large build). It must also be slow against the slips it is meant to catch, which therefore
have to complete within a few hundred clocks. The monitor cannot tell a loop slip from a channel delay
change of a whole symbol that is that fast, and it reports both.

.. list-table::
   :header-rows: 1

   * - Slip code on an on-time item
     - Cause
     - Meaning downstream
   * - ``PKD_SLIP_SKIP``
     - NCO overrun drop, or monitor phase at ``-SLIP_THR``
     - One symbol is missing before this one
   * - ``PKD_SLIP_INSERT``
     - Monitor phase at ``+SLIP_THR``
     - This symbol is extra

``STEP_SKIP`` and ``STEP_INSERT`` inject a one-symbol timing step for test. The NCO phase then moves by
one symbol (``2^31``) in 32 equal parts over the next 32 clocks that carry samples, later (skip) or
earlier (insert), and the loop discards errors for those clocks and 64 clocks more, so it resumes at the
new stable point. The ramp is short against the monitor's reference at the reset ``MON_SHIFT`` of 8, so
the monitor sees nearly the whole symbol. The stream then really lacks or repeats a symbol, and the monitor marks it once
(``make test``, ``str_events``). A request while an injection runs is ignored.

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
zero. ``SPREAD_ON`` and ``SPREAD_MID`` read ``A_on`` and ``A_mid``. From the ``2^LOCK_AVG``-th span after
reset or ``RESTART`` on, every span closes with a lock decision, compared exactly:

* unlocked to locked when ``256 * (A_mid - A_on) >= LOCK_ON * A_mid``
* locked to unlocked when ``256 * (A_mid - A_on) < LOCK_OFF * A_mid``

``SPANS`` counts the decisions. Earlier spans only fill the averages, because a single span on noise
alone can come close to ``LOCK_ON``. ``SPREAD_ON`` and ``SPREAD_MID`` take their new values four clocks
after the clock in which the span closes, and ``SPANS`` and ``str_lock`` change together seven clocks
after that. Each sum and each average is below ``2^32``. The products are formed from the two 16-bit
halves of ``A_mid`` in four registered 16 x 8 multiplies. The error products are 16 x 16 bits because the
difference ``d`` is halved.

The reset values are ``LOCK_SPAN`` 8 (256 symbols), ``LOCK_AVG`` 3, ``LOCK_ON`` 24 (0.094) and
``LOCK_OFF`` 8 (0.031), so the first decision comes 2,048 used symbols after the run starts. After lock the
measure ``(A_mid - A_on) / A_mid`` is about 0.3 to 0.5 for QPSK and 8PSK at Es/N0 of 10 dB, and about
0.2 to 0.35 for 16APSK and 32APSK. On noise alone its mean is zero. The margins below are the
lowest measure after lock divided by ``LOCK_OFF`` (hold), the lowest measure from the ``2^LOCK_AVG``-th
decision after lock on divided by ``LOCK_ON`` (acquisition, once the average no longer holds spans from
before the loop settled), and for noise alone ``LOCK_ON`` divided by the largest measure. Every case runs
10,240 symbols of 512-symbol frames with a 64-symbol unique word, header runs of 3 and 16 pilots after
every 128 data symbols, with a clock offset of 100 ppm (``make test``, ``str_lock``). The bound for every
margin is 2, and the lock time bound is 4,096 symbols.

.. list-table::
   :header-rows: 1

   * - Data, roll-off, Es/N0, samples per symbol
     - Lock time (symbols), small and large build
     - Hold margin
     - Acquisition margin
   * - QPSK, 0.05, 10 dB, 4
     - 3,843 and 3,849
     - 4.79 and 4.92
     - 3.38 and 3.38
   * - QPSK, 0.20, 10 dB, 2.13
     - 2,055 and 2,081
     - 12.49 and 14.55
     - 4.85 and 4.85
   * - QPSK, 0.35, 10 dB, 8
     - 2,050 and 2,053
     - 15.12 and 15.61
     - 5.09 and 5.24
   * - QPSK, 0.05, 13 dB, 4
     - 2,050 and 2,055
     - 10.58 and 10.94
     - 3.53 and 4.59
   * - 8PSK, 0.20, 10 dB, 3
     - 2,052 and 2,057
     - 14.76 and 14.42
     - 4.99 and 5.05
   * - 8PSK, 0.35, 10 dB, 4
     - 2,052 and 2,063
     - 15.40 and 15.56
     - 5.13 and 5.27
   * - 16APSK, 0.05, 16 dB, 2.13
     - 2,055 and 2,079
     - 8.85 and 2.42
     - 3.74 and 2.69
   * - 16APSK, 0.20, 10 dB, 4
     - 2,050 and 2,057
     - 10.49 and 7.10
     - 3.50 and 3.23
   * - 16APSK, 0.35, 10 dB, 3
     - 2,053 and 2,060
     - 10.41 and 8.81
     - 3.56 and 3.27
   * - 32APSK, 0.05, 20 dB, 4
     - 2,051 and 2,567
     - 5.18 and 4.24
     - 2.64 and 2.59
   * - 32APSK, 0.20, 10 dB, 8
     - 2,049 and 2,051
     - 5.87 and 7.44
     - 2.35 and 2.48
   * - 32APSK, 0.35, 10 dB, 2.13
     - 2,055 and 2,080
     - 4.87 and 6.56
     - 2.10 and 2.40
   * - 32APSK, 0.35, 10 dB, 4
     - 2,050 and 2,058
     - 6.72 and 6.48
     - 2.24 and 2.16
   * - 32APSK, 0.35, 20 dB, 4
     - 2,050 and 2,056
     - 9.17 and 8.91
     - 3.06 and 2.97
   * - Noise alone through the matched filter (roll-off 0.2, 2.13 samples per symbol), 514 and 512
       decisions
     - never locked
     - not applicable
     - ``LOCK_ON`` is 1.85 and 1.91 times the largest measure (13.0 and 12.6 in 1/256)

At roll-off 0.05 and Es/N0 of 10 dB the Gardner loop itself holds timing poorly on 8PSK to 32APSK data,
because its detector slope falls with the roll-off while the self-noise of the ring changes does not. The
measure then sinks for several spans at a time, and on 32APSK it turns negative, which happens only when
the strobes sit near the midpoints, so the detector follows the loop out of lock. These cases are kept in
their own test as a known issue (``make test``, ``str_lock_low_rolloff``), with the same bounds and
settings.

.. list-table::
   :header-rows: 1

   * - Data, roll-off, Es/N0, samples per symbol
     - Lock time (symbols), small and large build
     - Hold margin
     - Acquisition margin
   * - 8PSK, 0.05, 10 dB, 3
     - 2,051 and 2,062
     - 5.69 and 6.41
     - 1.90 and 2.14
   * - 16APSK, 0.05, 10 dB, 2.13
     - 2,056 and 3,106
     - 8.53 and 4.11
     - 3.02 and 2.46
   * - 32APSK, 0.05, 10 dB, 4
     - 2,050 and 2,056
     - -1.08 and 1.79
     - 0.02 and 1.57, lock lost 2 and 0 times
   * - 32APSK, 0.05, 10 dB, 2.13
     - 2,055 and 4,905
     - -2.33 and 3.12
     - -0.78 and 1.98, lock lost 1 and 0 times

Erasures, reset and restart
---------------------------

Tagged items never feed the detector or the lock sums, so a blanked burst or a dropout leaves the loop at
its last frequency and the NCO free-runs through it. The integrator keeps its value to the bit across a
burst, and timing is kept across a 2,000-sample burst at 3 samples per symbol (``make test``,
``str_events``).

``RESTART`` starts a new run without reset. The samples presented in the clock of the control strobe enter
the history but take no NCO step. The samples of the next clock are the first of the new run, stepped
from ``eta = PHASE_INIT * 2^14``, and the first strobe is on-time. Parity, the drop flag, the pending
slips and kick, the integrator, the monitor and the lock detector are cleared. Items already in the
pipeline still leave, so the old run can end on an on-time item without its midpoint. Reset does the same
with ``eta = 0`` and drops every item in flight.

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
     - 0.003 to 0.016 symbol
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
exactly 2 samples per symbol with a clock offset of +100 or +500 ppm and Es/N0 of 15 dB, 16 to 35
symbols of about 14,000 are dropped, and every one of them is a marked skip.
