The statistics block at ``0x1200`` holds 29 counters of 32 bits, one word each. A counter adds the events
its unit reports in every clock (0 to 7 per clock) and saturates at ``0xFFFFFFFF``. A write of any value
with at least one byte strobe set clears the counter. When a clear lands in a clock in which events are
counted, the counter takes the count of that clock, so no event is lost. Counters reset to 0. Words from
``0x074`` to ``0x1FC`` are undefined.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Source
     - Counts
   * - ``0x000``
     - ``FRAME_LOCK``
     - ``fsc``
     - Entries into frame lock.
   * - ``0x004``
     - ``FRAME_LOST``
     - ``fsc``
     - Losses of frame lock.
   * - ``0x008``
     - ``TIMING_SKIP``
     - ``str``
     - Skip slips (a symbol missing).
   * - ``0x00C``
     - ``TIMING_INSERT``
     - ``str``
     - Insert slips (an extra symbol).
   * - ``0x010``
     - ``CYCLE_SLIP``
     - ``fsc``
     - Pilot blocks whose phase error passed the cycle-slip threshold.
   * - ``0x014``
     - ``ERASED_SYM``
     - ``dmap``
     - Data symbols sent with the erasure flag.
   * - ``0x018``
     - ``FB_WINDOW``
     - ``seq``
     - Windows that ran on the bank other than the primary bank of their assignment.
   * - ``0x01C``
     - ``FB_ENTRY``
     - ``seq``
     - Changes of the hysteresis state from NEURAL to FALLBACK.
   * - ``0x020``
     - ``OVERFLOW_SEG``
     - ``seq``
     - Window-store segments dropped on overflow. Padding segments after the end of a lock episode hold no
       symbol and are not counted.
   * - ``0x024``
     - ``CAP_DROP``
     - ``spad``
     - Captured windows dropped whole, in the cases that the capture section lists, and the records
       written but not published behind a write error.
   * - ``0x028``
     - ``UW_UNCONFIRMED``
     - ``fsc``
     - Unique-word candidates that were not confirmed.
   * - ``0x02C``
     - ``CLIP``
     - ``fe``
     - Clip events.
   * - ``0x030``
     - ``IMPULSE``
     - ``fe``
     - Impulse events.
   * - ``0x034``
     - ``DROPOUT``
     - ``fe``
     - Dropout events.
   * - ``0x038``
     - ``FRAME_OUT``
     - ``dmap``
     - Frames whose last beat left the LLR port.
   * - ``0x03C``
     - ``MIXED_FB``
     - ``seq``
     - Mixed batches run on the fallback set alone because the window store was above the fill mark.
   * - ``0x040``
     - ``FB_REDIRECT``
     - ``seq``
     - Windows whose desired bank was not usable and which took the other bank.
   * - ``0x044``
     - ``LOAD_DONE``
     - ``spad``
     - Bank loads completed with a valid image.
   * - ``0x048``
     - ``LOAD_ERR``
     - ``spad``
     - Bank loads that ended with a read error or an invalid image.
   * - ``0x04C``
     - ``LOAD_REFUSED``
     - ``spad``
     - Load requests refused (the valid primary bank, or a load already waiting or running).
   * - ``0x050``
     - ``NO_BANK``
     - ``seq``
     - Windows assigned while no bank was usable, which bypass the engine as erased placeholders.
   * - ``0x054``
     - ``CAP_WRITTEN``
     - ``spad``
     - Capture records written, counted when the last write response of the record returns.
   * - ``0x058``
     - ``CAP_ERR``
     - ``spad``
     - Capture write responses with SLVERR or DECERR.
   * - ``0x05C``
     - ``SRC_ERR``
     - ``seq``
     - Memory-sourced windows erased because a read of them got an error response.
   * - ``0x060``
     - ``SWAP_REFUSED``
     - ``seq``
     - Writes of ``PRIMARY`` refused because the named bank was invalid or under load.
   * - ``0x064``
     - ``FRAME_DROP``
     - ``fsc``, ``seq``
     - Frames dropped whole because no frame descriptor was free at their start, or because the
       sequencer's record queues had no room for them (one event of each unit per clock at most).
   * - ``0x068``
     - ``AGC_RELEARN``
     - ``fe``
     - Entries into AGC relearning after tagging lasted past its programmed limit.
   * - ``0x06C``
     - ``INPUT_IDLE``
     - ``fe``
     - Stops of the ADC input longer than the input-idle timeout (``IDLE_TIMEOUT``), one per stop.
   * - ``0x070``
     - ``SEG_ERASE``
     - ``fsc``
     - Unique words and pilot blocks of frames in lock that failed the carrier check of the data
       segments, whose neighbouring data segments are erased. Nothing is counted while ``SEG_OFF`` is set.

An event is counted in the clock in which the unit reports it, and a read issued in clock ``t`` returns
the count after the events of clock ``t + 1``.
