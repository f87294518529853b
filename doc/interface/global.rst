The global block at ``0x0000`` identifies the build and holds the commit, interrupt and status registers
that span units. Words from ``0x020`` to ``0x1FC`` are undefined.

Every read takes the same path through the block, whatever its address and whatever the write channel
does in the meantime. Its latency is counted from the clock in which ``s_axil_arvalid`` is first high for
the read to the clock in which ``s_axil_rvalid`` is first high with its data.

.. list-table:: Read latency
   :header-rows: 1

   * - Case
     - ``arvalid`` to ``rvalid``
   * - ``arready`` high and no earlier read response waiting (the fewest)
     - 4 clocks
   * - ``arvalid`` in the first clock after reset, while ``arready`` is still low
     - 5 clocks
   * - Earlier read responses not yet taken by the manager
     - ``rvalid`` rises in the clock after the previous response is taken, and never before the fourth
       clock after the read issues
   * - Five read responses outstanding
     - The read waits inside the block and issues in the clock after a response is taken, then as above

A read issues in the clock of its handshake while fewer than five read responses are outstanding, and
otherwise in the clock after one of them is taken. Its ``rvalid`` then rises in clock ``max(t + 4, p + 1)``,
where ``t`` is its issue clock and ``p`` the clock in which the previous read response was taken. While the
manager keeps ``rready`` high, every read outside the first clock after reset therefore takes exactly
4 clocks, and that is also the most. When the manager holds ``rready`` low the latency has no bound of its
own, because the block waits for the manager.

A read and a write never delay each other. When they meet on one address in one clock, both are served,
the read returns the value before the write and keeps its 4 clocks, and the write is answered after
3 clocks. A read that issues in the clock after the write returns the written value. This holds for every
register, including ``COMMIT``, the W1C bits and the statistics counters. The test ``regs_latency``
measures every case of the table and a read and a write meeting on a configuration word.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x504B4430``
     - Block identity.
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010000``
     - Register map version, major in bits 31 to 16 and minor in bits 15 to 0.
   * - ``0x008``
     - ``BUILD``
     - RO
     - by build
     - ``LANES`` in bits 7 to 0, ``ROWS`` in bits 15 to 8, ``COLS`` in bits 23 to 16.
   * - ``0x00C``
     - ``COMMIT``
     - RW1S
     - 0
     - Bit 0 FRONT, bit 1 FRAME, bit 2 SEQ. Writing 1 requests a commit of the group. A bit reads 1 while
       the group's commit is checked or pending. Writing 0 has no effect.
   * - ``0x010``
     - ``COMMIT_STATUS``
     - RO, W1C
     - 0
     - See below.
   * - ``0x014``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Sticky interrupt status, one bit per source (see `Errors and interrupts`_). Writing 1 clears a bit.
   * - ``0x018``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per bit of ``IRQ_STATUS``. Bits 17 to 0 are defined.
   * - ``0x01C``
     - ``STATUS``
     - RO
     - ``0x00000004``
     - Levels from the units, see below.

.. list-table:: ``COMMIT_STATUS``
   :header-rows: 1

   * - Bits
     - Name
     - Access
     - Meaning
   * - 2 to 0
     - ``PEND``
     - RO
     - Same as ``COMMIT``, bit 0 FRONT, bit 1 FRAME, bit 2 SEQ.
   * - 3
     - ``BUSY``
     - RO
     - A FRAME commit is pending and frames of the page it will overwrite are still in flight.
   * - 11 to 8
     - ``ERR_FRONT``
     - W1C
     - Code of the last refused FRONT request, 0 when none since the field was cleared.
   * - 15 to 12
     - ``ERR_FRAME``
     - W1C
     - Code of the last refused FRAME request.
   * - 19 to 16
     - ``ERR_SEQ``
     - W1C
     - Code of the last refused SEQ request.

An error field is cleared by a write with any 1 in that field and byte strobes covering it. A refusal in
the clock in which the clear lands sets the new code, so no refusal is lost. An accepted commit leaves the
field unchanged.

.. list-table:: ``STATUS``
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 0
     - ``TIMING_LOCK``
     - Symbol timing is locked.
   * - 1
     - ``FRAME_LOCK``
     - Frame sync is locked, as the frame unit's lock flag on its item stream (``fsc_lock``) gives it. The
       flag follows the frame unit's ``STATE`` by 18 clocks, so after ``RELOCK`` ``STATE`` reads search 18
       clocks before this bit falls.
   * - 2
     - ``SEQ_IDLE``
     - The sequencer is idle, so a SEQ commit applies at once. It reads 1 after reset.
   * - 4 to 3
     - ``BANK_VALID``
     - Weight bank 0 and bank 1 hold a valid image.
   * - 5
     - ``LOAD_BUSY``
     - A bank load is running or waiting for its bank to drain.
   * - 6
     - ``FRAME_PAGE``
     - Frame-level page that new frames take.
