Front end
=========

The front end takes one group of ``LANES`` ADC samples in every clock with ``adc_valid`` high and gives
one group of ``LANES`` 16-bit samples on ``fe_smp_*`` for each of them. It removes DC, corrects IQ gain
and phase, detects clipping, impulses and dropouts, and applies the AGC gain. Samples near a detection are
blanked to zero and tagged. The count ``fe_smp_cnt`` is always 0 or ``LANES``, never a partial group.

Samples are numbered in stream order from reset, ``n = LANES*g + l`` for lane ``l`` of the ``g``-th valid
group. In the equations below ``sat16(v)`` clamps ``v`` to -32768..32767, ``v >> k`` is an arithmetic
shift right (a floor division by ``2^k``), and a bracketed range ``S[31:16]`` selects bits of a register.
Every loop state is a 32-bit register, and the value applied to the samples is its upper 16 bits.

Datapath
--------

Sample arithmetic
~~~~~~~~~~~~~~~~~

For each sample ``(a_i, a_q)`` (12-bit ADC codes) the front end computes, in this order:

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Applied state
   * - DC removal
     - ``e_i = sat16(16*a_i - d_i)``, ``e_q = sat16(16*a_q - d_q)``
     - ``d_i = DC_I[31:16]``, ``d_q = DC_Q[31:16]`` (signed)
   * - IQ correction
     - ``y_i = e_i``, ``y_q = sat16((k_g*e_q + k_p*e_i) >> 14)``
     - ``k_g = IQ_GAIN[31:16]``, ``k_p = IQ_PHASE[31:16]`` (signed, 1.0 = 16384)
   * - Delay
     - ``y`` of sample ``n - GUARD_PRE`` is taken out of the guard delay line
     -
   * - AGC
     - ``z_i = sat16((y_i*k_a) >> 8)``, ``z_q = sat16((y_q*k_a) >> 8)``
     - ``k_a = AGC_GAIN[31:16]`` (unsigned, 1.0 = 256)
   * - Blanking
     - ``fe_smp = 0`` when the sample is tagged and ``BLANK_EN`` is 1, otherwise ``z``
     -

With the reset state (no DC, ``k_g`` = 1.0, ``k_p`` = 0, ``k_a`` = 1.0) a full-scale ADC code maps to
full scale on ``fe_smp``, because 16 times a 12-bit code fills the 16-bit range.

Output scaling
~~~~~~~~~~~~~~

The AGC drives the mean output power ``(z_i^2 + z_q^2) / 65536`` to ``AGC_TARGET``. The reset target of
1024 puts the mean output power 12 dB below a full-scale complex tone, so the complex RMS is 8192 and each
component has an RMS of about 5790. That leaves about 15 dB of headroom per component for the peaks of
APSK, noise and the matched-filter gain. You can raise the target up to 32767, which is full scale.

Detection
~~~~~~~~~

Detection works on the input side of the delay line, on each sample ``n`` in stream order.

.. list-table::
   :header-rows: 1

   * - Event
     - Sample ``n`` is detected when
   * - Clip
     - ``CLIP_EN`` is 1 and ``a_i >= CLIP_LEVEL``, ``a_i <= -CLIP_LEVEL``, ``a_q >= CLIP_LEVEL`` or
       ``a_q <= -CLIP_LEVEL`` (raw ADC codes).
   * - Impulse
     - ``IMP_EN`` is 1 and ``p_n > T_imp``, where ``p_n = y_i^2 + y_q^2`` (32-bit unsigned, before the AGC)
       and ``T_imp = (AGC_PWR * IMP_MULT) >> 4``. ``IMP_MULT`` is unsigned with 4 fraction bits.
   * - Dropout
     - ``DROP_EN`` is 1 and the previous whole block of ``2^DROP_SHIFT`` samples had a power below
       ``DROP_LEVEL`` (the dropout detection rule of the front-end interface section). Every sample of a
       group gets the same dropout decision.

The dropout detector works on the raw ADC codes, not on ``y``, because the DC loop jitters by up to about
15 codes at a complex RMS of 400. On a zero input that jitter alone would hold ``y`` above any useful
level. The detector subtracts its own reference ``REF``, which follows the DC state four times more
slowly and holds while a dropout is detected. Its shift is registered from ``DC_SHIFT`` and the stage count,
so a FRONT commit reaches it within two clocks, like the loop shifts. A block power rather than a block variance is used,
because a pilot block or a run of equal symbols is nearly constant for many samples and would read as a
dropout. The blocks have a fixed length, so the detection delay is bounded at ``2B - 1`` samples whatever
the level, and the reset ``GUARD_PRE`` of 32 covers it.

``T_imp`` is computed from ``AGC_PWR`` and ``IMP_MULT`` as held two clocks earlier, because both factors are
registered before the product. With the AGC frozen it is a constant.

Guards, tags and blanking
~~~~~~~~~~~~~~~~~~~~~~~~~

Output sample ``n`` is tagged when a detection of any enabled kind lies at a sample ``m`` with
``n - GUARD_POST <= m <= n + GUARD_PRE``. ``GUARD_PRE`` is 0 to 64 (larger values act as 64) and
``GUARD_POST`` is 0 to 255. To see ``GUARD_PRE`` samples ahead, the front end delays the samples by
exactly ``GUARD_PRE`` samples, so output group ``g`` carries samples ``LANES*g - GUARD_PRE`` to
``LANES*g - GUARD_PRE + LANES - 1``. The delay line holds 64 samples and advances only on valid groups.

Output samples with ``n < 0`` (the first ``GUARD_PRE`` samples after reset) are fill. They are zero and
tagged. When ``GUARD_PRE`` changes, the delay jumps by the difference. The front end then treats the
output as fill again: the group in the clock of the change and the next ``GUARD_PRE`` output samples are
tagged, and their values are whatever the delay line held.

A tagged sample is set to zero when ``BLANK_EN`` is 1 and passes unchanged when it is 0. The tag always
leaves on ``fe_smp_tag``.

Event counts
~~~~~~~~~~~~

An event is the start of a run of detections of one kind. Sample ``n`` counts as a clip event when it is a
clip detection and sample ``n - 1`` is not, and likewise for impulses and dropouts. The first sample after
reset counts when it is detected. ``fe_evt_clip``, ``fe_evt_impulse`` and ``fe_evt_dropout`` give the
number of such samples in the group, so each is at most ``LANES``, and a dropout event is at most one per
group. A disabled kind gives no detections and no events.

Loops
-----

Every loop makes at most one update per clock, from the output side of the delay line, so it sees the tag
of the sample including the guard before the event. A clock updates the loops only when its group is
valid and none of its ``LANES`` samples is tagged. The sums run over the lanes of that group. The DC and
IQ loops also skip a group that meets the reference hold, described below. A set
``*_FREEZE`` bit stops the loop's updates. Writing control word 0 with a ``*_LOAD`` bit set copies the
load words into the loop's state in the next clock, and a load takes precedence over an update in the
same clock. Every state saturates at the limits of its format rather than wrapping.
The shifts in the table are the values in use, each the field plus the halfband stage count (the loop
scaling rule of the front-end interface section). The front end registers the stage count from
``reg_dec_stages``, clamped to 4, and from it registers the four shifts in use and the relearn length, so
a FRONT commit reaches the loops within two clocks.

.. list-table::
   :header-rows: 1

   * - State
     - Format
     - Update per clock
   * - ``DC_I``, ``DC_Q``
     - signed, 16 fraction bits below the applied ``d``
     - ``DC_I += (sum y_i * 2^16) >> DC_SHIFT``, ``DC_Q += (sum y_q * 2^16) >> DC_SHIFT``
   * - ``IQ_PHASE``
     - signed, 1.0 = ``2^30``
     - ``IQ_PHASE -= (sum z_i*z_q) >> IQ_SHIFT``
   * - ``IQ_GAIN``
     - signed, 1.0 = ``2^30``
     - ``IQ_GAIN -= (sum (z_q^2 - z_i^2)) >> IQ_SHIFT``
   * - ``AGC_GAIN``
     - unsigned, 1.0 = ``2^24``
     - ``AGC_GAIN += (k_a * sum (AGC_TARGET - ((z_i^2 + z_q^2) >> 16))) >> AGC_SHIFT``
   * - ``AGC_PWR``
     - unsigned, units of ``p_n``
     - ``AGC_PWR += (M_d - AGC_PWR) >> PWR_SHIFT``, ``M_d`` the lane mean of ``p`` of the delayed group

The DC loop uses ``y``, which has no AGC gain, so its time constant is about ``2^DC_SHIFT`` samples
whatever the level. It drives the mean of ``y`` to zero, and because ``k_g`` is positive and ``k_p``
small that also drives the mean of ``e`` to zero. The IQ loop uses ``z``, so its speed is set by the
AGC target rather than the input level. At the reset target its phase time constant is about
``2^(IQ_SHIFT+5)`` samples. The AGC time constant is about ``2^(AGC_SHIFT+16) / (2*AGC_TARGET)`` samples,
which is 4,096 samples at the reset values.

``AGC_PWR`` is the AGC's power estimate on its input and the reference for impulse detection. It holds on
tagged clocks like every loop, except while relearning is active (the AGC relearning rule of the front-end
interface section). The guard stage keeps a second run counter that sees only clip and impulse
detections and gives a burst tag per lane beside the tag. The loop stage counts burst-tagged samples in a
23-bit saturating register that adds ``LANES`` for a fully burst-tagged group and otherwise restarts at the
number of trailing burst-tagged lanes. Relearning is the compare of that register with the relearn length in
``s11``, where it joins the ``AGC_PWR`` update qualifier, and its first group gives ``fe_evt_relearn``
one clock later.

Reference hold
~~~~~~~~~~~~~~

The unique word, header and pilots are real-valued, so on a waveform without a carrier offset they pull
the DC loop to their mean and the IQ loop towards equal I and Q power of a signal that has none. On a
32APSK test waveform with 24% such symbols the loops settled at an IQ gain of about 1.18 and a phase of
-0.15, which left an image near -20 dB and a DC offset near -22 dB of the RMS. A blind estimate cannot
tell these symbols from an impairment, but the frame sync unit knows where they fall once it is locked.
``pkd_fe_ref`` counts the groups that leave ``s10`` and sends the count to the frame sync unit as
``fe_ref_grp``. The unit returns a decision for each group number (``fsc_ref_hold`` with the low 8 bits
of the number in ``fsc_ref_grp``, the front-end loop hold in the frame sync interface section gives the
rule). Both are registered at the front end, and each decision is kept in one of 32 slots by the low 5
bits of its group number, with the next 3 bits as a key. In the clock before a group reaches ``s10`` its
slot is read, and the hold is 1 only when the slot was written for that group with a 1. A group that
meets a registered hold of 1 gives no DC update in ``s11`` and no IQ update in ``s13``. Because
decisions are matched by group number, a pause of the input only makes them wait in their slots.

The AGC gain and ``AGC_PWR`` keep their updates on held groups. The reference symbols have the mean power
of the data, so the AGC is not biased by them, and holding it would only slow its response to a level
step. The samples are not tagged or blanked. The frame sync unit holds for at most half of the clocks of a
frame, so the loops keep at least half their speed whatever the layout, guard and decimation.

Input-idle detector
~~~~~~~~~~~~~~~~~~~

A 14-bit counter of clocks in a row with ``adc_valid`` low sits beside the datapath and takes the port
directly, ahead of the stage-0 register. It clears on a valid clock and saturates at 16,383, above the
largest timeout of 255 x 64 = 16,320 clocks. ``fe_input_idle`` is registered from the counter's next
value compared with ``IDLE_TIMEOUT`` shifted left by 6, so it rises in the clock after the timeout-th idle
clock and falls in the clock after the first valid one. A reset flag set by the first valid clock after
reset gates the output, so the counter that runs from reset while the ADC has not started raises nothing.
The flag does not touch the datapath or the loops, which already hold while no group arrives.

Loop timing
~~~~~~~~~~~

With ``GUARD_PRE`` at 0, a group presented on the ADC bus in clock ``t`` leaves on ``fe_smp_*`` in clock
``t + 12`` and its event counts leave in clock ``t + 9``. With a guard, output group ``g`` still leaves
12 clocks after input group ``g`` entered. The table gives, for the update made from output group ``g``
(input group ``g`` entered in clock ``t``), the first clock in which the new state is visible and the
first input group that sees it.

.. list-table::
   :header-rows: 1

   * - State
     - Visible from clock
     - First used by the input group entering in clock
   * - ``DC_I``, ``DC_Q``
     - ``t + 13``
     - ``t + 12``
   * - ``IQ_GAIN``, ``IQ_PHASE``
     - ``t + 15``
     - ``t + 13``
   * - ``AGC_PWR``
     - ``t + 13`` (``T_imp`` from ``t + 15``)
     - ``t + 9``, in the impulse compare
   * - ``AGC_GAIN``
     - ``t + 16``
     - ``t + 7``, whose output group is scaled by it

Loads follow the same rule as the updates: the state is visible in the clock after the strobe.

A reference model can treat the loops as behavioural. Their settled values are zero mean of ``y`` for
the DC loop, equal power and zero correlation of ``z_i`` and ``z_q`` for the IQ loop, and a mean output
power of ``AGC_TARGET`` for the AGC, each reached in about five time constants on a stationary input.
With every loop frozen the front end is exactly defined by the equations above, so a bit-exact check
should freeze the loops and load known states.

The front-end smoke test of ``make test`` runs the loops on complex Gaussian noise of 100 ADC codes RMS
per component with a DC offset of (50, -30) codes and a Q branch with 1.1 gain and 5 degrees of phase
error, with ``IQ_SHIFT`` set to 7 and the other fields at reset. It measures over samples 49,152 to
65,535 and requires the limits below.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Limit in the test
   * - ``DC_I``, ``DC_Q`` against 16 x offset x ``2^16``
     - within 8%
   * - Mean output power against ``AGC_TARGET``
     - within 5%
   * - Output power ratio Q to I
     - 0.95 to 1.05
   * - Output correlation ``sum(z_i*z_q) / sum(z_i^2 + z_q^2)``
     - within plus or minus 0.02

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - ``s0``
     - ADC input register
   * - ``s1``
     - DC subtraction and saturation, clip compare, dropout residual ``a - r``
   * - ``s2``
     - IQ products ``k_g*e_q`` and ``k_p*e_i``, residual squares
   * - ``s3``
     - IQ sum, shift and saturation, code power of the group
   * - ``s4``, ``s5``
     - squares and power ``p``, block sum, block mean and compare
   * - ``s6``
     - impulse compare, dropout decision and ``REF`` step after the last group of a block
   * - ``s7``
     - detections registered
   * - ``s8``
     - detection merge, run-length and guard tag, fill, delay line, event counts
   * - ``s9``, ``s10``
     - AGC product, shift and saturation, delayed power
   * - ``s11``
     - blanking and output register, loop products
   * - ``s12`` to ``s15``
     - loop sums and state updates

The tag uses a run counter of samples since the latest detection, saturating at 511. Sample ``n`` is
tagged when the counter at ``n`` is at most ``GUARD_PRE + GUARD_POST``, and the counter is evaluated
serially across the lanes of a group in one clock. The delay line is 64 samples of ``y`` in flip-flops,
64 / ``LANES`` groups deep, with a 65-way tap multiplexer per lane selected by ``GUARD_PRE``. Its
flip-flops have no reset, which keeps them small, and a count of the samples written since reset sets
every tap that has not been written yet to zero, so the output is the same as that of a cleared line.

The directed test ``fe_agc_step`` (``make test``) runs a constant-envelope input of 100 ADC codes with the
reset settings, ``GUARD_PRE`` at 8 and ``DROP_LEVEL`` at 400 through a full-scale clipping burst of 16,000 samples, an impulse
burst of 256 samples, a lasting rise of 20 dB, a lasting fall of 20 dB and a lasting fall below the dropout
level. It checks the bounds of the interface section, one relearn event and the loop hold.

.. list-table::
   :header-rows: 1

   * - Case
     - Bound
     - Measured, small and large build (``fe_agc_step``)
   * - Output power within 10% after a rise of 20 dB
     - ``4 * RELEARN`` + 40,960 = 65,536 samples
     - 37,888 samples (relearning for 120 and 429 samples)
   * - Output power within 10% after a fall of 20 dB
     - 40,960 samples
     - 30,720 samples
   * - Relearn events in the clipping and impulse bursts and the lasting dropout
     - none
     - none

The directed test ``fe_dropout`` (``make test``) runs the reset settings with 32APSK at 2.133 samples
per symbol, with random gaps in the input. It places 2,000-symbol dropouts after traffic at 800 and 400
codes and at a DC offset of (60, -40) codes, a dropout of 31 samples that starts one sample into a block,
and 120,000 samples at 128 codes. It checks every bound of the dropout table in the interface section.

The directed test ``fe_rates`` (``make test``) checks loop scaling against the model. From reset, with short
shifts (``DC_SHIFT`` 9, ``IQ_SHIFT`` 6, ``AGC_SHIFT`` 4, ``PWR_SHIFT`` 8, ``RELEARN`` 16) and
``DEC_STAGES`` 0, 1, 3 and 7 (which acts as 4), it runs noise with a DC offset of (400, -300) codes and a
Q branch with 1.25 gain and 10 degrees of phase error, then a clip burst. Each DC, IQ and AGC state must
stay within 8% of its step of the model's range over a window of 16 groups plus ``GUARD_PRE`` samples
either side, because the model applies every update at once. The DC time constant must be within 15% of
``2^(DC_SHIFT + DEC_STAGES)`` samples (measured 460 to 8,245 against 512 to 8,192), and the first relearn
event must fall on the model's output group (it does, exactly). The test then runs 16APSK and 32APSK at
16, 32, 64 and 128 ADC samples per symbol with 1 to 4 stages and the reset fields, from loaded settled
states, and checks the wander limits of the loop scaling table in the interface section, the wander
against the model (within 10%, measured within 1%) and the mean states. A last run at 128 samples per
symbol with ``DEC_STAGES`` 0 must exceed the DC and IQ limits, which shows that the limits tell scaled
from unscaled loops.

The directed test ``fe_hold`` (``make test``) drives ``fsc_ref_hold`` and ``fsc_ref_grp`` directly, each
clock for the group four ahead of ``fe_ref_grp``. Its input is complex Gaussian
noise of 100 ADC codes RMS with the impairments of the smoke test, in which every fourth block of 256
samples is replaced by a real-valued pattern with a nonzero mean, and the hold covers those groups and
two more on either side at the loop stage. It checks that ``DC_I``, ``DC_Q``, ``IQ_GAIN`` and ``IQ_PHASE``
do not change over any held run, that they change in the groups on either side of it (at most 2% of the
run edges without an update), that ``AGC_GAIN`` changes in every held run, that no output is tagged, and
that the states over the last quarter settle within 8% of the impairment (the phase within 0.01). The
behavioural model of the same input without the hold must settle outside those limits.

.. list-table::
   :header-rows: 1

   * - Quantity (``fe_hold``)
     - Expected
     - Measured, small and large build
     - Model without the hold
   * - ``DC_I``, ``DC_Q`` (16 x codes)
     - 800, -480
     - 803.0 and 802.8, -484.2 and -484.4
     - 1113.4, -454.6
   * - ``IQ_GAIN``, ``IQ_PHASE``
     - 0.9126, -0.0875
     - 0.9078 and 0.9075, -0.0837 and -0.0834
     - 1.389, -0.129

The directed test ``fe_idle`` (``make test``) drives ``adc_valid`` clock by clock and compares
``fe_input_idle`` after every clock with the model. It runs gaps one clock short of, exactly at, one past
and 200 past the timeout for ``IDLE_TIMEOUT`` 16, 1, 3 and 255, a 3,000-clock gap with the timeout off,
an enable, a lowered, raised and cleared timeout while a gap lasts, a 1,500-clock gap from reset before
the first sample, a reset in a gap followed by 1,100 idle clocks, and 20,000 clocks of sparse valid
traffic. The bound checker asserts that the flag is low after every valid clock, rises only after an idle
clock with a timeout set, and stays low until a valid clock has been seen since reset.

Every multiplier has registers on both sides. The largest are the 16 x 16 products of the IQ and AGC steps
and the 16 x 18 product of the AGC update.
