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
