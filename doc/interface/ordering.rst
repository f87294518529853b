Order inside the block is fixed by construction, so most requests never meet. The tables below list every
place where two requests can meet on one address or resource and give the outcome. Where the outcome is
"free", either order can happen and you must not rely on one. The register block rows describe the block
as built. The rows for the sequencer, the scratchpad and the frame unit state their specified behaviour.

Register access
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A read and a write of one register issue in the same clock
     - Both are served. The read returns the value before the write.
   * - A write issues and a read of the same register issues in a later clock
     - The read returns the written value, even if ``bvalid`` has not yet risen.
   * - Two writes to one register in consecutive clocks
     - Applied in issue order, so the later value stays. Partial strobes merge into the bytes they cover.
   * - Two writes to one control word in consecutive clocks
     - The word's strobe is high in two consecutive clocks, and the unit sees each value for one clock.
   * - A status word or counter changes in the clock a read samples it
     - The read returns the value of its sampling clock (``t + 2`` of the read).
   * - Write and read responses waiting at the same time
     - The two channels are independent. Responses of one channel return in issue order.
   * - ``awvalid`` and ``wvalid`` arrive in different clocks
     - The earlier half waits inside the block. The write issues with the later half.
   * - A read of a register issues while a write to it waits for its other half
     - The read returns the value before the write, because the write has not issued.
   * - A write to a read-only register or a status word
     - OKAY, ignored.
   * - Reset while a transfer is in flight
     - The transfer and its response are lost. The manager must be reset with the block.

Commits
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A commit request while the group's ``COMMIT`` bit reads 1
     - Absorbed by the commit under way. It is neither checked nor reported.
   * - A configuration write while the group's ``COMMIT`` bit reads 1
     - Refused with SLVERR. The shadow keeps the value that was checked.
   * - A configuration write that issues in the clock after the ``COMMIT`` write
     - Refused, because the request is decided before the write lands.
   * - Requests of several groups in one ``COMMIT`` write
     - Each group is checked and applied on its own. The frame length rule is checked across the FRAME and
       SEQ shadows as well as the active values.
   * - FRAME and SEQ commits both pending
     - Free which applies first. Every order leaves a valid frame length and step, and both can apply in
       one clock.
   * - The safe point occurs while the commit is still being checked
     - The commit is not applied at it. It applies at the first safe point from clock ``t + 8`` on.
   * - A FRAME commit while frames of the other page are in flight
     - Pending with ``BUSY`` set. Frames that start meanwhile take the current page. The commit applies at
       the first frame start in lock, or the first clock in which the frame unit ``STATE`` is not lock,
       after the last frame of that page has left the LLR port.
   * - A frame of a page starts and another of the same page leaves the demapper in one clock
     - The page count is unchanged.
   * - A frame that the sequencer does not take, while a FRAME commit waits for its page
     - The frame leaves the page count one clock after the sequencer's report, or never enters it when
       its header is decided after the report. A finish and a report of the same page in one clock lower
       the count by two.
   * - Loss of frame lock while a FRAME commit is pending
     - Every clock in which the frame unit ``STATE`` is not lock is a safe point, so the commit applies as
       soon as the other page has drained.
   * - A write that clears an error field lands in the clock of a refusal of that group
     - The field takes the new code.

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A counter is cleared in a clock in which it counts
     - The counter takes the count of that clock.
   * - Events arrive while a counter holds ``0xFFFFFFFF``
     - The counter stays at ``0xFFFFFFFF`` until it is cleared.
   * - An ``IRQ_STATUS`` clear lands in the clock its source fires
     - The bit stays set.
   * - An ``IRQ_ENABLE`` write lands in the clock a source fires
     - The status bit is set either way. ``irq`` follows the new enable from the next clock.
   * - Several sources fire in one clock
     - Each sets its own bit. ``irq`` is one level for all of them.

Weight banks, sequencer and capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A load request to the primary bank (``PRIMARY_NOW``) while it is valid
     - Refused. Neither bank changes, ``LOAD_RESULT`` reads 5, ``LOAD_REFUSED`` counts and interrupts.
   * - A load request to the primary bank while it is invalid
     - Accepted.
   * - A load request while a load is waiting or running
     - Refused in the same way with ``LOAD_RESULT`` 6. The running load continues.
   * - A load request to a bank that windows in flight still use
     - Accepted. No new window is assigned to the bank, and the load starts once no issued or pending job
       uses it, within two batches plus the job completion bound. ``LOAD_BUSY`` is set meanwhile.
   * - A window would fall back to the bank under load
     - It takes the primary bank when that is usable and is counted in ``FB_REDIRECT``. When neither bank
       is usable it has no bank and leaves as erased placeholders, counted in ``NO_BANK``.
   * - ``PRIMARY`` is written during a stalled batch
     - The batch keeps the banks its windows were assigned. An accepted swap applies from the next window
       to be assigned.
   * - ``PRIMARY`` names a bank that is under load or invalid
     - The swap is refused, ``PRIMARY_NOW`` stays, and ``SWAP_REFUSED`` counts and interrupts.
   * - A swap request lands a few clocks after a load request of the named bank
     - The swap is checked against ``LOAD_HOLD`` and ``BANK_VALID`` in its own clock. If it is accepted
       before ``LOAD_HOLD`` rises, the windows that follow desire a bank under load and take the other
       bank (``FB_REDIRECT``) until the load ends.
   * - A fallback decision needs the report of a window that the demapper has not finished
     - The assignment waits for the report, so the outcome does not depend on timing. A window of a dropped
       segment is held and does not wait, because its decision reads no distance.
   * - A read error response during a load
     - The load is aborted and the bank is invalid, even if later bursts return without error.
   * - Capture and a layer-1 job both want the window store in one clock
     - The layer-1 job reads. Capture uses clocks that no layer-1 job uses, and a window that cannot be
       written in time is dropped and counted in ``CAP_DROP``.
   * - Load and capture bursts on the AXI4 manager
     - Free between the two IDs. Bursts of one ID keep their order.
   * - The window store is full when new samples arrive
     - Whole segments are dropped and counted in ``OVERFLOW_SEG``. Every window that touches a dropped
       segment leaves as erasure placeholders, so the frame symbol count and order are kept.
   * - A frame starts in an episode while the sequencer's record queues lack room for its budget, or 16
       frames are in flight in the sequencer
     - The frame is dropped whole, reported as not taken (its entry is freed) and counted in
       ``FRAME_DROP``. The frames before and after it are whole.
   * - Windows are recorded while the record queues are nearly full
     - Each window is folded into a void run and leaves with every symbol erased, so no queue overflows.
   * - A frame starts in lock while the descriptor entry it needs is held by a frame in flight
     - The new frame is dropped whole and counted in ``FRAME_DROP``. The frame in flight keeps its entry
       and its mode.
   * - The first data symbols of a frame reach the demapper before its header is decided
     - The demapper holds them at its input until the descriptor is written, so they take the frame's own
       mode and page.
   * - ``MEM_SRC`` is committed while the live path runs
     - It is in the SEQ group, so it takes effect only once the sequencer is idle.
   * - A SEQ commit applies in the clock in which an episode starts or in one of the two after, while
       ``SEQ_IDLE`` still reads 1
     - The episode is abandoned, its frame is reported once as not taken and nothing of it reaches the
       LLR port. The frames around the commit follow SEQ commit and frame starts in the sequencer
       section.
   * - A SEQ commit and the start of a memory-sourced run both find ``SEQ_IDLE`` set
     - Both take effect. The run's entry clear comes no earlier than the commit's settle clear, so the run
       takes its words with the new values.
   * - ``RELOCK`` is written while frames are in flight
     - Frame sync drops lock at once. The sequencer lets issued jobs finish, completes the current frame
       with erased symbols and then sends nothing until lock returns.
   * - Frame sync declares loss of lock while no item arrives (input-idle timeout)
     - As for any loss of lock. The sequencer needs no further item. The open frame is completed with
       erased slots to its full count and ``tlast``, and its descriptor entry and page are released when
       that beat leaves.
   * - Lock falls while a frame's first on-time item waits for its midpoint
     - The frame is reported as not taken four clocks after the fall, and its entry is freed. The item
       never starts an episode, also when its midpoint arrives later.
