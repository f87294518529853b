Scratchpad and loader (``spad``, block ``0x0E00``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The scratchpad loads weight-bank images, captures windows into a memory ring and can run windows taken
from memory instead of the live stream. All three use the AXI4 manager, whose transactions and memory
formats are given in `AXI4 manager`_. The capture and memory-source settings are in the SEQ group, so they
change only at a SEQ commit while the sequencer is idle. Loads, the ring read pointer and the start of a
memory-sourced run are control words that act when they are written. Bits that are not listed read as
zero.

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
   * - ``0x00C``
     - 31:6
     - ``SRC_BASE``
     - 0
     - RW
     - SEQ
     - Byte address of the memory-sourced sample stream, 64-byte aligned.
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
   * - ``0x108``
     - 31:6
     - ``CAP_RD``
     - 0
     - RW
     - direct
     - Software read pointer of the capture ring, a byte offset from ``CAP_BASE`` in 64-byte units.
   * - ``0x10C``
     - 0
     - ``SRC_START``
     - 0
     - RW
     - direct
     - A write of this word with the bit set requests a memory-sourced run.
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
     - Result of the last load request or load end: 0 none, 1 done, 2 read error, 3 bad magic number,
       4 bad layer counts, 5 refused (valid primary bank), 6 refused (load waiting or running). See
       `Bank loads`_.
   * - ``0x180``
     - 12
     - ``CAP_STOPPED``
     - 0
     - RO
     - 
     - Capture stopped after a write error. It clears at the next SEQ commit.
   * - ``0x180``
     - 13
     - ``CAP_BUSY``
     - 0
     - RO
     - 
     - A capture record is buffered or being written.
   * - ``0x180``
     - 14
     - ``SRC_BUSY``
     - 0
     - RO
     - 
     - A memory-sourced run is active.
   * - ``0x180``
     - 17:16
     - ``SRC_RESULT``
     - 0
     - RO
     - 
     - Result of the last ``SRC_START``: 0 none or running, 1 done, 2 done with read errors, 3 refused.
   * - ``0x184``
     - 31:0
     - ``CAP_PTR``
     - 0
     - RO
     - 
     - Byte offset from ``CAP_BASE`` at which the next record will be written, a multiple of 64.
   * - ``0x188``
     - 31:0
     - ``CAP_SEQ``
     - 0
     - RO
     - 
     - Windows offered to capture since the last SEQ commit, modulo 2 to the 32, written or dropped.

Bank loads
""""""""""

A write of ``LOAD_START`` requests a load of ``LOAD_BANK`` from ``LOAD_ADDR``. The request is refused with
``LOAD_RESULT`` 6 while another load waits or runs, and with ``LOAD_RESULT`` 5 when ``LOAD_BANK`` is the
sequencer's ``PRIMARY_NOW`` and that bank is valid. A load of the primary bank while it is invalid is
accepted, because no window can use it. After reset both banks are invalid and ``PRIMARY`` is 0, so you can load
bank 0, then bank 1, and the sequencer starts on bank 0. An in-service update loads the bank that is not
primary and then swaps ``PRIMARY``.

For a ``LOAD_START`` write that issues in clock ``t``, the request is decided in clock ``t + 3``, and
``LOAD_RESULT``, ``LOAD_BUSY`` and ``LOAD_TARGET`` show the decision from clock ``t + 4``. An accepted
request sets ``LOAD_RESULT`` to 0. From then on the sequencer assigns no further window to the bank, and
the load starts once no issued or pending job uses it. The load keeps the bank and address of its request,
so writes of ``LOAD_ADDR`` and ``LOAD_BANK`` while it waits or runs only prepare the next request.

When a load ends, ``LOAD_RESULT`` takes the first code of this table whose condition holds, also when a
refusal (6) was reported while the load ran. Only code 1 leaves the bank valid. A refusal that is decided
in the clock in which a load ends sets ``LOAD_RESULT`` to 6, and the load's outcome is then seen only in
``BANK_VALID``, its counter and its interrupt.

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

Commit the sequencer's window geometry before you load a bank, because the checks use the ``K1`` and
``STEP`` that are active in the clock in which the load ends.

Capture
"""""""

With ``CAP_MODE`` 1 or 2, every window that the sequencer produces is offered to capture in window order,
placeholders included. Mode 1 offers each window's ``K1`` INT8 input samples as they sit in the window
store. Mode 2 offers its ``STEP`` equalized output symbols, the last layer's INT8 outputs as they leave the
output buffer. Each window offered takes the next sequence number and becomes one record of the capture
ring (`Capture ring`_). A record is either written whole or dropped whole, and the records that are
written keep their order. Capture never holds the live path back.

A record is written at ``CAP_PTR``. When its last write response returns OKAY, ``CAP_PTR`` moves to the end
of the record, ``(Q + R) mod S`` for a record placed at ``Q``, ``CAP_WRITTEN`` counts it, and you can read it. The ring
between ``CAP_RD`` and ``CAP_PTR`` holds the records that you have not yet consumed, and it is empty when
the two are equal. Advance ``CAP_RD`` past each record that you have read. A record starts at the write
position ``P`` that follows the records already started, and needs ``S = CAP_SIZE``,
``D = (CAP_RD - P) mod S`` (``S`` when they are equal), and

.. list-table::
   :header-rows: 1

   * - Case
     - Record placed at
     - Written when
   * - ``P + R <= S``
     - ``P``, and the next position is ``(P + R) mod S``
     - ``R < D``
   * - ``P + R > S`` (wrap)
     - 0, and the tail from ``P`` to ``S`` is skipped
     - ``S - P + R < D``

So ``CAP_PTR`` never catches up with ``CAP_RD`` from behind. Every record between two SEQ commits has the
same length, so you find the next record the same way: when ``CAP_RD + R`` would pass ``S``, the record
is at offset 0.

A ring holds records only when ``S`` is at least ``2 * R``. A smaller ring (``CAP_SIZE`` 64 or 128 at
``R`` 64, or 192 at ``R`` 128, for example) takes no record, and ``CAP_PTR`` stays at 0. The placement
rule alone would put one record in such a ring and never a second, because a second record could only be
placed by a wrap from ``P = R``, and that case is written only when ``S < D``, which never holds.

A record is dropped, counted in ``CAP_DROP`` and the ``CAP_DROP`` interrupt raised, in each of these cases.
Its sequence number is still used, so the gap shows in the records that follow.

* When the window is offered, the capture buffer has no room for the whole record.
* In input mode, the window's samples cannot all be read from the window store before the writer reuses
  the oldest segment of the window (see below), or the window finds 8 batches or 1,024 windows (256 in
  the small build) already waiting to be read.
* In input mode, the sequencer restarts after a lock episode while the window's samples are being read.
* When the record's write is due to start, the ring has no room for it under the rule above. The check
  uses the value of ``CAP_RD`` in that clock. A memory-sourced run waits for room instead.
* When the record's write is due to start, the ring is shorter than ``2 * R`` bytes, in live capture and
  in a memory-sourced run alike.
* Capture is stopped (``CAP_STOPPED``).

The capture buffer of output mode holds 32 data beats and 16 records, which is 16 records at ``STEP``
16 (two data beats each).

A write response of SLVERR or DECERR counts in ``CAP_ERR``, raises the ``CAP_ERR`` interrupt and sets
``CAP_STOPPED``. The record that got it is not published, so ``CAP_PTR`` stays at its start. The records
already started behind it are written but not published, and they are counted in ``CAP_DROP`` (or in
``CAP_ERR`` when they get an error response of their own). Capture stays stopped, dropping and counting every later record, until the next SEQ commit.

In input mode a window is offered once it has joined a batch, because the record carries the bank of
its tags. Its ``K1 / 4`` store words are then read one per clock, only in clocks in which no first-layer
job reads the store, so capture never changes the job schedule. The samples stay readable after the
window has been fetched for its job, until the writer starts the segment that takes over the window's
oldest ring slot. A window needs ``K1 / 4`` free clocks, so when the input runs near the engine's capacity
the free clocks do not suffice for every window, and records are dropped. A window whose span touches a dropped
segment, lies before the start of the lock episode, or that has no bank is captured as a placeholder
(zero samples, erased bit set). A window that is discarded on loss of lock is captured as it was stored,
with the erased bit set when any of its samples is tagged. Windows still waiting for the store when the
sequencer restarts after a lock episode are not offered, and a window that is being read at the restart
is dropped whole.

A SEQ commit sets ``CAP_PTR`` and ``CAP_SEQ`` to 0 and clears ``CAP_STOPPED``, so write ``CAP_RD`` to 0
with it. Wait for ``CAP_BUSY`` to fall before the commit. If a commit finds it high, the records that have
not started are discarded and those in flight are written but not published, and neither is counted.

Memory-sourced windows
""""""""""""""""""""""

A memory-sourced run takes its windows from a T/2 sample stream in memory (`Memory-sourced stream`_)
instead of the live stream, runs them through the network and captures every output record. A write of
``SRC_START`` starts a run of ``SRC_COUNT`` windows. It is accepted only while the sequencer ``IDLE``
status is set, the active ``CAP_MODE`` is 2 and no run is active. Otherwise it is refused:
``SRC_RESULT`` reads 3 and the ``SRC_ERR`` interrupt is raised, and no counter changes. An accepted start
sets ``SRC_BUSY`` and ``SRC_RESULT`` 0, and a start with ``SRC_COUNT`` 0 ends at once with
``SRC_RESULT`` 1 and the ``SRC_DONE`` interrupt.

During a run the sequencer ignores the live stream and the sequencer is not idle, so a SEQ commit waits
for the run to end. The windows take their bank as live windows do, from the power metric and the
hysteresis (no distance report is used, so the distance is "none"), and run in batches of the usual size.
No symbol of the run reaches the LLR port, during the run or after its end, whatever becomes of its
records. Capture holds the output buffer back when its buffer or the ring is full, so no record is
dropped for want of room and every window of the run is captured, unless the ring is shorter than
``2 * R`` bytes (every record is then dropped, see `Capture`_) or a write error stops capture. Each
record carries frame number 0 and window index ``w mod 256`` for window ``w`` of the run, and its
sequence number continues the count since the last SEQ commit.

A read of the stream that returns SLVERR or DECERR erases every window whose samples came from the failed
burst. Such a window leaves as a placeholder (every output symbol erased, data zero), counts once in
``SRC_ERR`` and raises the ``SRC_ERR`` interrupt. The run goes on with the next window.

The run ends once every symbol of its last window has left the output buffer, every record of the run
has been written, dropped or failed, with no write response outstanding, and the whole stream has been
read. ``SRC_BUSY`` then clears, ``SRC_RESULT`` reads 1, or 2 when a window was erased for a read error,
and the ``SRC_DONE`` interrupt is raised. A write error leaves ``SRC_RESULT`` at 1, so read
``CAP_STOPPED`` to find it. When ``SRC_BUSY`` reads 0, every window of the run has been
counted, in ``CAP_WRITTEN`` when its record was published, in ``CAP_ERR`` once for each error response
that its record got, and otherwise in ``CAP_DROP``, and ``CAP_SEQ`` has grown by ``SRC_COUNT``.

The start is decided in the clock after the write. The stream is read with up to four bursts of ID 1
outstanding, each only when a 32-beat buffer has room for it, and its words enter the window store no
faster than the ring frees segments, so no segment is dropped during a run. The run uses a lead of 0 and
an ``ERASE_REACH`` of the whole window whatever the registers hold, and it marks no sample as lying before
or after the episode. A window is counted in ``SRC_ERR`` when its record is built by the sequencer, which
is before its output record is written. You must keep reading the ring during a run (advance ``CAP_RD``),
because capture holds the run back while the ring is full and the run ends only when every record has
left.

Requests that meet
""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``CAP_RD`` is written in the clock in which a record's ring check is made
     - The check uses the old value.
   * - A record's last write response and a SEQ commit in one clock
     - The commit wins: the record is not published and ``CAP_PTR`` reads 0.
   * - ``SRC_START`` is written while a run is active or a start is being decided
     - Refused (``SRC_RESULT`` 3, ``SRC_ERR`` interrupt). The active run is not disturbed, and its own
       result overwrites the field when it ends.
   * - ``SRC_START`` is written in the clock in which the sequencer starts a lock episode
     - The episode goes on, and the start is refused because the sequencer is no longer idle.
   * - A load is requested during a memory-sourced run
     - Handled as in service. The run's windows take no bank under load.
   * - A load runs while capture is on
     - Both go on. Capture writes use the write channels and the load reads the read channel, so neither
       waits for the other. Records of windows assigned before the request can still carry the bank, and
       no later window takes it until the load ends.
   * - A SEQ commit applies while a load waits or runs
     - The load goes on. Its checks use the ``K1`` and ``STEP`` active when it ends.
   * - Load and memory-source reads on the AXI4 manager
     - Free between the two IDs. Bursts of one ID keep their order.
