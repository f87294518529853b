Front end (``fe``)
^^^^^^^^^^^^^^^^^^

The configuration words belong to the FRONT commit group. The control words act in the clock after the
write. The loop states in the status words and load words use the formats of the front-end design
section. Offsets are from the block base ``0x0200``.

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
     - 0
     - ``CLIP_EN``
     - 1
     - RW
     - FRONT
     - Enable clip detection.
   * - ``0x000``
     - 1
     - ``IMP_EN``
     - 1
     - RW
     - FRONT
     - Enable impulse detection.
   * - ``0x000``
     - 2
     - ``DROP_EN``
     - 1
     - RW
     - FRONT
     - Enable dropout detection.
   * - ``0x000``
     - 3
     - ``BLANK_EN``
     - 1
     - RW
     - FRONT
     - Set tagged samples to zero. When 0 they pass unchanged and are still tagged.
   * - ``0x000``
     - 14:8
     - ``GUARD_PRE``
     - 32
     - RW
     - FRONT
     - Samples tagged before a detection, 0 to 64. Larger values act as 64. This is also the extra delay of
       the front end in samples.
   * - ``0x000``
     - 23:16
     - ``GUARD_POST``
     - 8
     - RW
     - FRONT
     - Samples tagged after a detection, 0 to 255.
   * - ``0x004``
     - 11:0
     - ``CLIP_LEVEL``
     - 2047
     - RW
     - FRONT
     - A component whose ADC code is at or beyond plus or minus this level is a clip.
   * - ``0x004``
     - 23:16
     - ``IMP_MULT``
     - ``0xA0``
     - RW
     - FRONT
     - Impulse threshold as a multiple of ``AGC_PWR``, unsigned with 4 fraction bits (reset 10.0).
   * - ``0x004``
     - 31:24
     - ``IDLE_TIMEOUT``
     - 16
     - RW
     - FRONT
     - Input-idle timeout in units of 64 clocks (input-idle timeout, below). 0 turns the timeout off. The
       timeout is armed only once a sample has arrived since reset, so a stop before the first sample
       declares nothing.
   * - ``0x008``
     - 23:0
     - ``DROP_LEVEL``
     - 512
     - RW
     - FRONT
     - A block of samples is a dropout when its power ``DROP_PWR`` is below this level, in ADC codes
       squared (dropout detection, below).
   * - ``0x008``
     - 27:24
     - ``DROP_SHIFT``
     - 4
     - RW
     - FRONT
     - Block length of the dropout detector, ``2^DROP_SHIFT`` samples. Values below 2 act as 2 and values
       above 6 as 6.
   * - ``0x00C``
     - 14:0
     - ``AGC_TARGET``
     - 1024
     - RW
     - FRONT
     - Target of the mean output power ``(I^2 + Q^2) / 65536``.
   * - ``0x00C``
     - 20:16
     - ``AGC_SHIFT``
     - 7
     - RW
     - FRONT
     - Step shift of the AGC gain loop, before loop scaling (below).
   * - ``0x00C``
     - 28:24
     - ``PWR_SHIFT``
     - 10
     - RW
     - FRONT
     - Averaging shift of ``AGC_PWR``, in clocks, before loop scaling.
   * - ``0x010``
     - 4:0
     - ``DC_SHIFT``
     - 12
     - RW
     - FRONT
     - Step shift of the DC loop, before loop scaling. The time constant is about
       ``2^(DC_SHIFT + DEC_STAGES)`` samples.
   * - ``0x010``
     - 12:8
     - ``IQ_SHIFT``
     - 11
     - RW
     - FRONT
     - Step shift of the IQ gain and phase loops, before loop scaling.
   * - ``0x010``
     - 31:16
     - ``RELEARN``
     - 6144
     - RW
     - FRONT
     - Length, in units of ``4 * 2^DEC_STAGES`` samples, that a run of clip and impulse tags must
       exceed before ``AGC_PWR`` relearns from tagged groups (AGC relearning, below). 0 turns
       relearning off.
   * - ``0x100``
     - 0
     - ``DC_FREEZE``
     - 0
     - RW
     - control
     - Stop the DC loop.
   * - ``0x100``
     - 1
     - ``IQ_FREEZE``
     - 0
     - RW
     - control
     - Stop the IQ gain and phase loops.
   * - ``0x100``
     - 2
     - ``AGC_FREEZE``
     - 0
     - RW
     - control
     - Stop the AGC gain and ``AGC_PWR``. The burst run and ``RELEARN_ACT`` go on.
   * - ``0x100``
     - 8
     - ``DC_LOAD``
     - 0
     - RW
     - control
     - A write with this bit set copies ``DC_I_VAL`` and ``DC_Q_VAL`` into the DC state.
   * - ``0x100``
     - 9
     - ``IQ_LOAD``
     - 0
     - RW
     - control
     - A write with this bit set copies ``IQ_GAIN_VAL`` and ``IQ_PHASE_VAL`` into the IQ state.
   * - ``0x100``
     - 10
     - ``AGC_LOAD``
     - 0
     - RW
     - control
     - A write with this bit set copies ``AGC_GAIN_VAL`` and ``AGC_PWR_VAL`` into the AGC state.
   * - ``0x104``
     - 31:0
     - ``DC_I_VAL``
     - 0
     - RW
     - control
     - Load value of ``DC_I``.
   * - ``0x108``
     - 31:0
     - ``DC_Q_VAL``
     - 0
     - RW
     - control
     - Load value of ``DC_Q``.
   * - ``0x10C``
     - 31:0
     - ``IQ_GAIN_VAL``
     - 0
     - RW
     - control
     - Load value of ``IQ_GAIN`` (1.0 is ``0x40000000``).
   * - ``0x110``
     - 31:0
     - ``IQ_PHASE_VAL``
     - 0
     - RW
     - control
     - Load value of ``IQ_PHASE``.
   * - ``0x114``
     - 31:0
     - ``AGC_GAIN_VAL``
     - 0
     - RW
     - control
     - Load value of ``AGC_GAIN`` (1.0 is ``0x01000000``).
   * - ``0x118``
     - 31:0
     - ``AGC_PWR_VAL``
     - 0
     - RW
     - control
     - Load value of ``AGC_PWR``.
   * - ``0x180``
     - 31:0
     - ``DC_I``
     - 0
     - RO
     - status
     - DC loop state, I.
   * - ``0x184``
     - 31:0
     - ``DC_Q``
     - 0
     - RO
     - status
     - DC loop state, Q.
   * - ``0x188``
     - 31:0
     - ``IQ_GAIN``
     - ``0x40000000``
     - RO
     - status
     - IQ gain state.
   * - ``0x18C``
     - 31:0
     - ``IQ_PHASE``
     - 0
     - RO
     - status
     - IQ phase state.
   * - ``0x190``
     - 31:0
     - ``AGC_GAIN``
     - ``0x01000000``
     - RO
     - status
     - AGC gain state.
   * - ``0x194``
     - 31:0
     - ``AGC_PWR``
     - ``0x04000000``
     - RO
     - status
     - AGC input power estimate.
   * - ``0x198``
     - 31:0
     - ``DROP_PWR``
     - 0
     - RO
     - status
     - Power of the latest whole block of the dropout detector, in ADC codes squared.
   * - ``0x19C``
     - 0
     - ``DROP_ACT``
     - 0
     - RO
     - status
     - The latest group was a dropout.
   * - ``0x19C``
     - 1
     - ``TAG_ACT``
     - 0
     - RO
     - status
     - The latest output group held a tagged sample.
   * - ``0x19C``
     - 2
     - ``RELEARN_ACT``
     - 0
     - RO
     - status
     - Relearning was active for the latest output group.

The front end drives four event counts to the statistics block. ``fe_evt_clip``, ``fe_evt_impulse`` and
``fe_evt_dropout`` are each the number of samples in a clock that start a run of detections of their kind.
``fe_evt_relearn`` is 1 in the clock after the first output group of each relearning episode. It feeds the
``AGC_RELEARN`` counter and raises the ``AGC_RELEARN`` interrupt.

Input-idle timeout
~~~~~~~~~~~~~~~~~~

The ADC cannot be stalled, so a clock without ``adc_valid`` means that the input has stopped. The front
end counts the clocks in a row in which ``adc_valid`` is low and drives ``fe_input_idle`` to the matched
filter and to the statistics block.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``fe_input_idle``
     - output, register
     - Set in the clock after ``adc_valid`` has been low for ``IDLE_TIMEOUT * 64`` consecutive clocks,
       cleared in the clock after ``adc_valid`` is high again. Always low while ``IDLE_TIMEOUT`` is 0,
       and from reset until the first clock with ``adc_valid`` high.

The count starts again at every clock with ``adc_valid`` high and at reset, and saturates, so a stop of
any length beyond the timeout gives one rise. Reset also disarms the timeout until the next clock with
``adc_valid`` high, so an ADC that has not started after reset is not an idle input and raises no
``INPUT_IDLE`` event. The timeout in use is compared in every clock, so a FRONT
commit that lowers ``IDLE_TIMEOUT`` during a stop can raise the flag at once, and one that raises it above
the stop so far, or sets it to 0, clears the flag in the next clock. With the reset value the flag rises
1,024 clocks into a stop (3.2 us).

Each rise counts once in ``INPUT_IDLE`` and sets the ``INPUT_IDLE`` interrupt. The rest of the chain
treats the input as lost only once the items of the samples that arrived before the stop have passed,
so that those samples are still delivered. The matched filter passes the flag on behind its last output
sample of the blocks completed before the stop (``mf_input_idle``, input-idle flag in the matched filter
section), and timing recovery carries it beside its items (``str_input_idle``). From that point:

* timing recovery forces ``str_lock`` low, which raises the ``TIMING_LOST`` interrupt when it was high,
  and leaves its lock detector, loop and NCO as they were, so a timing lock held at the stop returns
  16 clocks after ``fe_input_idle`` falls;
* frame sync declares loss of lock (frame sync section), which counts in ``FRAME_LOST`` and raises the
  ``FRAME_LOST`` interrupt as any loss of lock does;
* the sequencer flushes as on any loss of lock, so the open frame is completed with erased slots to the
  LLR count of its mode and ends with ``tlast``, and its descriptor entry and page are released, although
  no item arrives after the input stopped.

``fe_input_idle`` rises at least 64 clocks after the last ADC sample, which is longer than the front end
and the halfband stages take to pass a sample on, so no sample reaches the filter while the flag is high.

A stop shorter than the timeout declares nothing. The chain holds its state and goes on when samples
return, and frame sync keeps its flywheel position, because the stream only pauses. After a longer stop the
block reacquires as after any loss of lock. Samples that were held in the decimation and filter buffers
when the input stopped leave after it resumes and carry no lock. Frame lock and valid LLRs must return
within 4 frames of clean input, which means that the first frame delivered without erasure starts within
4 frame lengths of the first clean ADC sample (the first sample after the resume, or after the end of a
dropout or clipping burst).

Which symbols of the frame open at the stop leave computed, and from which symbol on they leave erased,
follows from the samples held at the stop and the batch size, as the chain latency section gives it.

Loop scaling
~~~~~~~~~~~~

The front end runs at the ADC rate, ahead of the halfband stages, so a loop time constant that is fixed
in ADC samples gets shorter in symbols as the symbol rate falls. At the reset shifts and 16 or more ADC
samples per symbol, the DC and IQ loops and the AGC would then follow 16APSK and 32APSK modulation. The
front end therefore scales its loops by ``DEC_STAGES``, the active stage count of the decimation block
(values above 4 act as 4). Every stage in use adds one to ``DC_SHIFT``, ``IQ_SHIFT``, ``AGC_SHIFT`` and
``PWR_SHIFT`` and doubles the relearn length, so the fields count samples at the filter input rather than
at the ADC.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value in use
   * - DC, IQ, AGC and ``AGC_PWR`` shifts
     - field + ``DEC_STAGES``
   * - Relearn length (burst run that must be exceeded)
     - ``4 * RELEARN * 2^DEC_STAGES`` samples
   * - Dropout reference shift
     - ``DC_SHIFT + DEC_STAGES + 2 - log2(LANES)``

Everywhere in the front-end design section and below, a shift stands for the value in use and
``4 * RELEARN`` for the relearn length. With ``DEC_STAGES`` at 0 the fields have their plain meaning. The
dropout blocks, the guards and the clip, impulse and dropout levels are not scaled. ``DEC_STAGES`` and the
front-end fields are in the FRONT commit group, so one commit changes them together, and the values in use
follow a commit within two clocks.

When you choose the fewest stages that bring the filter input to 8 or fewer samples per symbol, the reset
fields give the same loop time constants in symbols at every rate: at least 512 symbols for the DC loop
and the AGC gain, 4,096 for the IQ gain loop and 8,192 for the IQ phase loop. The reset relearn length
then exceeds a 2,000-symbol burst plus both guards at every rate, and the 40,960-sample terms of the AGC
bounds below scale by ``2^DEC_STAGES`` (``fe_agc_step`` measures them at ``DEC_STAGES`` 0 only).

On 16APSK and 32APSK at 16 to 128 ADC samples per symbol, with those stages, the reset fields, 400 ADC
codes complex RMS, 30 dB Es/N0 and a carrier offset of 0.01 cycles per symbol, the loop states must wander
by no more than the limits below (RMS over 4,096 times ``2^DEC_STAGES`` samples, from loaded settled
states). The values in parentheses are from the same input at 128 samples per symbol with ``DEC_STAGES``
at 0, which leaves the loops unscaled.

.. list-table::
   :header-rows: 1

   * - State
     - Limit
     - Measured, small and large build (``fe_rates``)
   * - ``DC_I``, ``DC_Q`` (RMS of both, against the signal RMS)
     - 0.04
     - 0.021 to 0.026 (0.057 at ``DEC_STAGES`` 0)
   * - ``IQ_GAIN`` (relative) and ``IQ_PHASE`` (radians)
     - 0.006
     - 0.0010 to 0.0026 (0.017 and 0.010 at ``DEC_STAGES`` 0)
   * - ``AGC_GAIN`` (relative)
     - 0.015
     - 0.0016 to 0.0095

The carrier offset keeps the unique word, header and pilots from adding a fixed offset. With no carrier
offset, these real-valued BPSK and pilot symbols have a nonzero mean and unequal I and Q power, which the
DC and IQ loops remove as if they were impairments, whatever the rate. The frame sync unit can hold both
loops over these symbols once it is locked (``REF_HOLD`` and the front-end loop hold in the frame sync
section). The front end sends the frame sync unit the count of groups that have passed its loop stage
(``fe_ref_grp``), and the unit returns a decision for each group by its number, so the hold follows the
samples themselves. A held group gives no DC or IQ update, as a tagged group does, but it is not tagged or blanked,
and the AGC gain and ``AGC_PWR`` take their usual updates from it. The ``DC_FREEZE``, ``IQ_FREEZE`` and
load rules are unchanged by the hold.

Dropout detection
~~~~~~~~~~~~~~~~~

The dropout detector measures the power of the ADC codes around a slow copy of the DC estimate, block by
block. Block ``k`` holds samples ``B*k`` to ``B*k + B - 1`` with ``B = 2^DROP_SHIFT`` (16 at reset),
numbered as in the front-end design section, and its power is

``P_k = (sum over the block of (a_i - r_i)^2 + (a_q - r_q)^2) >> DROP_SHIFT``

in ADC codes squared, where ``a`` are the ADC codes and ``r = REF[31:20]`` is the reference below. Block
``k`` is a dropout when ``P_k < DROP_LEVEL``, and that decision applies to every sample of block ``k + 1``.
Before the first whole block after reset no sample is a dropout. ``DROP_PWR`` shows the power of the latest
whole block, whatever ``DROP_EN``. A change of ``DROP_SHIFT`` starts a new block at the next valid group.

The reference ``REF`` (one 32-bit register per component, not visible in the status words) is 0 after
reset, and a write with ``DC_LOAD`` sets it to ``DC_I_VAL`` and ``DC_Q_VAL`` with their low 16 bits cleared.
After every valid group that is not a dropout it steps toward the DC state,
``REF += (d * 2^16 - REF) >> (DC_SHIFT + 2 - log2(LANES))`` with ``d`` the applied DC value, and it holds
during dropouts. It follows the DC loop four times more slowly, so its jitter is about 7 dB below that of
the DC state. With the DC loop frozen, ``REF[31:20]`` is the applied DC value divided by 16 (rounded down).

A dropout is an input whose codes stay within about ``sqrt(DROP_LEVEL)`` (22 at reset) of the reference,
such as code 0 when the input has no DC offset, or the ADC's offset itself when the signal is lost and the
offset remains. An offset counts only once the DC loop and the reference have settled on it, which takes
about ``5 * (2^DC_SHIFT + 2^(DC_SHIFT+2))`` samples (100,000 at reset and ``DEC_STAGES`` 0, the shifts
being the values in use) after reset or a DC load. Until then the detector cannot tell a dropout at the
offset from a steady stretch of signal at that level, because the DC estimate is its only knowledge of
the offset. The raw codes would miss every dropout at an offset beyond ``sqrt(DROP_LEVEL)``, and a block
variance would fire on pilot blocks. If you know the offset, load it with ``DC_LOAD``, which sets the
reference at once.

A dropout that starts at sample ``s`` and lasts at least ``2B - 1`` samples contains a whole block, so
detection starts no later than sample ``s + 2B - 1``. Shorter dropouts can go undetected, and dropouts of
fewer than ``B`` samples always do. Because ``GUARD_PRE`` tags the samples before a detection, every
sample of such a dropout is tagged when ``GUARD_PRE >= 2B - 1``. The reset values (``B`` = 16,
``GUARD_PRE`` = 32) meet this. When the traffic after the dropout is above the level again, detection ends
within ``2B`` samples of the last dropout sample, and the tag ``GUARD_POST`` samples later.

Two levels limit the detector. Traffic is tagged when one of its blocks falls below ``DROP_LEVEL``, which
sets the lowest level you can receive. For 32APSK a block can hold only inner-ring symbols, and on the
demapper's reset rings that ring lies 12.3 dB below the mean power, so at 128 codes such a block still has
a power of about 970. A dropout is missed when the reference jitter left by the traffic before it exceeds
``DROP_LEVEL``. This jitter grows with the traffic level and with the samples per symbol at the filter
input, and loop scaling keeps it from growing with the halfband stages. The reset values meet the bounds
below at the top symbol rate of each build (2.133 samples per symbol).

.. list-table::
   :header-rows: 1

   * - Quantity, reset settings
     - Bound
     - Measured, small and large build (``fe_dropout``)
   * - Lowest traffic level that is never tagged (32APSK, complex RMS)
     - 128 ADC codes
     - no tag in 120,000 samples, lowest ``DROP_PWR`` 2,815
   * - Highest traffic level before a dropout that is still tagged from its first sample (complex RMS)
     - 800 ADC codes
     - every sample tagged, ``DROP_PWR`` in the dropout at most 20
   * - Detection delay from the first dropout sample
     - at most 31 samples (``2B - 1``)
     - 31 samples, for a dropout of 31 samples that starts one sample into a block
   * - Tag after the last dropout sample
     - at most 40 samples (``2B + GUARD_POST``)
     - at most 24 samples

The blocks are not scaled, so at 64 or more ADC samples per symbol a block of 16 samples spans a small
part of a symbol and can fall into a low point of the waveform between symbols. On 32APSK at 128 ADC
samples per symbol and 128 codes, 18 of 82,432 blocks of the waveform model fall below the reset level,
which would tag traffic (a count on the model waveform, not a test of the block). At such rates, keep the
traffic above the floor with margin or raise ``DROP_SHIFT``, and keep ``GUARD_PRE >= 2^(DROP_SHIFT+1) - 1``.
The guard covers ``DROP_SHIFT`` up to 5.

AGC relearning
~~~~~~~~~~~~~~

The loops hold on tagged groups, so a lasting rise in input level would otherwise read as one endless
impulse and the AGC would never follow it. The front end therefore counts how long clip and impulse tags
last and lets ``AGC_PWR`` relearn once the run is longer than any burst it is meant to ride out.

An output sample is burst-tagged when a clip or impulse detection lies in its guard window, with the same
window rule as the tag (``n - GUARD_POST <= m <= n + GUARD_PRE``). Dropout detections and fill do not
burst-tag a sample. The burst run ``R`` is the number of consecutive burst-tagged output samples up to and
including the newest sample of the group, counted across invalid clocks, and it is 0 when that sample is
not burst-tagged. ``R`` saturates at 8,388,607. Relearning is active for a valid output group when
``RELEARN`` is not 0 and ``R > 4 * RELEARN``. In such a group ``AGC_PWR`` takes its usual update from the lane mean of
``p`` of the delayed (unblanked) group even though the group is tagged, unless ``AGC_FREEZE`` is set. The
AGC gain, the DC and IQ loops and every downstream loop still hold on the group, and the samples stay
tagged and blanked. Relearning stops at the first group whose newest sample is not burst-tagged, which
normally follows within a few hundred samples, once ``AGC_PWR`` has risen so far that the new level is no
longer an impulse. From then on the loops update as usual.

The reset value of 6,144 (24,576 samples at ``DEC_STAGES`` 0) exceeds the 2,000-symbol clipping burst of
the recovery target at up to 12 samples per symbol at the filter input (16,000 samples at 8 samples per
symbol, plus both guards), so such a burst, and every shorter one, never relearns. Loop scaling doubles
the length with every halfband stage, so the reset value covers every rate when the filter input has 8 or
fewer samples per symbol. A lasting clip (an input level beyond ``CLIP_LEVEL``) stays tagged after
relearning, because clipping is decided on the ADC codes.

A lasting fall in level raises no tags while the level stays above the dropout threshold, and the AGC
follows it with its own time constant. A level whose block power falls below ``DROP_LEVEL`` is a
dropout, whatever its duration. Dropouts never relearn and the AGC holds through them, so you must set
``DROP_LEVEL`` below the lowest level you want to receive.

With the reset settings (``AGC_SHIFT`` 7, ``AGC_TARGET`` 1024, ``PWR_SHIFT`` 10, ``IMP_MULT`` 10.0,
guards 32 and 8), the AGC time constant is 4,096 samples, and after a lasting step of 20 dB in either
direction that stays below ``CLIP_LEVEL`` and above ``DROP_LEVEL``, the mean output power over 4,096
untagged samples must be within 10% of ``AGC_TARGET`` no later than these bounds after the step.
Timing and frame lock do not wait for the AGC. Frames delivered while it settles, after reset or a
lasting level step, are demodulated at the level reached, with a lower signal-to-noise ratio than at
``AGC_TARGET``.

.. list-table::
   :header-rows: 1

   * - Step
     - Bound after the step
     - Relearn events
   * - Rise by 20 dB
     - ``4 * RELEARN`` + 40,960 samples
     - exactly 1, in the first group with ``R > 4 * RELEARN``
   * - Fall by 20 dB
     - 40,960 samples
     - none
   * - Clip or impulse burst of at most ``4 * RELEARN - GUARD_PRE - GUARD_POST`` samples
     - gain and ``AGC_PWR`` held through the burst
     - none

AGC gain limits
~~~~~~~~~~~~~~~

The AGC gain saturates at ``0xFFFFFFFF`` at the top and never falls below ``AGC_GAIN_MIN`` =
``0x00040000`` (an applied gain ``k_a`` of 4, or 1/64). An update whose result lies below
``AGC_GAIN_MIN`` sets the gain to ``AGC_GAIN_MIN``. The step is proportional to ``k_a``, so a gain with
``k_a`` at 0 could never move again, and a hot input at a short shift would lock the AGC out until a load
or reset. From ``AGC_GAIN_MIN`` a group with no output power steps the gain up by
``(4 * LANES * AGC_TARGET) >> AGC_SHIFT``. This is at least 1 whenever
``LANES * AGC_TARGET >= 2^(AGC_SHIFT - 2)``, which at the reset target holds for every shift in use up
to 12 in the small build and 14 in the large build, and so for the reset ``AGC_SHIFT`` at every
``DEC_STAGES``.

The limit also bounds the gain for hot inputs. At ``AGC_GAIN_MIN`` a full-scale complex tone gives an
output power of 4, so a target below about 8 cannot be reached on an input near full scale. An
``AGC_LOAD`` can still set a lower gain, which holds while ``AGC_FREEZE`` is set and is raised to
``AGC_GAIN_MIN`` or above by the next update.

A full-scale burst is normally clipped or tagged as an impulse, so the gain holds through it. With
detection off, or after a burst below ``CLIP_LEVEL`` that outlasts the relearn length, the gain follows
the burst down, to ``AGC_GAIN_MIN`` at the shortest shifts, and returns at the AGC time constant when the
burst ends. After the end of such a burst, and after a fall to ``AGC_GAIN_MIN``, the mean output power
over 4,096 samples must be within 10% of ``AGC_TARGET`` no later than the bounds below, for a return to a
level of 100 ADC codes or more.

.. list-table::
   :header-rows: 1

   * - Case, detection off, return to a tone of 100 ADC codes
     - Bound after the end
     - Measured, small and large build (``fe_loop_sat``)
   * - Full-scale burst of 32,768 samples, reset AGC fields, ``DEC_STAGES`` 0
     - 40,960 samples
     - 36,864 samples
   * - Full-scale burst of 2,048 samples, ``AGC_SHIFT + DEC_STAGES`` 0
     - 5,120 samples
     - 4,096 samples (the first window), gain at ``AGC_GAIN_MIN`` for 7 clocks in the burst
   * - Gain at ``AGC_GAIN_MIN`` after a zero target, ``AGC_SHIFT + DEC_STAGES`` 0
     - 5,120 samples
     - 4,096 samples (the first window), gain above ``AGC_GAIN_MIN`` from the fourth clock
