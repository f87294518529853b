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
     - 8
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
   * - ``0x008``
     - 23:0
     - ``DROP_LEVEL``
     - 16
     - RW
     - FRONT
     - A group is a dropout when the short-term power divided by 256 is below this level.
   * - ``0x008``
     - 27:24
     - ``DROP_SHIFT``
     - 4
     - RW
     - FRONT
     - Averaging shift of the short-term power, in groups.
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
     - Step shift of the AGC gain loop.
   * - ``0x00C``
     - 28:24
     - ``PWR_SHIFT``
     - 10
     - RW
     - FRONT
     - Averaging shift of ``AGC_PWR``, in clocks.
   * - ``0x010``
     - 4:0
     - ``DC_SHIFT``
     - 12
     - RW
     - FRONT
     - Step shift of the DC loop. The time constant is about ``2^DC_SHIFT`` samples.
   * - ``0x010``
     - 12:8
     - ``IQ_SHIFT``
     - 11
     - RW
     - FRONT
     - Step shift of the IQ gain and phase loops.
   * - ``0x010``
     - 27:16
     - ``RELEARN``
     - 1024
     - RW
     - FRONT
     - Consecutive tagged clocks after which ``AGC_PWR`` updates on tagged clocks too. 0 never.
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
     - Stop the AGC gain and ``AGC_PWR``, and with them the relearn count.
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
     - Short-term power ``F`` of the dropout detector.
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
     - ``AGC_PWR`` is updating on tagged clocks.

The front end drives three event counts to the statistics block, ``fe_evt_clip``, ``fe_evt_impulse`` and
``fe_evt_dropout``. Each is the number of samples in a clock that start a run of detections of its kind.
