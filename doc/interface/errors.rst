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
   * - Any access to an unmapped block (``0x1400`` to ``0xFFFF``)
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
     - ``dec`` ``DEC_STAGES`` is above 4.
   * - FRAME
     - 1
     - ``fsc`` ``UW_LEN`` is below 32 or above 128.
   * - FRAME
     - 2
     - ``fsc`` ``HDR_REP`` is even (0 included).
   * - FRAME
     - 3
     - ``fsc`` ``FRAME_LEN`` is below 256.
   * - FRAME
     - 5
     - ``FRAME_LEN`` is not a multiple of the ``seq`` ``STEP``, or is above ``1,900 * STEP`` (active, and
       shadow when a SEQ commit is checked, pending or requested in the same clock).
   * - FRAME
     - 6
     - ``PILOT_LEN`` is not 0 and ``PILOT_SPACING`` is below 8.
   * - FRAME
     - 7
     - ``CONFIRM_N`` or ``MISS_N`` is 0.
   * - FRAME
     - 8
     - ``PILOT_LEN`` is not 0 and ``FRAME_LEN`` is above ``6 * COLS * (PILOT_SPACING + PILOT_LEN)``
       (96 and 24 pilot periods in the large and small builds), so no frame holds more than
       ``6 * COLS`` pilot blocks.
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
       the same clock) is not a multiple of ``STEP``, or is above ``1,900 * STEP``.
   * - SEQ
     - 6
     - ``spad`` ``CAP_MODE`` is not 0 and ``CAP_SIZE`` is 0, or ``CAP_MODE`` is 3.
   * - SEQ
     - 7
     - ``HYST_ENTER`` or ``HYST_EXIT`` is 0.
   * - SEQ
     - 8
     - ``DIST_LAG`` is not larger than the batch size (``BATCH``, or ``COLS`` when ``BATCH`` is 0).

FRAME code 4 is never reported. It stands for a frame too short for its unique word and header, but
``UW_LEN`` + 4 x ``HDR_REP`` is at most 188 once codes 1 and 2 pass, so every frame length that passes
code 3 also passes it. The other codes that are not listed are reserved and never reported.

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
     - Symbol timing lost lock, at every fall of ``str_lock``. This includes the fall that an input stop
       forces (timing recovery section), although the lock detector keeps its decision there and lock
       returns when the input does.
   * - 4
     - ``CYCLE_SLIP``
     - A carrier cycle slip was detected.
   * - 5
     - ``OVERFLOW``
     - The window store dropped a segment, or a frame was dropped because its descriptor entry was held
       or the sequencer's record queues had no room for it.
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
     - The ADC input stopped for longer than the front-end input-idle timeout (``IDLE_TIMEOUT``).

Load errors
~~~~~~~~~~~

The loader reports the result of the last load request in ``LOAD_RESULT`` of its status word (see the
scratchpad section). A load request is refused without any effect on either bank when it names the primary
bank (``PRIMARY_NOW``) while that bank is valid, or when a load is already waiting or running. A refused
request is counted in ``LOAD_REFUSED`` and raises the ``LOAD_REFUSED`` interrupt. A load of the primary bank
while it is invalid is accepted, because no window can use it, so a load of bank 0 right after reset is
accepted. A read error response (SLVERR or DECERR) during a load aborts it. A load that was aborted, or
whose magic number or layer counts are wrong, leaves the bank invalid, is counted in ``LOAD_ERR`` and
raises ``LOAD_ERR``. An invalid bank is never used for a window.
