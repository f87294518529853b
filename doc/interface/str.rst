Timing recovery (``str``)
^^^^^^^^^^^^^^^^^^^^^^^^^

The configuration words belong to the FRONT commit group. A control bit acts when its word is written
with the bit set, and writing 0 does nothing, so the bits read back as last written but have no level
meaning. Number formats, the loop equations and the slip rules are in the timing-recovery design section.
Offsets are from the block base ``0x0800``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Name
     - Reset
     - Access
     - Group
     - Meaning
   * - ``0x000``
     - 31:0
     - ``STEP``
     - ``0x40000000``
     - RW
     - FRONT
     - Nominal NCO step in strobes (T/2) per input sample, unsigned with 30 fraction bits. Program
       ``round(2^31 / s)`` for ``s`` samples per symbol, 2 to 8.
   * - ``0x004``
     - 15:0
     - ``RECIP``
     - ``0x2000``
     - RW
     - FRONT
     - Reciprocal of ``STEP``, unsigned with 13 fraction bits, ``round(2^13 * s / 2)``. It scales
       the NCO phase into the fractional interval.
   * - ``0x004``
     - 20:16
     - ``KP_SHIFT``
     - 10
     - RW
     - FRONT
     - Proportional shift. Each clock's error sum moves the phase by ``E * 2^(8 - p)`` in units of
       ``2^-30`` strobe, where ``p`` is ``KP_SHIFT`` plus ``ACQ_KP`` or ``TRACK_KP``.
   * - ``0x004``
     - 25:21
     - ``KI_SHIFT``
     - 20
     - RW
     - FRONT
     - Integral shift. Each clock's error sum adds ``E * 2^(16 - i)`` to the integrator, in units of
       ``2^-38`` strobe per sample, where ``i`` is ``KI_SHIFT`` plus ``ACQ_KI`` or ``TRACK_KI``.
   * - ``0x004``
     - 26
     - ``OPEN_LOOP``
     - 0
     - RW
     - FRONT
     - Hold the integrator at zero and discard every timing error, so the NCO steps by ``STEP``
       alone.
   * - ``0x004``
     - 27
     - ``MU_FORCE``
     - 0
     - RW
     - FRONT
     - Give every strobe the fractional interval ``MU_VALUE`` instead of the one computed from the
       NCO phase.
   * - ``0x004``
     - 31:28
     - ``MON_SHIFT``
     - 8
     - RW
     - FRONT
     - Bandwidth shift of the phase monitor's reference. The reference time constant is about
       ``2^MON_SHIFT`` clocks.
   * - ``0x008``
     - 14:0
     - ``MU_VALUE``
     - 0
     - RW
     - FRONT
     - Forced fractional interval, unsigned with 15 fraction bits.
   * - ``0x008``
     - 19:16
     - ``LOCK_SPAN``
     - 8
     - RW
     - FRONT
     - The lock detector closes a span after every ``2^LOCK_SPAN`` on-time symbols it has used. Values
       below 4 act as 4.
   * - ``0x008``
     - 27:20
     - ``SLIP_THR``
     - 80
     - RW
     - FRONT
     - Phase monitor threshold for crossing back over the sector edge of the last slip, in 1/64
       strobe. The reset value is 1.25 strobes, so a swing of a quarter strobe on the edge counts no
       pair. Use 64 to 127, and values below 64 act as 64.
   * - ``0x008``
     - 30:28
     - ``LOCK_AVG``
     - 4
     - RW
     - FRONT
     - Averaging shift of the lock detector. Each span moves the averages by ``2^-LOCK_AVG`` of the
       way to the span's sums. Decisions start at the span in which the run has used 2,048 on-time
       symbols, whatever ``LOCK_AVG``.
   * - ``0x00C``
     - 7:0
     - ``LOCK_ON``
     - 23
     - RW
     - FRONT
     - Lock is gained when ``256 * (SPREAD_MID - SPREAD_ON) >= LOCK_ON * SPREAD_MID`` at a decision.
       When ``256 * (SPREAD_MID - SPREAD_ON) + LOCK_ON * SPREAD_MID <= 0`` and ``OPEN_LOOP`` is
       clear, the on-time and midpoint labels swap (one on-time strobe is dropped) and ``SPREAD_ON``
       and ``SPREAD_MID`` swap values. A span update that falls in the clock of the swap is applied
       to the swapped values.
   * - ``0x00C``
     - 15:8
     - ``LOCK_OFF``
     - 8
     - RW
     - FRONT
     - Lock is lost when ``256 * (SPREAD_MID - SPREAD_ON) < LOCK_OFF * SPREAD_MID`` at a decision.
   * - ``0x00C``
     - 31:16
     - ``PHASE_INIT``
     - 0
     - RW
     - FRONT
     - NCO phase after ``RESTART``, the top 16 bits of the 30-bit phase.
   * - ``0x010``
     - 3:0
     - ``ACQ_KP``
     - ``0xF`` (-1)
     - RW
     - FRONT
     - Signed offset added to ``KP_SHIFT`` while ``str_lock`` is low. A shift sum below zero acts as
       zero.
   * - ``0x010``
     - 7:4
     - ``ACQ_KI``
     - 1
     - RW
     - FRONT
     - Signed offset added to ``KI_SHIFT`` while ``str_lock`` is low.
   * - ``0x010``
     - 11:8
     - ``TRACK_KP``
     - 0
     - RW
     - FRONT
     - Signed offset added to ``KP_SHIFT`` while ``str_lock`` is high.
   * - ``0x010``
     - 15:12
     - ``TRACK_KI``
     - 2
     - RW
     - FRONT
     - Signed offset added to ``KI_SHIFT`` while ``str_lock`` is high. The shifts in use change in the
       clock after ``str_lock``.
   * - ``0x010``
     - 23:16
     - ``ERASE_THR``
     - 48
     - RW
     - FRONT
     - Timing erasure threshold in 1/256 strobe. While ``str_lock`` is high, every item of an NCO
       clock whose phase monitor magnitude is at or above ``ERASE_THR / 256`` strobe leaves with its
       erasure tag set. 0 turns the timing erasure off.
   * - ``0x100``
     - 0
     - ``RESTART``
     - 0
     - RW
     - control
     - Writing 1 starts a new acquisition. The loop state, parity, pending slips and lock are
       cleared and the NCO phase is loaded from ``PHASE_INIT``.
   * - ``0x100``
     - 1
     - ``STEP_SKIP``
     - 0
     - RW
     - control
     - Writing 1 injects a one-symbol timing step that makes the stream lack one symbol. The phase
       monitor marks it with a skip while locked.
   * - ``0x100``
     - 2
     - ``STEP_INSERT``
     - 0
     - RW
     - control
     - Writing 1 injects a one-symbol timing step that makes the stream repeat one symbol. The phase
       monitor marks it with an insert while locked.
   * - ``0x180``
     - 31:0
     - ``FREQ``
     - 0
     - RO
     - status
     - Loop frequency ``F`` relative to ``STEP``, signed, in ``2^-30`` strobe per sample.
   * - ``0x184``
     - 31:0
     - ``STEP_NOW``
     - ``0x40000000``
     - RO
     - status
     - Step ``W`` in use, ``STEP + FREQ`` clamped to ``0x0C000000`` to ``0x6FFFFFFF``. It
       reads ``0x0C000000`` for the first two clocks after reset.
   * - ``0x188``
     - 31:0
     - ``SPREAD_ON``
     - 0
     - RO
     - status
     - Average of the timing error magnitude at the on-time phase, updated at every span and
       swapped with the labels.
   * - ``0x18C``
     - 31:0
     - ``SPREAD_MID``
     - 0
     - RO
     - status
     - Average of the timing error magnitude at the midpoint phase, updated at every span and
       swapped with the labels.
   * - ``0x190``
     - 0
     - ``LOCK``
     - 0
     - RO
     - status
     - Timing lock, the level of ``str_lock``.
   * - ``0x190``
     - 15:8
     - ``SPANS``
     - 0
     - RO
     - status
     - Number of lock decisions taken since reset or ``RESTART``, modulo 256.
   * - ``0x190``
     - 31:16
     - ``MONITOR``
     - 0
     - RO
     - status
     - Phase monitor ``theta`` in strobes, signed with 12 fraction bits.
   * - ``0x194``
     - 31:0
     - ``ERROR``
     - 0
     - RO
     - status
     - Timing error sum ``E`` of the last clock that had one, bits 35 to 4 of the 36-bit sum.

Reading ``RESTART``, ``STEP_SKIP`` or ``STEP_INSERT`` returns the last value written. The control
strobe takes effect in the clock after it reaches the unit, and the samples presented in the clock of the
strobe take no NCO step.

A ``RESTART`` clears the lock detector, so ``str_lock`` falls and frame sync leaves lock (frame sync
section, loss of lock when timing lock falls). The old run ends with the samples presented before the
clock of the strobe. When its last strobe is on-time, the symbol of that strobe has no midpoint sample,
and it forms an erased symbol at its own frame position.

For a ``STEP_SKIP`` or ``STEP_INSERT`` write that issues in clock ``t``, the strobe reaches the unit in
clock ``t + 3`` and the ramp of the injected step starts on the samples at the unit's input in clock
``t + 4``. The mark falls on the symbol whose on-time strobe first lies more than half a symbol from the
old timing, which is the strobe half way through the ramp (4 samples into an 8-sample ramp, 32 into a
64-sample one), within the mark placement bound of the timing-recovery design section. At the ADC this is
the symbol whose centre arrived a fixed number of clocks before ``t + 3``, because the samples at the
unit's input trail the ADC by the latency of the front end, decimation and filter (see the chain latency
section).

.. list-table:: Injected steps at 2.13 ADC samples per symbol and ``DEC_STAGES`` 0
   :header-rows: 1

   * - Build, step
     - Ramp, samples
     - Centre of the marked symbol at the ADC, clocks before ``t + 3``
     - Marked item leaves timing recovery, clocks after ``t + 3``
   * - large, skip
     - 8
     - 209
     - 17
   * - large, insert
     - 64
     - 203
     - 24
   * - small, skip
     - 8
     - 616
     - 19
   * - small, insert
     - 64
     - 587
     - 50

The figures were measured in ``make test`` (``top_latency``, case ``flow``), which allows each figure
2 clocks either way, about the width of one symbol at this rate. At other rates the ramp length follows
``STEP`` as the design section gives it, and the centre figure moves by the change in the chain latency
and in half the ramp.

The T/2 stream leaves 15 clocks after the newest input sample it uses. Lock, on-time and midpoint labels
and slip codes follow the rules of the design section. An item's erasure tag is set when any of its
four taps is tagged or the timing erasure (``ERASE_THR``) marks its clock. Only the tags of the taps keep
an item from the timing loop and the lock detector. ``str_lock`` is a level that changes only at a lock
decision, which is taken at the end of a span, at a ``RESTART``, which clears it, and while the
input-idle flag is high, which forces it low. The detector keeps its averages and its decision over an
idle input, so a lock held at the stop returns as soon as the flag falls.

The unit takes the input-idle flag from the matched filter (``mf_input_idle``), which passes it on behind
its last output sample before the stop, and delays it as far as its items, so that the flag follows the
last item of those samples. ``str_input_idle`` is ``mf_input_idle`` 14 clocks later and goes to frame
sync, and ``str_lock`` is forced low in every clock that follows a clock with ``str_input_idle`` high,
15 clocks after ``mf_input_idle``. An item leaves 15 clocks after the newest filter output sample it
uses, so the items sent while the lock is forced low are those whose newest sample left the filter while
``mf_input_idle`` was high.

At the reset loop settings and Es/N0 of 10 dB and above, the unit supports a symbol-clock offset
between the input and ``STEP`` of up to 100 ppm of either sign at every roll-off from 0.05, and up to
500 ppm of either sign at roll-offs of 0.2 and above. Within these ranges it locks within 4,096 symbols
and neither loses lock nor marks a slip while tracking. Larger offsets are outside the specification.

The unit drives two event counts to the statistics block, ``str_evt_skip`` and ``str_evt_insert``. Each is
the number of items in the clock's T/2 output that carry the skip or the insert code, and it is given in
the same clock as those items.
