Post-processing
===============

Post-processing ``pkd_pp`` takes the rows that the matrix engine drains, one row per clock with no
backpressure, and turns every accumulator into an INT8 activation. It has ``COLS`` lanes, each with one
requantizer per part. Rows of hidden layers go to the hidden buffers, from which the engine reads the next
layer's input, and rows of the last layer go to the output buffer. The output buffer holds two batches and
streams the equalized symbols to the demapper window by window, with the symbol tags that the sequencer
queues beside them.

Arithmetic
----------

For each part (real or imaginary) of each window of a drained row, with the row's parameters from the
weight bank, post-processing computes the following. All values are integers, ``>>`` is an arithmetic
shift right (a floor division by a power of two), and ``clamp(v)`` limits ``v`` to -128..127.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Width
   * - Bias
     - ``s = acc + bias``, where ``bias`` is the part's 32-bit bias
     - 33 bits signed
   * - Scale
     - ``p = s * scale``, where ``scale`` is the row's unsigned 16-bit scale
     - 49 bits signed
   * - Shift
     - ``q = p >> shift`` and ``rest = p - q * 2^shift``, where ``shift`` (0 to 31) is the layer's
     - 49 bits signed
   * - Round
     - For ``shift`` = 0, ``t = p``. Otherwise ``t = q + 1`` when ``rest > 2^(shift-1)``, or when
       ``rest = 2^(shift-1)`` and ``q`` is odd, and ``t = q`` in every other case (round half to even).
     -
   * - Saturate
     - ``y = clamp(t)``
     - INT8
   * - Activation
     - the layer's activation applied to ``y``, below
     - INT8

.. list-table::
   :header-rows: 1

   * - Activation code
     - Result
   * - 0, none
     - ``z = y``
   * - 1, split-complex ReLU
     - ``z = max(y, 0)``, on each part separately
   * - 2, table
     - ``z = clamp(base + ((slope * f) >> 2))`` with ``i = (y + 128) >> 2``, ``f = y & 3`` (the two low bits
       of ``y``), and ``base`` and ``slope`` the signed bytes of table entry ``i``
   * - 3
     - Reserved, behaves as none

The table is the bank's 64-entry piecewise-linear activation. Entry ``i`` covers the four inputs
``4i - 128`` to ``4i - 125``. It is 16 bits, with ``base`` (the output at input ``4i - 128``) in bits 7 to 0
and ``slope`` (the output change over the four inputs of the segment) in bits 15 to 8, both two's complement.
The interpolation ``(slope * f) >> 2`` rounds toward minus infinity, so a segment reaches ``base + slope``
only at the start of the next entry. Both parts of a complex value use the same table.

Hidden outputs are written as complex INT8 rows in the layout the engine reads, window ``c`` at bits
``[16*c +: 16]`` with the real part in the low byte. Output symbols use the same 16-bit layout.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mxe_drn_valid``, ``mxe_drn_row``, ``mxe_drn_job``
     - in
     - 1, 5, ``PKD_JOB_W``
     - Drain header from the engine
   * - ``mxe_drn_acc_i``, ``mxe_drn_acc_q``
     - in
     - 32 x ``COLS`` each
     - Accumulators of the row, three clocks after its header
   * - ``pp_par_rd_en``
     - out
     - 1
     - Row parameter request, the drain header passed through
   * - ``pp_par_rd_bank``, ``pp_par_rd_layer``, ``pp_par_rd_row``
     - out
     - 1, 2, 5
     - Bank, layer and row of the request
   * - ``spad_par_bias_i``, ``spad_par_bias_q``
     - in
     - 32, 32
     - Row biases of the real and imaginary parts, two clocks after the request
   * - ``spad_par_scale``
     - in
     - 16
     - Row scale, unsigned
   * - ``spad_par_shift``, ``spad_par_act``
     - in
     - 5, 2
     - Layer shift and activation code from the layer descriptor
   * - ``pp_tab_rd_en``, ``pp_tab_rd_bank``
     - out
     - 1, 1
     - Activation table request, for rows of table layers only
   * - ``spad_tab_rd_data``
     - in
     - 1024
     - The bank's table, entry ``i`` at bits ``[16*i +: 16]``, two clocks after the request
   * - ``mxe_act_rd_en``, ``_hid``, ``_slot``, ``_buf``, ``_row``
     - in
     - 1, 1, 1, 1, 6
     - The engine's activation request. Requests with ``_hid`` high read the hidden buffers.
   * - ``pp_act_rd_data``
     - out
     - 16 x ``COLS``
     - Hidden row, two clocks after the request
   * - ``pp_done_valid``, ``pp_done_job``
     - out
     - 1, ``PKD_JOB_W``
     - One clock per job, in the clock its last row is written
   * - ``pp_obuf_busy``
     - out
     - 2
     - Bit ``s`` is high from the close of the batch in slot ``s`` until its last beat has been fetched
   * - ``pp_idle``
     - out
     - 1
     - Register, high in clock ``t + 1`` when in clock ``t`` no row was in the pipeline and neither a drained
       row nor a bypass close arrived
   * - ``seq_byp_valid``, ``seq_byp_job``, ``pp_byp_ready``
     - in, in, out
     - 1, ``PKD_JOB_W``, 1
     - Bypass close of a batch without jobs, taken in a clock with no drained row
   * - ``seq_tag_cnt``
     - in
     - ``CNT_W``
     - Tag entries available at the FIFO head, 0 to ``LANES``
   * - ``seq_tag_erase``, ``_type``, ``_desc``, ``_bank``, ``_fstart``, ``_flast``
     - in
     - 1, 2, 4, 1, 1, 1 per lane
     - Head entries, lane 0 the oldest. Lanes at and above ``seq_tag_cnt`` are don't-care.
   * - ``pp_tag_pop``
     - out
     - ``CNT_W``
     - Entries taken from the head in this clock
   * - ``pp_eq_*``, ``dmap_eq_ready``
     - out, in
     -
     - Equalized symbol stream as in the interface specification

``CNT_W`` is ``$clog2(LANES + 1)``. The scratchpad answers both the parameter and the table request with
exactly two clocks of latency (``PKD_PP_PAR_LAT`` and ``PKD_PP_TAB_LAT``) and holds the data for one clock.
``pp_tag_pop`` depends on ``seq_tag_cnt`` in the same clock, so the tag FIFO must not form ``seq_tag_cnt``
from ``pp_tag_pop``.

Pipeline
--------

Clocks count from the drain header of a row, called ``h``.

.. list-table::
   :header-rows: 1

   * - Clock
     - Event
   * - ``h``
     - Parameter request
   * - ``h + 2``
     - Parameters arrive and are copied once per part
   * - ``h + 3``
     - Accumulators arrive, bias added
   * - ``h + 4``
     - Scale multiplied in two halves of 16 and 17 bits
   * - ``h + 5``
     - Halves combined, table requested
   * - ``h + 6``
     - Shift
   * - ``h + 7``
     - Round and saturate
   * - ``h + 8``
     - Table lookup
   * - ``h + 9``
     - Interpolation or ReLU
   * - ``h + 10``
     - Row written to its buffer, ``pp_done_valid`` for a job's last row (``PKD_PP_WR_OFS``)

The parameters are copied once per part type, so no register drives more than ``COLS`` lanes. The table is
copied once for every 16 lookups, so the small build keeps one copy for its eight lookups and the large build
one per part type. A row written in clock ``h + 10`` can be read by an engine request from clock ``h + 11`` on. A
request in clock ``h + 10`` to the same row returns the old row, which the schedule must avoid.

Hidden buffers
--------------

``pkd_pp_hbuf`` holds 2 batch slots x 2 buffers x ``ROWS`` rows of ``16 * COLS`` bits in one
``pkd_ram_1r1w``, at word ``{slot, buffer, row}``. Post-processing writes one row per clock and the engine
reads one row per clock. A job with ``LAST`` low writes rows 0 to ``N - 1`` of buffer ``DST_BUF`` in its slot
for every window, whatever ``WCNT`` is.

Output buffer
-------------

``pkd_pp_obuf`` holds two batches of ``COLS`` windows by ``ROWS`` symbols. Symbol ``n`` of window ``c`` is
stored in bank ``n mod LANES``, in a RAM of its own per window, so a drained row (one symbol for every window)
writes one bank and a beat (``LANES`` consecutive symbols of one window) reads one RAM in each bank. A
last-layer row writes window ``c`` when bit ``c`` of ``WMASK`` is set and ``c`` is below ``WCNT``.

The job with ``CLOSE`` set closes its batch when its last row is written. The sequencer alternates
batches between the two slots, so closed batches are read in slot turn, starting with slot 0 after reset.
A batch can close before the batch ahead of it, for example a fallback batch of one layer behind a batch
of the neural network, and then waits until the other slot has been read. A batch whose windows have no
bank runs no job. The sequencer closes it with a bypass descriptor on ``seq_byp_*`` (``LAST``, ``CLOSE``,
``WMASK`` 0, ``N`` of the window step), which takes a clock without a drained row as the last row of the
batch. It reads no parameters or table, writes nothing, and raises ``pp_done_valid`` ``PKD_PP_WR_OFS``
clocks later like a real last row. Its windows are read with their erased tags. A batch is read window by window from window 0 to ``WCNT - 1``, and each window from
symbol 0 to ``N - 1`` in beats of ``min(LANES, N - n)`` symbols, so a beat never spans two windows.
``pp_eq_wlast`` marks the window's last symbol. A beat is fetched only when ``seq_tag_cnt`` covers its
symbols, and it takes them with ``pp_tag_pop`` at fetch. Each symbol's tags come from the tag entry taken
for it, so the tag FIFO must hold exactly one entry per output symbol in stream order. Fetched beats wait in
a three-entry queue in front of the stream, which keeps one beat per clock while ``dmap_eq_ready`` is high,
and every ``pp_eq_*`` output is a register. In the top level ``dmap_eq_ready`` is the scratchpad's
``spad_eq_ready``, a flip-flop output.

``pp_idle`` is registered so that no input of the unit reaches an output in the same clock. It is
therefore one clock late at both edges: it is still high in the clock in which the first drained row or
bypass close arrives, and it rises one clock after the last row has left the pipeline. No unit of the top
level reads it, because the sequencer tracks its own jobs and batches. Testbenches that wait for the
block to drain must see it high, with the sequencer and the engine idle, for more than one clock.

Rules for the sequencer
-----------------------

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - Issue a last-layer job or a bypass close for slot ``s`` only while ``pp_obuf_busy[s]`` is low, close
       each batch with exactly one job or bypass, and alternate batches between the slots
     - The slot still holds the previous batch, and the slots are read in turn. The checkers flag a
       last-layer row or a bypass into a busy slot.
   * - Start a job that reads a hidden buffer at least 14 clocks after the last step of the job that
       writes it
     - A row is readable from ``h + 11``
   * - Do not let a job overwrite a hidden buffer that an issued job still reads
     - The hidden buffers have no ownership check
   * - Give both last-layer jobs of a mixed batch the same ``N`` and ``WCNT`` and complementary masks
     - The batch is read with the closing job's ``N`` and ``WCNT``

Verification
------------

The bound checkers ``pkd_pp_chk`` and ``pkd_pp_obuf_chk`` check the drain order, the parameter requests,
the completion time of every job and bypass close, output buffer occupancy (no write or close into a busy
slot, reads in slot turn), hidden write and read collisions, that every hidden read takes a row that the
latest writer of its buffer has already written (``hidden_written``), the tag pop limit and the stream
handshake. The test ``pp_post`` runs both builds under ``make test``. Its expected values come from a NumPy
model of the arithmetic above (``gen.py``). It drives hidden and last-layer jobs over every bank and layer
with ties that round to even and to odd, saturation at both ends, shifts of 0 to 31, ReLU, a ramp table and
a random table, full, partial and mixed batches, random ``dmap_eq_ready`` backpressure and a tag FIFO that
offers fewer entries at random. It checks every output symbol and its tags, every row that the latest
writer of each hidden buffer wrote, read back through the engine port, and the order of the completions.
