Decimation
==========

The decimation chain holds four halfband decimators in a row. Each halves the sample rate, and
``DEC_STAGES`` selects how many of them you use: the output is taken after stage ``DEC_STAGES``, 0 to 4
(larger values act as 4). All four stages run at all times, so a change of ``DEC_STAGES`` switches the
output between streams that are already settled. The chain expects whole groups on its input
(``fe_smp_cnt`` 0 or ``LANES``), which the front end always gives.

Halfband filter
---------------

Every stage uses the same 15-tap halfband filter with integer coefficients over ``2^12``:

.. list-table::
   :header-rows: 1

   * - Taps ``k``
     - ``h[k]``
     - Shift-and-add form of ``h[k]*x``
   * - 0, 14
     - -10
     - ``-((x << 3) + (x << 1))``
   * - 2, 12
     - 69
     - ``(x << 6) + (x << 2) + x``
   * - 4, 10
     - -277
     - ``-((x << 8) + (x << 4) + (x << 2) + x)``
   * - 6, 8
     - 1242
     - ``(x << 10) + (x << 8) - (x << 5) - (x << 3) + (x << 1)``
   * - 7
     - 2048
     - ``x << 11``
   * - 1, 3, 5, 9, 11, 13
     - 0
     -

The coefficients sum to 4096, so the DC gain is exactly 1. The passband ripple is below 0.003 dB up to
0.1 of the stage input rate, and the attenuation is at least 70 dB from 0.4 of the input rate to half
of it, which is the band that folds onto the passband. A stage output is therefore clean up to 0.2 of its
own rate, which covers a root-raised-cosine signal of roll-off 0.35 at 4 or more samples per symbol. You
should leave at least 4 samples per symbol after the last enabled stage.

Stage arithmetic
~~~~~~~~~~~~~~~~

Number the input samples of a stage ``x[j]`` in stream order from reset. Samples before reset
(``j < 0``) are zero and tagged. Output ``m`` is formed when input ``2m + 1`` arrives:

``acc = sum over k = 0..14 of h[k] * x[2m + 1 - k]``

``y[m] = sat16((acc + 2048) >> 12)``

The taps are folded in symmetric pairs, ``x[2m+1-k] + x[2m-13+k]``, as 17-bit sums, each pair is
multiplied by its constant in shift-and-add form, and the centre tap adds ``x[2m-6] << 11``. The
accumulator is 30 bits signed, which holds the largest sum (the absolute coefficients add up to 5244,
less than ``2^13``). Rounding adds half an output LSB and shifts, so it rounds half up, and ``sat16``
clamps to -32768..32767.

Output ``m`` is tagged when any of the 15 inputs ``x[2m-13]`` to ``x[2m+1]`` is tagged, zero taps
included.

Rates and packing
~~~~~~~~~~~~~~~~~

Stage 1 works polyphase on whole input groups. The later stages see fewer samples per clock.

.. list-table::
   :header-rows: 1

   * - Stage
     - Input per clock, large build
     - Output per clock, large build
     - Input per clock, small build
     - Output per clock, small build
   * - 1
     - 0 or 4
     - 0 or 2
     - 0 or 1
     - 0 or 1, on every second input
   * - 2
     - 0 or 2
     - 0 or 1
     - 0 or 1
     - 0 or 1, on every second input
   * - 3, 4
     - 0 or 1
     - 0 or 1, on every second input
     - 0 or 1
     - 0 or 1, on every second input

Outputs are packed from lane 0 in order, so in the large build a stage 1 group ``g`` of inputs
``x[4g]`` to ``x[4g+3]`` gives outputs ``2g`` in lane 0 and ``2g+1`` in lane 1.

Latency
~~~~~~~

A stage presents output ``m`` 5 clocks after the clock in which input ``2m + 1`` was on its input, and the
next stage takes it in that clock. The output register of the chain adds one clock. With ``DEC_STAGES``
equal to ``S``, a sample on ``dec_smp_*`` therefore leaves ``5*S + 1`` clocks after the last input sample
it depends on was on ``fe_smp_*``. With ``S = 0`` the chain is a pass-through: every group leaves one clock
later with its count, values and tags unchanged.

Front-end index map
~~~~~~~~~~~~~~~~~~~

For the front-end loop hold the chain reports which front-end sample its output is centred on. Every
stage numbers its outputs from reset, and output ``m`` of stage ``s`` is centred on front-end sample
``2^s * m - 6 * (2^s - 1)`` (the centre tap ``x[2m - 6]`` of each stage in turn). In the clock in which
the output register first takes a new stage count ``S``, the chain registers ``dec_map_from``, the
number of samples it has sent before, ``dec_map_base``, the centre of the first sample of stage ``S``
it sends, and ``dec_map_stages``. Output sample ``n >= dec_map_from`` is then centred on front-end
sample ``dec_map_base + (n - dec_map_from) * 2^S``. Indices are modulo 2^16.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage clock
     - Work
   * - input
     - history shift on each valid input, window of the 14 previous samples and the current ones
   * - 1
     - symmetric pre-additions and centre tap, tag OR over the span
   * - 2
     - shift-and-add constant products
   * - 3
     - first level of the accumulator sum
   * - 4
     - final sum
   * - 5
     - rounding, saturation and output register

No stage holds more than two adds of 30 bits. The filter uses no multiplier.
