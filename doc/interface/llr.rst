Every beat carries ``LANES`` symbol slots. Slot ``s`` occupies ``tdata[36*s +: 36]``, and inside a slot
LLR ``k`` occupies bits ``[6*k +: 6]`` and belongs to label bit ``k``, where bit 0 is the least
significant bit of the constellation point's label. An LLR is two's complement, saturated symmetrically to
-31 to +31, and a positive value means the bit is more likely 0. LLRs beyond the modulation's bit count
(2 for QPSK, 3 for 8PSK, 4 for 16APSK, 5 for 32APSK) are zero. The small build pads ``tdata`` to 40 bits with
zeros.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - Meaning
   * - ``[s]``
     - Slot ``s`` holds a symbol.
   * - ``[LANES + s]``
     - Slot ``s`` is erased. Its LLRs are zero.
   * - ``[2*LANES]``
     - First beat of a frame.
   * - ``[2*LANES+1 +: 4]``
     - The frame's mode.

Only data symbols leave the block. Unique-word, header and pilot symbols are removed. Symbols fill the
slots from slot 0 in frame order, a beat never holds symbols of two frames, and every beat of a frame is
full except its last, which carries ``tlast``. Slots that hold no symbol have zero LLRs and zero flags. A
frame therefore takes ceil(D / ``LANES``) beats, where D is its number of data symbols, and D is the same
for every frame of one configuration, whatever was erased.

The stream follows the AXI4-Stream rules: once ``tvalid`` is high it stays high until ``tready`` is high,
and ``tdata``, ``tuser`` and ``tlast`` do not change while it waits. At 600 Mbaud in the large build the
block tolerates ``tready`` held low for runs of up to 512 clocks, with at most 10% of clocks low on
average, without overflow. Longer stalls overflow the window store, which the sequencer handles by
erasing whole windows while keeping the symbol count and order.

In the small build at 150 Mbaud, a sustained 32APSK stream in frames of 1,024 symbols with ``tready``
low on 10% of clocks in random runs, and a further hold of ``tready`` low every 4 frames, gave no
overflow over 40,960 symbols for holds of 128, 256 and 512 clocks, each with random runs of up to the
hold length.

.. list-table:: Small build, 150 Mbaud, measured in ``make test`` (``top_rate_hold``)
   :header-rows: 1

   * - Hold, clocks
     - ``tready`` low
     - Longest low run
     - Peak ``FILL`` of 1,024
     - ``OVERFLOW_SEG``
   * - 128
     - 12.0%
     - 191
     - 256
     - 0
   * - 256
     - 11.9%
     - 366
     - 384
     - 0
   * - 512
     - 14.3%
     - 878
     - 896
     - 0

These are measured figures, not a bound. In the stall runs below, ``tready`` held low overflowed the
store 1,064 clocks into the stall in the large build and 1,041 in the small one, and what a hold can
add on top of random backpressure depends on the backlog that the backpressure has left when the hold
starts.

After a stall that overflows, the store goes on dropping segments after ``tready`` returns. The windows
of dropped segments still pass through the engine in order, so the backlog of windows drains only at the
difference between the engine rate and the input rate, and the samples that arrive meanwhile find the
store full. Clean frames return only once that backlog has drained, which takes several times the
length of the stall, and no bound is specified for it. Every frame keeps its symbol count and order
throughout.

.. list-table:: 5,000-clock stall after 10% backpressure, QPSK at 600 Mbaud (large) and 150 Mbaud (small),
   frames of 1,024 symbols, measured in ``make test`` (``top_latency``, cases ``stall_clean`` and
   ``stall_backpressure``)
   :header-rows: 1

   * - Build, ``tready`` after the stall
     - Segments dropped
     - Last drop, clocks after the stall
     - Frames with erased symbols
     - Unique word of the first clean frame at the ADC, clocks after the stall
   * - large, always high
     - 2,595
     - 18,456
     - 42
     - 18,347
   * - large, 10% in random runs of up to 512
     - 5,336
     - 41,786
     - 85
     - 41,806
   * - small, always high
     - 652
     - 18,433
     - 11
     - 18,484
   * - small, 10% in random runs of up to 512
     - 1,019
     - 31,506
     - 17
     - 31,148
