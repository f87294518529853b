Matrix engine
=============

The matrix engine ``pkd_mxe`` is an output-stationary array of ``ROWS`` x ``COLS`` processing elements.
PE ``(r, c)`` accumulates output neuron ``r`` of window ``c``. A job of ``K`` steps reads, in step ``k``, one
weight word (input ``k`` of the layer for every output row) and one activation row (input ``k`` of every
window), and every PE adds one complex product to its accumulator. At the job's last step the accumulators
are copied into shadow registers in one clock, the next job starts at once, and the shadows drain up each
column, one row per clock, row 0 first, into post-processing.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
     - Meaning
   * - ``LANES``
     - 4
     - 1
     - Build lane count, used only for the default of ``COLS``
   * - ``ROWS``
     - 32
     - 32
     - Output rows, at most 32
   * - ``COLS``
     - 16
     - 4
     - Windows per batch, ``4 * LANES`` by default, at most 16

A reduced array (for example ``ROWS`` = 8, ``COLS`` = 2) is the same RTL with the two parameters
overridden. Its jobs must then keep ``N`` at or below ``ROWS`` and the window count at or below ``COLS``.

Arithmetic
----------

Weights and activations are complex INT8 values. A weight is ``a + jb`` and an activation ``c + jd``. Each
PE forms the product with three multiplies,

.. code-block:: text

   p1 = a * (c + d)
   p2 = d * (a + b)
   p3 = c * (b - a)
   real = p1 - p2 = ac - bd
   imag = p1 + p3 = ad + bc

The weight pre-additions ``a + b`` and ``b - a`` are formed once per row and the activation sum ``c + d``
once per column, so a PE holds only the three 8 x 9 multipliers and two accumulator adders. The result is
the exact complex product, so the engine output is exactly the integer dot product

.. code-block:: text

   acc[r][c] = sum over k = 0 .. K-1 of W[k][r] * X[k][c]

where ``W[k]`` is the weight word of step ``k`` and ``X[k]`` its activation row. Each accumulator is
32 bits two's complement. One product part is at most 2 x 128 x 128 = 32,768 in magnitude for any INT8
inputs (32,512 with the symmetric weights -127 to 127 of a bank image), so a 64-step sum is below 2^21 in
magnitude and every accumulator value fits in 22 bits. The upper 10 bits only repeat the sign.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and synchronized active-low reset
   * - ``seq_job_valid``, ``mxe_job_ready``
     - in, out
     - 1, 1
     - Job handshake. A job is taken in a clock with both high. ``seq_job`` must hold while
       ``seq_job_valid`` is high and ``mxe_job_ready`` low.
   * - ``seq_job``
     - in
     - ``PKD_JOB_W`` (51)
     - Job descriptor, see below
   * - ``mxe_wt_rd_en``
     - out
     - 1
     - Weight read request, one per step
   * - ``mxe_wt_rd_bank``, ``mxe_wt_rd_addr``
     - out
     - 1, 8
     - Bank and word address of the request
   * - ``spad_wt_rd_data``
     - in
     - 16 x ``ROWS``
     - Weight word, valid two clocks after the request
   * - ``mxe_act_rd_en``
     - out
     - 1
     - Activation row request, asserted with ``mxe_wt_rd_en``
   * - ``mxe_act_rd_hid``
     - out
     - 1
     - 0 reads the window tile, 1 reads a hidden buffer
   * - ``mxe_act_rd_slot``, ``mxe_act_rd_buf``
     - out
     - 1, 1
     - Batch slot, and the hidden buffer for a hidden read
   * - ``mxe_act_rd_row``
     - out
     - 6
     - Row index, equal to the step index ``k``
   * - ``seq_act_rd_data``
     - in
     - 16 x ``COLS``
     - Window tile row, valid two clocks after a request with ``mxe_act_rd_hid`` low
   * - ``pp_act_rd_data``
     - in
     - 16 x ``COLS``
     - Hidden buffer row, valid two clocks after a request with ``mxe_act_rd_hid`` high
   * - ``mxe_drn_valid``
     - out
     - 1
     - Drain header, one per drained row
   * - ``mxe_drn_row``, ``mxe_drn_job``
     - out
     - 5, ``PKD_JOB_W``
     - Row index and the job's descriptor, three clocks ahead of the row's data
   * - ``mxe_drn_acc_i``, ``mxe_drn_acc_q``
     - out
     - 32 x ``COLS`` each
     - Real and imaginary accumulators of the row, window ``c`` at bits ``[32*c +: 32]``
   * - ``mxe_idle``
     - out
     - 1
     - No job waiting, issuing or draining

Weight word ``w`` holds ``ROWS`` complex weights, row ``r`` at bits ``[16*r +: 16]`` with the real part in
the low byte. For ``ROWS`` = 32 this is the 512-bit word of the bank image, and a reduced array uses the low
``16 * ROWS`` bits. An activation row holds ``COLS`` complex INT8 values in the same layout, window ``c`` at
bits ``[16*c +: 16]``. The engine takes both data inputs in exactly the second clock after the request, so
the scratchpad, the window tile and the hidden buffers must each answer with a fixed latency of two clocks
(``PKD_MXE_RD_LAT``). The engine ignores the data inputs in every other clock, and it uses only the input
that ``mxe_act_rd_hid`` selected.

Job descriptor
--------------

The fields are localparams of ``pkd_job.vh`` (``PKD_JOB_<FIELD>_LSB`` and ``_W``).

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``SLOT``
     - Batch slot, 0 or 1. It selects the window tile or hidden buffers read and the buffers written.
   * - 2 to 1
     - ``LAYER``
     - Layer index, used by post-processing for the row and layer parameters
   * - 3
     - ``BANK``
     - Weight bank
   * - 10 to 4
     - ``K``
     - Steps, 1 to 64, and at most ``ROWS`` when the input is a hidden buffer
   * - 16 to 11
     - ``N``
     - Output rows drained, 1 to ``ROWS``
   * - 17
     - ``SRC_HID``
     - Input source, 0 window tile, 1 hidden buffer
   * - 18
     - ``SRC_BUF``
     - Hidden buffer read when ``SRC_HID`` is 1
   * - 19
     - ``DST_BUF``
     - Hidden buffer written when ``LAST`` is 0
   * - 20
     - ``LAST``
     - Last layer, rows go to the output buffer
   * - 21
     - ``CLOSE``
     - The last job that writes this batch into the output buffer
   * - 26 to 22
     - ``WCNT``
     - Windows in the batch, 1 to ``COLS``
   * - 42 to 27
     - ``WMASK``
     - Windows whose last-layer outputs this job writes (bit ``c`` for window ``c``)
   * - 50 to 43
     - ``WBASE``
     - Weight word of step 0, the layer's first weight word. Step ``k`` reads word ``WBASE + k``.

A batch that runs one network has one last-layer job with ``CLOSE`` set and ``WMASK`` all ones. A mixed
batch runs both networks. Each network's last-layer job writes only the windows that chose its bank, and the
second of the two carries ``CLOSE``. Both must have the same ``N`` and ``WCNT``.

Timing
------

Every clock number below counts from the clock in which a job's last step is requested, called ``L``.

.. list-table::
   :header-rows: 1

   * - Clock
     - Event
   * - ``A + 2``
     - First step of a job taken in clock ``A`` by an idle engine
   * - ``L + 2``
     - Data of the last step at the engine inputs
   * - ``L + 5``
     - Last accumulation. The shadows load at the end of this clock.
   * - ``L + 3 + r``
     - Drain header of row ``r``
   * - ``L + 6 + r``
     - Accumulators of row ``r`` on ``mxe_drn_acc_*``

A job's steps are requested in consecutive clocks with no stall, and every PE sees step ``k`` in the same
clock. The engine holds one job behind the one it is issuing. The waiting job's first step follows the
running job's last step at once (A1, B1, A2, B2 and so on), provided the new job's shadows are free when it
ends. Because the previous job drains for ``N`` clocks, the new job's last step may come no earlier than
``N_prev`` clocks after the previous last step, which holds at once when ``K >= N_prev``. When it does not
hold, the engine waits before the first step and never stalls inside the job. The first step of job ``j``
taken in clock ``A(j)`` therefore issues at

.. code-block:: text

   first(j) = max(A(j) + 2, L(j-1) + 1, L(j-1) + N(j-1) - K(j) + 1)

and the reference schedule (48, 48, 32, 32, 32, 32 steps with 32, 32, 32, 32, 16, 16 rows) runs with no gap.
A job that is issued with its first step in clock ``F`` completes its drain in clock ``F + K + N + 4``, and
post-processing writes its last row in clock ``F + K + N + 11``. A job taken by an idle engine in clock
``A`` is therefore written out by clock ``A + K + N + 13``.

A hidden row that a job writes can be read by a later job from the request in clock ``L + 14 + r`` on
(``PKD_MXE_HID_TURN``), so a job that reads the hidden buffer of another must start its first step at least
14 clocks after that job's last step. In the alternating schedule the other batch's job lies in between.

Microarchitecture
-----------------

The job controller ``pkd_mxe_ctl`` holds the waiting job, the step counter and weight address, and a
countdown of the clocks by which the shadows are still occupied. It delays the step controls (valid, first,
last) to the clock in which the data arrives and counts the drain rows from three clocks ahead of their data.

Weights and activations are broadcast through register levels so that no register drives more than 16
loads. The weight word is registered per row, and the row's pre-additions are registered once more and feed
the ``COLS`` PEs of that row. The activation mux and the column sum are registered per column and then
copied into groups of 16 rows, each copy feeding 16 PEs of its column. The step controls travel with the
groups. Inside a PE the three products are registered before the accumulator adders, so no stage holds
more than one multiply or two adds. Outside a step the two terms are forced to zero and the accumulators
add zero, so they need no load enable.

The shadow chain moves each column up by one row per clock during a drain. The shadows load in the clock
after the last accumulation from the same adder outputs, and the load and the shift never meet because of
the schedule rule above.

Verification
------------

The bound checkers ``pkd_mxe_chk`` and ``pkd_mxe_pe_chk`` check the job handshake and descriptor ranges,
that at most one job waits, that steps are contiguous and match their job, that a job never ends while the
shadows still drain, the drain order and timing, and in every PE the product and 22-bit accumulator
bounds. The test ``mxe_engine`` runs both builds under ``make test``. Its vectors come from NumPy
(``gen.py``) and cover ``K`` from 1 to 64, ``N`` from 1 to 32, full and partial batches, window tile and
hidden sources, full-scale weights of -127 and 127 against activations of -128 and 127 (the largest dot
product, 2,080,768), back-to-back jobs of the reference schedule and jobs that force a wait. It checks every
drained accumulator bit-exact and the first-step clock of every job against the formula above.
