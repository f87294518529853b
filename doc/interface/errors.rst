Errors reach software in three ways: a bus response, a commit error code and an interrupt status bit.

Bus responses
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Response
     - Effect
   * - Any word of a mapped block, except the case below
     - OKAY
     - As defined for the word. Undefined words read 0 and ignore writes.
   * - Write to a configuration word of a group whose ``COMMIT`` bit reads 1
     - SLVERR
     - None, the shadow keeps its value.
   * - Any access to an unmapped block (``0x1400`` to ``0xFFFE``)
     - DECERR
     - None, a read returns 0.

Commit rules
~~~~~~~~~~~~

A commit request is refused when the shadow values of its group break a rule. When several rules are
broken, the lowest code is reported. Field names are those of the unit tables.

.. list-table::
   :header-rows: 1

   * - Group
     - Code
     - Refused when
   * - FRONT
     - 1
     - ``dec`` ``STAGES`` is above 4.
   * - FRAME
     - 1
     - ``fsc`` ``UW_LEN`` is below 32 or above 128.
   * - FRAME
     - 2
     - ``fsc`` ``HDR_REP`` is even or 0.
   * - FRAME
     - 3
     - ``fsc`` ``FRAME_LEN`` is below 256.
   * - FRAME
     - 4
     - ``FRAME_LEN`` is not above ``UW_LEN`` + 4 x ``HDR_REP``.
   * - FRAME
     - 5
     - ``FRAME_LEN`` is not a multiple of the ``seq`` ``STEP`` (active, and shadow when a SEQ commit is
       checked, pending or requested in the same clock).
   * - FRAME
     - 6
     - ``PILOT_LEN`` is not 0 and ``PILOT_SPACING`` is below 8.
   * - FRAME
     - 7
     - ``CONFIRM_N`` or ``MISS_N`` is 0.
   * - SEQ
     - 1
     - ``seq`` ``LEAD`` is not a multiple of 4.
   * - SEQ
     - 2
     - ``K1`` is not a multiple of 4, is 0 or is above 64.
   * - SEQ
     - 3
     - ``STEP`` is odd, below 2 or above 32.
   * - SEQ
     - 4
     - ``BATCH`` is above ``COLS``.
   * - SEQ
     - 5
     - The ``fsc`` ``FRAME_LEN`` (active, and shadow when a FRAME commit is checked, pending or requested in
       the same clock) is not a multiple of ``STEP``.
   * - SEQ
     - 6
     - ``spad`` ``CAP_MODE`` is not 0 and ``CAP_SIZE`` is 0, or ``CAP_MODE`` is 3.
   * - SEQ
     - 7
     - ``HYST_ENTER`` or ``HYST_EXIT`` is 0.
   * - SEQ
     - 8
     - ``DIST_LAG`` is not larger than the batch size (``BATCH``, or ``COLS`` when ``BATCH`` is 0).

Codes not listed are reserved for rules of the units that own them. They are given in those units' tables.

Interrupts
~~~~~~~~~~

Each source sets its bit of ``IRQ_STATUS`` in the clock after its event, whether or not it is enabled.
A bit stays set until software writes 1 to it. When a clear lands in the clock in which its source fires,
the bit stays set. ``irq`` is a register that is high while any bit set in ``IRQ_STATUS`` is also set in
``IRQ_ENABLE``, so it rises two clocks after an enabled event and falls in the clock after the clear or
the disable lands.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - ``CMT_ERR``
     - A commit request was refused.
   * - 1
     - ``FRAME_LOCK``
     - Frame sync entered lock.
   * - 2
     - ``FRAME_LOST``
     - Frame sync lost lock.
   * - 3
     - ``TIMING_LOST``
     - Symbol timing lost lock.
   * - 4
     - ``CYCLE_SLIP``
     - A carrier cycle slip was detected.
   * - 5
     - ``OVERFLOW``
     - The window store dropped a segment, or a frame was dropped because its descriptor entry was held.
   * - 6
     - ``LOAD_DONE``
     - A bank load completed with a valid image.
   * - 7
     - ``LOAD_ERR``
     - A bank load ended with a read error or an invalid image, and the bank is invalid.
   * - 8
     - ``LOAD_REFUSED``
     - A load request was refused.
   * - 9
     - ``CAP_DROP``
     - A captured window was dropped.
   * - 10
     - ``BUSY_CLEAR``
     - ``BUSY`` in ``COMMIT_STATUS`` went from 1 to 0.
   * - 11
     - ``FALLBACK``
     - The sequencer entered the fallback state.
   * - 12
     - ``CAP_ERR``
     - A capture write got an error response, and capture stopped.
   * - 13
     - ``SRC_DONE``
     - A memory-sourced run finished its last window.
   * - 14
     - ``SRC_ERR``
     - A memory-sourced request was refused, or a read of a memory-sourced window got an error response.
   * - 15
     - ``SWAP_REFUSED``
     - A write of ``PRIMARY`` named a bank that is invalid or under load, and the primary bank stayed as it was.
   * - 16
     - ``AGC_RELEARN``
     - The AGC started to relearn its power estimate because tagging lasted past its programmed limit.
   * - 17
     - ``INPUT_IDLE``
     - The ADC input stopped for longer than ``IDLE_TIMEOUT`` (``fe_input_idle`` rose).

Load errors
~~~~~~~~~~~

The loader reports the result of the last load request in ``LOAD_RESULT`` of its status word (see the
scratchpad table). A load request to the current primary bank, or a request while a load is running or
waiting, is refused without any effect on either bank, counted in ``LOAD_REFUSED`` and reported by the
``LOAD_REFUSED`` interrupt. A read error response (SLVERR or DECERR) during a load aborts it. A completed
load whose magic number or layer counts are wrong, or that was aborted, leaves the bank invalid, is counted
in ``LOAD_ERR`` and raises ``LOAD_ERR``. An invalid bank is never used for a window.
