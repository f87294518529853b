Soft demapper (``dmap``, block ``0x1000``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The configuration words of this block are the frame-level page. They are in the FRAME group and are kept
twice, as described in `Commit groups`_. A frame uses the page named in its descriptor from its first
symbol to its last LLR, so you can change the constellation, the labels and the LLR scale between
frames without touching frames in flight. The demapper builds the points of each page from its ring
fields. After reset it builds both pages one after the other, so ``BUILD_BUSY`` reads 1 after reset and
falls to 0 at most 140 clocks after ``rst_n`` rises. After a FRAME commit it rebuilds the newly active page,
which takes about 70 clocks. The first frame that takes the new page reaches the demapper long after that.
The page and modulation are read when the frame's header has been decided (see `Frame descriptors`_), and
the demapper waits for that decision when the first data symbols of a frame arrive early, which can happen
at low symbol rates.

The constellations are rings of points in the INT8 plane of the equalizer output. The reset values place
every modulation at unit average energy with the pilot at 64, the 16APSK ring ratio at 2.57 and the 32APSK
ratios at 2.84 and 5.27. QPSK and 8PSK carry Gray labels, and the APSK labels reset to the point number, so
you load the labels of your waveform before use. Point ``p`` of a modulation counts from the first point of
its inner ring, and inside a ring from the ring phase in the positive direction, as given in the design
document (Soft demapper, Constellation). The label's bit 0 is LLR 0 of the slot.

The control and status words are outside the pages. Bits that are not listed read as zero.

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
     - 31:0
     - ``MODE_MOD``
     - 0xFFAA5500
     - RW
     - FRAME
     - Mode table. Bits ``2m+1:2m`` give the modulation of mode ``m`` (0 QPSK, 1 8PSK, 2 16APSK, 3 32APSK). The frame unit reads it to fill the frame descriptor.
   * - ``0x004``
     - 7:0
     - ``QPSK_RAD``
     - 128
     - RW
     - FRAME
     - QPSK ring radius in half INT8 steps.
   * - ``0x004``
     - 15:8
     - ``QPSK_PHASE``
     - 24
     - RW
     - FRAME
     - QPSK phase of point 0 in steps of 2*pi/192, taken modulo 192.
   * - ``0x004``
     - 23:16
     - ``8PSK_RAD``
     - 128
     - RW
     - FRAME
     - 8PSK ring radius.
   * - ``0x004``
     - 31:24
     - ``8PSK_PHASE``
     - 0
     - RW
     - FRAME
     - 8PSK phase of point 0.
   * - ``0x008``
     - 7:0
     - ``16APSK_RAD1``
     - 56
     - RW
     - FRAME
     - 16APSK inner ring (4 points) radius.
   * - ``0x008``
     - 15:8
     - ``16APSK_PHASE1``
     - 24
     - RW
     - FRAME
     - 16APSK inner ring phase.
   * - ``0x008``
     - 23:16
     - ``16APSK_RAD2``
     - 144
     - RW
     - FRAME
     - 16APSK outer ring (12 points) radius.
   * - ``0x008``
     - 31:24
     - ``16APSK_PHASE2``
     - 8
     - RW
     - FRAME
     - 16APSK outer ring phase.
   * - ``0x00C``
     - 7:0
     - ``32APSK_RAD1``
     - 31
     - RW
     - FRAME
     - 32APSK inner ring (4 points) radius.
   * - ``0x00C``
     - 15:8
     - ``32APSK_PHASE1``
     - 24
     - RW
     - FRAME
     - 32APSK inner ring phase.
   * - ``0x00C``
     - 23:16
     - ``32APSK_RAD2``
     - 88
     - RW
     - FRAME
     - 32APSK middle ring (12 points) radius.
   * - ``0x00C``
     - 31:24
     - ``32APSK_PHASE2``
     - 8
     - RW
     - FRAME
     - 32APSK middle ring phase.
   * - ``0x010``
     - 7:0
     - ``32APSK_RAD3``
     - 163
     - RW
     - FRAME
     - 32APSK outer ring (16 points) radius.
   * - ``0x010``
     - 15:8
     - ``32APSK_PHASE3``
     - 0
     - RW
     - FRAME
     - 32APSK outer ring phase.
   * - ``0x010``
     - 22:16
     - ``PILOT_AMP``
     - 64
     - RW
     - FRAME
     - Amplitude of the equalized pilot point (``PILOT_AMP``, 0) in INT8 steps.
   * - ``0x010``
     - 26:24
     - ``NVAR_LOG2``
     - 5
     - RW
     - FRAME
     - Pilots per noise-variance block, 2 to the ``NVAR_LOG2``. Values below 2 act as 2.
   * - ``0x014``
     - 7:0
     - ``LLR_SCALE``
     - 32
     - RW
     - FRAME
     - LLR steps per nat of max-log LLR, unsigned with 4 fraction bits (32 is 2.0). Zero gives zero LLRs.
   * - ``0x014``
     - 15:8
     - ``LABEL_QPSK``
     - 0xB4
     - RW
     - FRAME
     - Label of QPSK point ``p`` at bits ``2p+1:2p`` of the field.
   * - ``0x018``
     - 23:0
     - ``LABEL_8PSK``
     - 0x97E4C8
     - RW
     - FRAME
     - Label of 8PSK point ``p`` at bits ``3p+2:3p`` of the field.
   * - ``0x01C``
     - 31:0
     - ``LABEL_16APSK_0``
     - 0x76543210
     - RW
     - FRAME
     - Labels of 16APSK points 0 to 7, point ``p`` at bits ``4p+3:4p``.
   * - ``0x020``
     - 31:0
     - ``LABEL_16APSK_1``
     - 0xFEDCBA98
     - RW
     - FRAME
     - Labels of 16APSK points 8 to 15, point ``p`` at bits ``4(p-8)+3:4(p-8)``.
   * - ``0x024``
     - 29:0
     - ``LABEL_32APSK_0``
     - 0x0A418820
     - RW
     - FRAME
     - Labels of 32APSK points 0 to 5, point ``p`` at bits ``5p+4:5p``.
   * - ``0x028``
     - 29:0
     - ``LABEL_32APSK_1``
     - 0x16A4A0E6
     - RW
     - FRAME
     - Labels of 32APSK points 6 to 11.
   * - ``0x02C``
     - 29:0
     - ``LABEL_32APSK_2``
     - 0x2307B9AC
     - RW
     - FRAME
     - Labels of 32APSK points 12 to 17.
   * - ``0x030``
     - 29:0
     - ``LABEL_32APSK_3``
     - 0x2F6AD272
     - RW
     - FRAME
     - Labels of 32APSK points 18 to 23.
   * - ``0x034``
     - 29:0
     - ``LABEL_32APSK_4``
     - 0x3BCDEB38
     - RW
     - FRAME
     - Labels of 32APSK points 24 to 29.
   * - ``0x038``
     - 9:0
     - ``LABEL_32APSK_5``
     - 0x3FE
     - RW
     - FRAME
     - Labels of 32APSK points 30 and 31.
   * - ``0x100``
     - 0
     - ``NVAR_CLEAR``
     - 0
     - RW
     - direct
     - Writing 1 clears both pilot blocks and both valid flags, so both estimates follow the carrier unit again.
   * - ``0x100``
     - 1
     - ``NVAR_HOLD``
     - 0
     - RW
     - direct
     - While 1, pilots are ignored and the estimates only follow the carrier unit's seed.
   * - ``0x180``
     - 15:0
     - ``NVAR0``
     - 256
     - RO
     - 
     - Noise-variance estimate of bank 0, INT8 squared per complex symbol.
   * - ``0x180``
     - 31:16
     - ``NVAR1``
     - 256
     - RO
     - 
     - Noise-variance estimate of bank 1.
   * - ``0x184``
     - 1:0
     - ``NVAR_VALID``
     - 0
     - RO
     - 
     - Bit ``b`` is 1 once bank ``b`` has closed a pilot block.
   * - ``0x184``
     - 2
     - ``BUILD_BUSY``
     - 1
     - RO
     - 
     - A constellation build is running or pending. It reads 1 after reset.

A write of ``NVAR_CLEAR`` wins over a pilot block that closes in the clock in which the write lands. That
block is discarded, and both estimates follow the carrier unit from the next clock.

Decision-distance report
""""""""""""""""""""""""

The distance that the sequencer's fallback rule uses (``DIST_LO0`` to ``DIST_HI1``) is reported by the
demapper once per window, in window order, for every window whose last symbol it accepts. The report gives
the window's bank, the count ``n`` of its data symbols that are not erased, and the sum ``D`` over those
symbols of the nearest squared distance

``d = min_p ((2*y_i - x_p)^2 + (2*y_q - y_p)^2)``

where ``(y_i, y_q)`` is the INT8 symbol and ``(x_p, y_p)`` runs over the points of the frame's modulation
in half INT8 steps, as in the constellation registers. The distance unit is therefore a quarter of an INT8
step squared, and ``d`` is at most 522,242. Pilot, unique-word, header and
erased symbols add nothing, so a window of those alone reports ``n = 0``, which the sequencer reads as
"none". ``n`` is at most ``STEP``. The sequencer waits for a report that it needs, so the time at which a
report arrives never changes a fallback decision.

The LLR stream that the block drives is specified in `LLR stream`_.
