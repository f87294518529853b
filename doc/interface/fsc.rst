Frame sync and carrier (``fsc``, block ``0x0A00``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The frame sync unit is configured in the FRAME group, so a change of the frame layout, the unique word or
the carrier loop takes effect at a frame start, or at once while frame sync is not locked. A FRAME commit
that lands while the unit is searching or confirming also restarts the search, because a candidate found
under the old layout means nothing under the new one. The frame's modulation comes from the mode table in
the frame-level page of the ``dmap`` block. Bits that are not listed read as zero.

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
     - ``UW_PAT0``
     - ``0xF3C2A64B``
     - RW
     - FRAME
     - Unique-word pattern bits 31 to 0. Bit ``k`` of the 128-bit pattern is symbol ``k``, 1 sent as -1.
   * - ``0x004``
     - 31:0
     - ``UW_PAT1``
     - ``0x1EE69D58``
     - RW
     - FRAME
     - Pattern bits 63 to 32.
   * - ``0x008``
     - 31:0
     - ``UW_PAT2``
     - 0
     - RW
     - FRAME
     - Pattern bits 95 to 64.
   * - ``0x00C``
     - 31:0
     - ``UW_PAT3``
     - 0
     - RW
     - FRAME
     - Pattern bits 127 to 96.
   * - ``0x010``
     - 7:0
     - ``UW_LEN``
     - 64
     - RW
     - FRAME
     - Unique-word length in symbols, 32 to 128.
   * - ``0x010``
     - 11:8
     - ``HDR_REP``
     - 3
     - RW
     - FRAME
     - Repeats of each mode bit in the header, odd, 1 to 15.
   * - ``0x010``
     - 15:12
     - ``CONFIRM_N``
     - 2
     - RW
     - FRAME
     - Frames after the first detection in which the unique word must be found again before lock, 1 to 15.
   * - ``0x010``
     - 19:16
     - ``MISS_N``
     - 3
     - RW
     - FRAME
     - Missed unique words in a row that declare loss of lock, 1 to 15.
   * - ``0x010``
     - 24
     - ``FREQ_EN``
     - 1
     - RW
     - FRAME
     - Load the coarse frequency estimate of the unique-word peak into the carrier loop at acquisition. When 0 the loop starts from zero frequency.
   * - ``0x014``
     - 15:0
     - ``FRAME_LEN``
     - 2048
     - RW
     - FRAME
     - Frame length in symbols, at least 256, a multiple of the window step.
   * - ``0x014``
     - 23:16
     - ``PILOT_LEN``
     - 16
     - RW
     - FRAME
     - Pilot symbols per block, 0 for none.
   * - ``0x018``
     - 15:0
     - ``PILOT_SPACING``
     - 512
     - RW
     - FRAME
     - Data symbols between pilot blocks. The unit needs at least 8 when ``PILOT_LEN`` is not 0.
   * - ``0x01C``
     - 15:0
     - ``ACCEPT_FRAC``
     - ``0x4000``
     - RW
     - FRAME
     - Peak acceptance fraction, unsigned with 16 fraction bits, of the squared window energy.
   * - ``0x01C``
     - 19:16
     - ``CORR_SHIFT``
     - 7
     - RW
     - FRAME
     - Right shift from the 16-bit T/2 sample to the 8-bit correlator symbol.
   * - ``0x020``
     - 15:0
     - ``CAR_KP``
     - ``0x6000``
     - RW
     - FRAME
     - Carrier loop phase gain per block, unsigned with 16 fraction bits.
   * - ``0x020``
     - 31:16
     - ``CAR_KI``
     - ``0x1000``
     - RW
     - FRAME
     - Carrier loop frequency gain per block, in 2 to the minus 24 turn per symbol per turn of phase error.
   * - ``0x024``
     - 15:0
     - ``SLIP_THRESH``
     - ``0x2000``
     - RW
     - FRAME
     - Block phase error, in units of 1/65536 turn, beyond which a cycle slip is reported in lock. The loop then takes the whole error as a phase step and leaves its frequency alone.
   * - ``0x024``
     - 19:16
     - ``SNR_AVG``
     - 6
     - RW
     - FRAME
     - Pilots and pilot pairs per signal and noise estimate, 2 to the ``SNR_AVG``. Values below 2 act as 2 and above 12 as 12.
   * - ``0x024``
     - 23:20
     - ``FLL_SHIFT``
     - 1
     - RW
     - FRAME
     - Frequency pull-in gain before lock, 2 to the minus ``FLL_SHIFT``.
   * - ``0x024``
     - 27:24
     - ``NVAR_SHIFT``
     - 8
     - RW
     - FRAME
     - Right shift from the 16-bit T/2 sample to INT8 for the pilot power estimates. Program it equal to the sequencer's ``QSHIFT``.
   * - ``0x100``
     - 0
     - ``RELOCK``
     - 0
     - RW
     - direct
     - A write with this bit set drops lock and restarts the search.
   * - ``0x100``
     - 1
     - ``CAR_HOLD``
     - 0
     - RW
     - direct
     - Hold the carrier loop state. The rotator keeps turning at the held frequency.
   * - ``0x180``
     - 1:0
     - ``STATE``
     - 0
     - RO
     - 
     - Frame sync state: 0 search, 1 confirm, 2 lock.
   * - ``0x180``
     - 7:4
     - ``MODE``
     - 0
     - RO
     - 
     - Mode of the last descriptor written.
   * - ``0x180``
     - 31:16
     - ``FRAME_NUM``
     - 0
     - RO
     - 
     - Number of the frame the flywheel is in, modulo 65536.
   * - ``0x184``
     - 31:0
     - ``FREQ``
     - 0
     - RO
     - 
     - Carrier frequency, two's complement, in turns per symbol times 2 to the 32.
   * - ``0x188``
     - 15:0
     - ``PHASE_ERR``
     - 0
     - RO
     - 
     - Phase error of the last block that updated the loop, two's complement, 1/65536 turn.
   * - ``0x18C``
     - 15:0
     - ``SIG_POW``
     - 0
     - RO
     - 
     - Pilot signal power of the last estimate, INT8 squared (see ``NVAR_SHIFT``).
   * - ``0x18C``
     - 31:16
     - ``NOISE_POW``
     - 0
     - RO
     - 
     - Pilot noise power per complex symbol of the last estimate, INT8 squared, saturating at 65535.

The status words are sampled as any status word is. ``SIG_POW`` is updated after every ``2^SNR_AVG``
pilots and ``NOISE_POW`` after every ``2^SNR_AVG`` pairs of consecutive pilots, and the pilot SNR is
``10 log10(SIG_POW / NOISE_POW)`` dB. Both come from the derotated on-time pilot samples quantized as the
sequencer quantizes them, so ``NOISE_POW`` is in the units of the demapper's noise variance when
``NVAR_SHIFT`` equals ``QSHIFT``.
