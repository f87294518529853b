Inference sequencer (``seq``, block ``0x0C00``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The window geometry and fallback settings are in the SEQ group and take effect only while the sequencer is
idle. The primary bank and the fallback enable are control bits, because a bank swap must be possible in
service. Both banks' networks must have ``K1`` inputs and ``STEP`` outputs in their first and last layers.
Bits that are not listed read as zero. The fallback fields and ``FB_EN`` are held for the fallback
decision, which is not built yet, so ``FALLBACK`` reads 0 and every window uses the primary bank while it
is valid and not under load.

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
     - 3:0
     - ``QSHIFT``
     - 8
     - RW
     - SEQ
     - Right shift from the 16-bit T/2 sample to INT8, round half to even, saturating.
   * - ``0x000``
     - 7:4
     - ``SLIP_ERASE``
     - 2
     - RW
     - SEQ
     - Symbols erased on each side of a repaired slip.
   * - ``0x000``
     - 12:8
     - ``BATCH``
     - 0
     - RW
     - SEQ
     - Windows per batch, 1 to ``COLS``, 0 for ``COLS``.
   * - ``0x000``
     - 23:16
     - ``ERASE_REACH``
     - 255
     - RW
     - SEQ
     - An output symbol is erased when a tagged input of its window lies within this many T/2 samples
       of the symbol's on-time sample. 128 and above erase every symbol of a window with a tagged input.
   * - ``0x004``
     - 6:0
     - ``K1``
     - 48
     - RW
     - SEQ
     - T/2 inputs per window, a multiple of 4, 4 to 64.
   * - ``0x004``
     - 13:8
     - ``LEAD``
     - 8
     - RW
     - SEQ
     - T/2 samples of a window before its first output symbol, a multiple of 4.
   * - ``0x004``
     - 21:16
     - ``STEP``
     - 16
     - RW
     - SEQ
     - Window step in symbols, even, 2 to 32. It must equal the last layer's output count of both banks.
   * - ``0x008``
     - 15:0
     - ``PWR_LO``
     - ``0x0100``
     - RW
     - SEQ
     - Lower end of the trained input power range (mean of I squared plus Q squared of the INT8 inputs).
   * - ``0x008``
     - 31:16
     - ``PWR_HI``
     - ``0x4000``
     - RW
     - SEQ
     - Upper end of the input power range.
   * - ``0x00C``
     - 7:0
     - ``HYST_ENTER``
     - 4
     - RW
     - SEQ
     - Windows out of range in a row that enter fallback, at least 1.
   * - ``0x00C``
     - 15:8
     - ``HYST_EXIT``
     - 4
     - RW
     - SEQ
     - Windows in range in a row that return from fallback, at least 1.
   * - ``0x00C``
     - 31:16
     - ``FILL_MARK``
     - 768
     - RW
     - SEQ
     - Window-store fill in T/2 samples above which a mixed batch runs on the fallback set alone.
   * - ``0x010``
     - 15:0
     - ``DIST_LO0``
     - 0
     - RW
     - SEQ
     - Lower end of the decision-distance range for windows of bank 0.
   * - ``0x010``
     - 31:16
     - ``DIST_HI0``
     - ``0xFFFF``
     - RW
     - SEQ
     - Upper end for bank 0.
   * - ``0x014``
     - 15:0
     - ``DIST_LO1``
     - 0
     - RW
     - SEQ
     - Lower end for bank 1.
   * - ``0x014``
     - 31:16
     - ``DIST_HI1``
     - ``0xFFFF``
     - RW
     - SEQ
     - Upper end for bank 1.
   * - ``0x100``
     - 0
     - ``PRIMARY``
     - 0
     - RW
     - direct
     - Primary bank. A change takes effect at the next window to be assigned.
   * - ``0x100``
     - 1
     - ``FB_EN``
     - 1
     - RW
     - direct
     - Allow fallback to the other bank.
   * - ``0x180``
     - 0
     - ``IDLE``
     - 0
     - RO
     - 
     - The sequencer is idle (not locked, no window in flight).
   * - ``0x180``
     - 1
     - ``FALLBACK``
     - 0
     - RO
     - 
     - The fallback state is active.
   * - ``0x180``
     - 3:2
     - ``LOAD_HOLD``
     - 0
     - RO
     - 
     - Banks that receive no new window because a load is requested.
   * - ``0x180``
     - 31:16
     - ``FILL``
     - 0
     - RO
     - 
     - Window-store fill in T/2 samples, counted in whole segments from the oldest segment a waiting
       window still reads.
   * - ``0x184``
     - 31:0
     - ``WINDOWS``
     - 0
     - RO
     - 
     - Windows issued in first-layer jobs, modulo 2 to the 32.
