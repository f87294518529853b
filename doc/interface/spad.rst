Scratchpad and loader (``spad``, block ``0x0E00``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The capture and memory-source settings are in the SEQ group. Capture and memory-sourced windows are not
built in this release, so those fields are stored with no effect and ``CAP_PTR`` and ``CAP_SEQ`` read 0. A
bank load is requested through the control words and runs in service. From the request on, the sequencer assigns no further window to the bank, and
the load starts once no issued or pending job uses it. The image format is given in `AXI4 manager`_. Bits
that are not listed read as zero.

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
     - 31:6
     - ``CAP_BASE``
     - 0
     - RW
     - SEQ
     - Capture ring base byte address, 64-byte aligned (bits 5 to 0 read 0).
   * - ``0x004``
     - 31:6
     - ``CAP_SIZE``
     - 0
     - RW
     - SEQ
     - Capture ring size in bytes, a multiple of 64.
   * - ``0x008``
     - 1:0
     - ``CAP_MODE``
     - 0
     - RW
     - SEQ
     - Capture: 0 off, 1 INT8 input windows, 2 equalized output symbols.
   * - ``0x008``
     - 4
     - ``MEM_SRC``
     - 0
     - RW
     - SEQ
     - Take input windows from memory instead of the live stream.
   * - ``0x00C``
     - 31:6
     - ``SRC_BASE``
     - 0
     - RW
     - SEQ
     - Byte address of the first memory-sourced window, 64-byte aligned.
   * - ``0x010``
     - 15:0
     - ``SRC_COUNT``
     - 0
     - RW
     - SEQ
     - Memory-sourced windows to run.
   * - ``0x100``
     - 31:6
     - ``LOAD_ADDR``
     - 0
     - RW
     - direct
     - Bank image base byte address, 64-byte aligned.
   * - ``0x104``
     - 0
     - ``LOAD_BANK``
     - 0
     - RW
     - direct
     - Bank to load.
   * - ``0x104``
     - 8
     - ``LOAD_START``
     - 0
     - RW
     - direct
     - A write of this word with the bit set requests a load of ``LOAD_BANK`` from ``LOAD_ADDR``.
   * - ``0x180``
     - 1:0
     - ``BANK_VALID``
     - 0
     - RO
     - 
     - Bank 0 and bank 1 hold a valid image.
   * - ``0x180``
     - 4
     - ``LOAD_BUSY``
     - 0
     - RO
     - 
     - A load is waiting for its bank or running.
   * - ``0x180``
     - 5
     - ``LOAD_TARGET``
     - 0
     - RO
     - 
     - Bank of the running or last load.
   * - ``0x180``
     - 11:8
     - ``LOAD_RESULT``
     - 0
     - RO
     - 
     - Result of the last load request: 0 none, 1 done, 2 read error, 3 bad magic number, 4 bad layer counts, 5 refused (primary bank), 6 refused (load running). It reads 0 from an accepted request until that load ends. A refusal in the clock in which a load ends sets 6, and the load's outcome is still counted and interrupts.
   * - ``0x184``
     - 31:0
     - ``CAP_PTR``
     - 0
     - RO
     - 
     - Byte offset in the ring of the next capture write.
   * - ``0x188``
     - 31:0
     - ``CAP_SEQ``
     - 0
     - RO
     - 
     - Sequence number of the last window captured.

Load checks
"""""""""""

When a load ends, ``LOAD_RESULT`` takes the first code of this table whose condition holds. Only code 1
leaves the bank valid.

.. list-table::
   :header-rows: 1

   * - ``LOAD_RESULT``
     - Condition
   * - 2, read error
     - A beat of the load returned SLVERR or DECERR
   * - 3, bad magic number
     - Bits 31 to 0 of beat 0 are not ``0x31424B50``
   * - 4, bad layer counts
     - The layer count ``L`` is not 1 to 4, or for some layer ``l`` below ``L``: ``K`` is not 1 to 64,
       ``N`` is not 1 to ``ROWS``, the first weight word plus ``K`` is above 256, ``K`` of layer 0 differs
       from the sequencer's active ``K1``, ``K`` of a later layer differs from ``N`` of the layer before,
       or ``N`` of layer ``L - 1`` differs from the sequencer's active ``STEP``
   * - 1, done
     - None of the above

Commit the sequencer's window geometry before you load a bank, because the checks use the active ``K1``
and ``STEP``. After reset both banks are invalid and ``PRIMARY`` is 0, so a load of bank 0 is refused. To
fill both banks, write ``PRIMARY`` to 1, load bank 0, write ``PRIMARY`` to 0 and load bank 1.
