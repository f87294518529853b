The datapath from the ADC bus to the sequencer never stalls, so at a continuous input every event
below follows the ADC sample that causes it by a fixed number of clocks, give or take a clock, and
within one filter transform slot when decimation is on. A
sample's clock is the clock in which its group is on the bus with ``adc_valid`` high. Samples are
counted from the first one after reset, lane 0 of a group first, and a place in the waveform between
two samples is given in the same count (sample 100.5 lies half way between samples 100 and 101). The
strobe instant of an item is the place at which timing recovery interpolates it. Once timing is
locked, the on-time item of a symbol sits at the symbol's centre and its midpoint item half a symbol
later.

.. list-table:: Latency at continuous input, in clocks after the clock of the sample at or just before
   the strobe instant
   :header-rows: 1

   * - Event
     - Large, ``DEC_STAGES`` 0
     - Small, ``DEC_STAGES`` 0
     - Large, ``DEC_STAGES`` 1
     - Small, ``DEC_STAGES`` 1
   * - Item leaves timing recovery
     - 226 to 227
     - 635 to 636
     - 249 to 281
     - 713 to 841
   * - Item leaves the frame unit (``fsc_t2_*``)
     - 245 to 246
     - 654 to 655
     - 268 to 300
     - 732 to 860
   * - Frame start in lock (the FRAME safe point), for the on-time item of unique-word symbol 0
     - 226 to 227
     - 634 to 635
     - 249 to 281
     - 710 to 838
   * - Frame start, after the clock in which the on-time item of unique-word symbol 0 leaves timing
       recovery
     - 0 to 1
     - -2 to -1
     - -1 to 0
     - -4 to -3
   * - Window ``w`` assigned its bank, for the midpoint item of symbol ``STEP * (w + b + 1) - 1`` of
       the lock episode, while the engine keeps up
     - 266 to 267
     - 682 to 683
     - 297 to 329
     - 788 to 916

``b = floor((K1 - LEAD - 4) / (2 * STEP))`` is the number of segments after its own that a window's span
covers, 1 with the reset geometry. A window is ready a few symbols after segment ``w + b`` is complete (4
with the reset geometry, see `Last symbols of the input-idle flush`_), and the assignment figures include
that wait. With decimation a filter block waits for its transform slot (see the
matched filter section), so the events move by up to one slot, 32 clocks in the large build and 128 in
the small one, and the ranges are given as the earliest measured clock plus one slot. A frame start is
the clock in which the flywheel passes the end of the frame, so it can come a few clocks before the first
item of the new frame when items are sparse. A window is assigned only once the window before it has been
assigned and the batch being formed has room for it, and a window of the frame in which lock is declared
that is ready before the declaration waits for it (lock episodes in the sequencer section). A mixed batch
runs both networks, so after a swap or a change of fallback state the engine can fall behind for a few
batches. With the reference network in
both banks, the assignments after a swap came up to 137 clocks later than the table gives in the large
build at 600 Mbaud, and no later in the small build at 150 Mbaud. While the engine is behind for any
reason, an assignment comes later than the table gives, by up to the time the backlog takes to drain. The
rows for ``DEC_STAGES`` 1 hold at 150 Mbaud (large) and 37.5 Mbaud (small). Each further halfband stage
adds at least 5 clocks and its centre tap, and those settings have not been measured.

The figures were measured in ``make test`` (``top_latency``, cases ``flow`` and ``flow_dec``, QPSK at
2.13 and 8.53 ADC samples per symbol with the reset front-end guard) and the test checks them.

Paused input
~~~~~~~~~~~~

The front-end delay line (``GUARD_PRE`` samples), the halfband stages and the matched filter advance
only on new samples, so over a pause of the ADC they keep the samples they hold, and the events of those
samples wait until the input returns. The matched filter keeps the incomplete block, and timing recovery
needs two filter output samples beyond a strobe instant. The filter forms its blocks from its input
count since reset, so the samples it holds at a stop follow from the number of ADC samples since reset.
With ``A`` ADC samples since reset, ``S`` for ``DEC_STAGES`` (unchanged since the first sample), ``G``
for ``GUARD_PRE`` and filter taps centred on ``h[64]``, the filter has taken ``floor(A / 2^S)`` samples and completed
``B = floor(floor(A / 2^S) / 128)`` blocks, and every item whose strobe instant lies before

.. code-block:: text

   U = 2^S * (128 * B - 66) - 6 * (2^S - 1) - G

leaves timing recovery. The items after it leave only when the input returns (they then carry no lock
if the pause was longer than the input-idle timeout).

Last symbols of the input-idle flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the input stops for longer than ``IDLE_TIMEOUT``, the frame open at the stop is delivered computed
up to a point set by ``U`` and the batch size, and erased from there to its end. A symbol is formed once
its midpoint item has left timing recovery, so the symbols formed are those whose midpoint strobe
instant lies before ``U``. Count ``E`` symbols formed in the lock episode, from the symbol at its first
frame start. Window ``w`` of the episode is ready once ``E >= STEP * w + D``, that is once segment
``w + b`` is complete and 16 more symbols have formed after the later of the window's last input sample
and its last output symbol. ``c`` counts the symbols from the window's first output symbol to that later
one, and ``R`` windows are ready:

.. code-block:: text

   c = max((K1 - LEAD) / 2, STEP)
   D = max(STEP * (b + 1), c + 16)
   R = max(floor((E - D) / STEP) + 1, 0)

With the reset geometry (``K1`` 48, ``LEAD`` 8, ``STEP`` 16) ``c`` is 20, ``D`` is 36 and
``R = max(floor((E - 20) / 16), 0)``. A window leaves computed only when its batch closed before the loss
of lock, so the first ``floor(R / N) * N * STEP`` symbols of the episode leave computed and every later
symbol of the frame leaves erased, where ``N`` is the batch size (``BATCH``, or ``COLS`` when it is 0).
With the reset geometry this point moves in steps of 256 symbols in the large build and 64 in the small
build.

While the carrier check of the data segments is on, the loss of lock fails the first pilot block or
unique word that was not wholly formed, so the data segment before it is erased from its start (the end
of the pilot block before it, or the end of the header). The first erased data symbol is then the
earlier of that segment start and the point above.

The rule holds at every ``IDLE_TIMEOUT``, because the loss of lock of an input stop follows the items of
the samples that arrived before the stop (input-idle timeout in the front-end section). For a rise of
``fe_input_idle`` in clock ``R``, ``fsc_lock`` falls on the item stream in clock ``R + 38`` or 163 clocks
after the filter's last output sample of its completed blocks, whichever is later, and so at least
129 clocks after the last item of those samples has left the frame unit. The rule needs no segment to
have been dropped in the windows concerned, every closed batch to have had its first-layer job issued
before ``fsc_lock`` falls, which is the case when the engine keeps up, and the input to stay stopped
until then. When the input resumes before the filter has passed the flag on, lock falls with the first
item of the block completed after the resume, so windows of the last symbols before the stop can still
be waiting for assignment, and the frame can leave erased from an earlier batch boundary than the rule
gives.

``top_latency`` compares the first erased data symbol of the frame flushed at the end of every case
without an output stall (``make test``) with a count that takes a window as ready once segment ``w + b``
is complete (``D = STEP * (b + 1)``). In each of its runs that count gives the same symbol as the rule
above, and no other test of the suite tells the two apart.
