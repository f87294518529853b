Inference sequencer
===================

The sequencer ``pkd_seq`` turns the symbol-tagged T/2 stream of the frame unit into windows for the
matrix engine. It repairs timing slips so that every frame holds exactly ``FRAME_LEN`` symbols,
quantizes the samples to INT8, writes them into the window store, groups consecutive windows into
batches and issues the layer jobs of two batch slots in turn. Beside the data it queues one tag entry per
output symbol for post-processing, so the erasure flag, symbol type, descriptor, bank and frame markers
of every equalized symbol come from the sequencer.

.. code-block:: text

   fsc_t2_* -> pkd_seq_in -> pkd_seq_wr -> window store (4 x pkd_ram_1r1w) -> pkd_seq_tile -> mxe
                (pair, repair,  (segments,  |   pkd_seq_pwr                          ^
                 quantize)       drops)     |   (window power)                       | passes
                                            +-> pkd_seq_era -> pkd_seq_tag -> seq_tag_* -> pp
                                                (records, held, power)
                                                     |
                           dmap_dist_* -> pkd_seq_fb (bank choice, hysteresis, swaps)
                                                     |  one window at a time
                                            pkd_seq_batq (open batch, batch queue, passes)
                                                     |  queue head, pass order
                                            pkd_seq_issue (batch slots, jobs) -> seq_job -> mxe

The input path (``pkd_seq_in`` with its input registers, quantizer and pairing stage ``pkd_seq_pair``,
``pkd_seq_src``, ``pkd_seq_wr``, ``pkd_seq_era`` and ``pkd_seq_room``, which admits frames and folds
windows so that the record queues never overflow) sits in ``pkd_seq_front``, and the bank choice, the batch former, the job issue and the tag queue sit in
``pkd_seq_sched``. The window store banks, the tile fetch and the capture reader (``pkd_seq_cap``) sit
together in ``pkd_seq_store``. ``pkd_seq_geo`` derives the window geometry from the active configuration in
two register stages, and ``pkd_seq_src`` places memory-sourced words in front of the writer.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
     - Meaning
   * - ``LANES``
     - 4
     - 1
     - T/2 items per clock
   * - ``COLS``
     - 16
     - 4
     - Windows per batch, at most
   * - Window store
     - 4 x 256 words
     - 4 x 64 words
     - 64-bit words of four INT8 complex samples, 4,096 and 1,024 T/2 samples
   * - Record entries (``REC_DEPTH``)
     - 1,024
     - 256
     - Runs of equal window records that can wait in each record queue

Symbol repair and quantization
------------------------------

The input stage forms one symbol from every on-time item, because the frame unit counts every on-time
item as a frame position. The midpoint item that follows it completes the symbol, so a symbol can span two
clocks. When the next item is on-time too, the first forms a symbol alone, with a zero midpoint sample and
both samples tagged. That symbol is erased, takes the slip table below like any other, and keeps every
later symbol at its position. Timing recovery leaves such an item when its old run ends at ``RESTART``. A
midpoint with no on-time item before it forms no symbol, and the frame unit gives it no position of its
own. Each sample part is quantized as

.. code-block:: text

   q = clamp(round_half_even(x / 2^QSHIFT), -128, 127)

The pairing stage closes at most ``LANES / 2`` symbols a clock (one in the small build). A symbol that
forms alone closes at the end of the clock before the next on-time item when that item opens its clock,
and in that item's clock otherwise, and it takes the lock state of the clock in which it closes. At
``RESTART`` the control strobe leaves a clock without items after the old run's last item, so the symbol
closes there and the first clock of the new run keeps both of its slots. The limit therefore holds for
every stream in which one on-time item follows another only across a clock without items, as on the
timing unit's stream, and for every stream in the small build.

The sequencer keeps its own frame position. It waits, while it is idle, for a frame start with
``fsc_lock`` or ``fsc_tentative`` high and starts there. From then on each symbol takes the next
position, and the position after ``FRAME_LEN - 1`` is 0. ``FRAME_LEN`` is taken from the frame unit's
active configuration at each frame start.

A frame start is the on-time item whose flywheel step carried the frame unit's position past the end of
a frame. The step is 1, 2 for a skip and 0 for an insert, so the item's position lies below its step:
position 0 without a slip mark or with a skip, and position 1 with a skip when the frame's own position
0 was skipped. No other item is a frame start, an insert and an item of a dropped frame (whose skip
mark the drop code may have replaced) included, and two frame starts are a frame apart. The first
register stage computes the flag from the item's position and slip code, and the pairing stage passes
it to the symbol (``seq_sym_first_s2``) beside a flag for position 0. Every place of the repair that
looks for a frame of the stream takes this flag: the start of an episode, the resume after a frame
dropped for lack of room and the items discarded up to it, the report of a frame not taken and the
report of a first item held at a fall of lock. An episode that starts at position 1 places the
placeholder of position 0 first. One that starts on a skip at position 0 places none, because the
missing symbol was the last one of the frame before. The frame, segment and window boundaries of the
store, the erasure tracker and the tag queue come from the repair's own count.

.. list-table::
   :header-rows: 1

   * - On-time item carries
     - Action
   * - no slip
     - The symbol is kept.
   * - ``PKD_SLIP_SKIP``
     - A placeholder (two zero samples, both erased) is placed before the symbol at the missing
       position, then the symbol is kept.
   * - ``PKD_SLIP_INSERT``
     - The symbol is dropped.
   * - ``PKD_SLIP_DROP``
     - The item belongs to a frame that the frame unit dropped. It is discarded. When the sequencer's
       frame is still open (its position is not 0), the frame before lacks its last symbol because of a
       skip whose mark the drop code replaced, and one placeholder completes it.

A skip on a frame start at position 0 finds the repair's position at 0 when the frame before it was
dropped. Its missing symbol was that dropped frame's last one, so no placeholder is placed and only the
symbol is kept.
``SLIP_ERASE`` symbols on each side of a repair are erased as well. For a skip they are the
``SLIP_ERASE`` symbols before and after the placeholder. For an insert they are the ``SLIP_ERASE``
symbols before the dropped one and the ``SLIP_ERASE`` symbols from the one after it on. The type of a
placeholder comes from the frame layout registers of the frame unit (``UW_LEN``, ``HDR_REP``,
``PILOT_LEN``, ``PILOT_SPACING``), counted from the types that the stream delivered, so the demapper
removes exactly the symbols it would have removed.

The repair uses its own copy of the frame layout (``UW_LEN``, the end of the header, ``PILOT_LEN``,
``PILOT_SPACING`` and ``FRAME_LEN - 1``), which registers load from the configuration in every clock, so no
path of the repair starts at a configuration port. A FRAME commit therefore reaches the repair two clocks
after the frame start at which it is applied, and three clocks for ``HDR_REP``, whose header length the
geometry stage registers once more. The first symbol of the new frame is tagged in the clock of the frame
start at the earliest and then passes the frame unit's output register and three input registers of the
sequencer, so it reaches the repair four clocks after the frame start or later, when the copy already holds
the new layout.

The permission to start an episode (``seq_start_ok``) is formed in the same clock from the busy flags of
the whole sequencer, so it settles late. The repair builds its pushes and next state as if a start were
allowed, and while it waits without the permission it takes the result of a clock without a start
instead: its state held, no push, and the frames not taken reported. Only the write count of the symbol
queue and the repair registers wait for the permission, and the outputs are those of a start test that
includes it.

The repaired symbols wait in a 16-entry queue, which takes up to two symbols and two placeholders per
clock and gives two symbols (one store word) per clock. A word holds the on-time and midpoint samples of
two symbols, sample ``k`` at bits ``[16*k +: 16]`` with the real part in the low byte.

Window geometry and the store
-----------------------------

Window ``w`` of a lock episode produces the ``STEP`` symbols from symbol ``STEP * w`` on and reads the
``K1`` samples that start ``LEAD`` samples before the on-time sample of its first symbol. Because frames
are a multiple of ``STEP`` long, window ``w`` of the episode is window ``w mod (FRAME_LEN / STEP)`` of
its frame. The commit rules refuse a ``LEAD`` or ``K1`` that is not a multiple of 4 and an odd
``STEP`` (SEQ codes 1 to 3), so a window starts on a word and a segment holds whole words.

The store is a ring of segments of ``STEP / 2`` words, one segment per window step. Segment ``s`` of the
ring lies in bank ``s mod 4`` at word ``(s / 4) * STEP / 2``, and the ring holds
``4 * floor(256 / (STEP / 2))`` segments in the large build (64 in place of 256 in the small one). The
reference geometry (``K1`` 48, ``LEAD`` 8, ``STEP`` 16) gives 128 segments of 8 words, 4,096 samples.
The writer takes one word per clock.

A window's span covers ``a = ceil(LEAD / (2 * STEP))`` segments before its own and
``b = floor((K1 - LEAD - 4) / (2 * STEP))`` after it. A window is ready when segment ``w + b`` is
complete and its record has been built (see symbol tags and erasure). With the reference geometry the
record comes two words after the end of that segment. A segment is released when every window that reads it has
been fetched. The oldest segment still needed is therefore ``F - a``, where ``F`` is the count of windows
fetched. The writer's full check reserves the ring slots from there to its own segment. ``FILL`` counts
the same segments, but from segment 0 as long as ``F`` is below ``a``, because the lead segments before
the episode hold no samples.

Window and segment numbers
--------------------------

Window and segment numbers grow through a lock episode and wrap. They are ``IDX_W`` bits wide
(parameter of ``pkd_seq``, 16 by default) and cover the completed and real segment counts, the writer's
segment, the next window to assign, the windows released to the writer, the first window of every batch,
the first window discarded on loss of lock, the tag queue's window, the capture reader's window and
limit, the memory-sourced segment, and the assignment and distance report counts of ``pkd_seq_fb``. Two
of them are compared only by the sign of their difference, which is correct while they lie less than
``2^(IDX_W - 1)`` apart. A lock episode can therefore run for any length of time.

Within an episode the distance between two compared numbers is bounded by the windows in flight. The
windows that wait for assignment share record entries (`Overflow`_), so their number is bounded by the
frames in flight and not by the entries. The sequencer takes a frame only while fewer than 16 frames are
in flight in it (the frame unit, with one descriptor entry per frame, never sends more), so the waiting
windows stay below ``16 * FRAME_LEN / STEP``. The
windows between assignment and release sit in at most eight batches of ``COLS`` windows, and a ring
distance is at most the ring size (1,024 and 256 segments at ``STEP`` 2). A distance report lags its
window's assignment by ``DIST_LAG`` (at most 255) plus the windows in flight. With the default ``IDX_W``
of 16 the sum stays below ``2^15`` while ``FRAME_LEN`` is at most ``1,900 * STEP`` (3,800 symbols at
``STEP`` 2, 30,400 at ``STEP`` 16), which the commit rules require (FRAME and SEQ code 5). A run of the
record queues counts up to ``2^(IDX_W - 1)`` windows, so no run ends at its count limit. Without an output stall the waiting windows stay below the ring size
and the entries. The capture reader in input mode passes a window that has lost its record or its batch
to the capture writer as a void record in the clock after it takes it, so it keeps up with one lost
window per clock, which is the highest rate at which windows arrive. Its lag behind the assignment
therefore grows only while records wait in its own record queue (1,024 windows in the large build, 256 in
the small one) and its batch queue (8 batches), and its lost-window counts stay below the windows that
the record queues of the reader and of the bank choice hold together. The reader's overwrite check
accepts a margin to the writer only between 1 and the ring size, so a window that the writer has passed
is never taken as readable, even when the distance lies beyond half the number range. ``IDX_W`` must be
at least ``SLOT_W + 2`` (12 in the large build, 10 in the small one) and must hold the windows in flight
above, and the ``seq_wrap`` test uses the smallest width with a short stall to cross the wrap five times
in one episode. The ``seq_cap_wrap`` test runs the capture reader alone with 9-bit window numbers through
four wraps at one window per clock and checks that every window gives exactly one record, in order, and
that every record that is not void holds its own window's samples.

The window number since the last flush, which the distance rule compares with ``DIST_LAG``, is kept on
its own and stops at 255, so it is never confused with an early window after a wrap.

Tile reads
----------

A first-layer job reads its input through a double-buffered tile of ``COLS`` windows by four steps. For
step tile ``t`` and window group ``j``, windows ``4j`` to ``4j + 3`` of the batch sit in four consecutive
segments, hence in four different banks, and each bank returns one word. A tile of 16 windows takes four
clocks to fetch and feeds four rows, so the engine gets one row per clock. Columns at and above the
batch's window count are zero.

In the small build a tile is one group of four windows, so the fetch needs only one clock of the four that
the engine spends on a tile. There banks 0 and 1 share one RAM of 128 words, and banks 2 and 3 another,
and each group is read in two clocks, banks 0 and 2 first and then banks 1 and 3. Both RAMs are then large
enough to be macros. Capture reads still take only clocks in which the tile fetch reads no bank.

The fetch of a tile into a buffer entry starts in the clock after the engine requests the first row of
the tile that the entry holds, because its first write lands after that tile's last read. The fetch of
the next pass continues straight after the last tile of the previous one. A first-layer job is offered
to the engine only once its tile 0 has been fully requested from the store, which leaves it ready at the
engine's first read even when the engine is idle. The fetch runs at most two tiles ahead of the tiles
that the engine has started, and every armed pass whose first-layer job has not issued holds its tile 0
in a buffer entry that the engine has not started. When a pass is one tile (``K1`` of 4), two passes can
therefore wait armed, with their tiles in the two buffer entries.

Bank choice and fallback
------------------------

The metrics of a window travel with its erasure record. The writer feeds every store word to
``pkd_seq_pwr``, which squares the eight INT8 parts, adds them in two stages and keeps the sum of the last
``K1 / 4`` words with a 16-word history. It compares that sum with ``PWR_LO * K1`` and ``PWR_HI * K1``,
precomputed from the configuration, and gives one range bit per word five clocks later. The writer delays
the word marks by the same five clocks, so the erasure tracker shifts the range bit into its history beside
the tags. At the record snapshot the bit of the window's last input word gives the power decision, and
the OR of the window's tags and drop marks gives the held bit. Both bits leave with the record.

``pkd_seq_fb`` keeps the two bits of every recorded window, and whether it is void, in a run-length queue
of the record depth (``pkd_seq_rlq``, `Overflow`_), in window order. It assigns the head window when the
window's segments are complete (the readiness rule below), the batch former has room, and the distance
report of window ``w - DIST_LAG`` has arrived. A void window (one whose span touches a dropped segment)
is held, so its decision reads no distance and it does not wait for the report. The reports are
classified as they arrive (none, in or out, with ``DIST_LO * n`` and ``DIST_HI * n`` formed in one
multiply stage) and written into a 256-entry history indexed by the report count since reset. Windows are
counted since reset as well, and the count at the last flush is the base of the window numbering, so
reports of windows from before a flush are simply never read. The head entry sits in the queue's RAM
output register, and the entry after it is read in the clock that assigns the last window of the head
entry, so one window can be assigned per clock. That keeps up with the full input rate at every ``STEP``,
including ``STEP`` 2 in the large build (two symbols, one window, per clock).

The assignment step evaluates the class, the hysteresis and the bank of the window in one clock from
registered inputs, and registers the window's bank, whether it has a bank, and the primary bank of its
assignment. The distance class of the head window and whether its report has arrived are registered one
clock ahead, for both the current head and the one after it, so neither the history read nor the window
count arithmetic lies in the assignment clock. A report that arrives in a clock counts from the next
one. The assigned window waits in its register until the batch former takes it, and the next window is
assigned only when the register is free or is being emptied in the same clock. ``PRIMARY_NOW`` lives in the same module. A control-word write whose ``PRIMARY`` differs from it
is checked against ``spad_bank_valid`` and ``spad_load_req_bank`` of that clock.

Batches and jobs
----------------

Assigned windows fill the open batch one at a time. A window that arrives in the clock the batch closes
becomes the first window of the next batch, so closing a batch costs no assignment clock. The batch former keeps the bank, the has-bank bit
and the assignment's primary of each of its windows in 16-bit vectors. The batch closes (it is issued)
when it holds ``BATCH`` windows (``COLS`` when ``BATCH`` is 0), or at the end of a lock episode once
every real window has been assigned. At the close the fill-mark rule is applied with ``FILL`` of the
previous clock, the windows on the non-primary bank are counted (up to seven counter events per clock,
the rest carried over), and the batch enters a four-entry batch queue with its window vectors, its first
network (the primary bank of its last window when it is mixed) and whether it is mixed or has no bank. The
tag queue receives the window vectors, so every tag entry carries its window's final bank and the erasure
of a window without a bank.

A batch that uses one bank makes one pass over the window store and runs that bank's layers. A mixed batch
makes two passes, one per network, and runs the first network's layers and then the second's as one job
list of its slot. Each network's last layer writes the output buffer with ``WMASK`` set to the windows of
its bank, and only the final job of the list carries ``CLOSE``. With the reference pair the engine order
under backlog is A1, B1, A2, B2, A3, B3, AF, BF for two mixed batches, which costs 2 x (112 + 48) cycles.

The passes are chosen one at a time, when the tile fetch takes its next pass. The first pass of the next
batch is taken when its slot allows it, and otherwise the older pending second pass. A batch bound for
slot 0 needs both second passes done, and a batch bound for slot 1 only that of slot 1, so the second pass
of a batch never waits behind the first pass of the batch that will reuse its slot and the schedule cannot
deadlock. A small queue records the order of the taken passes, and a first-layer job (the first layer of
either network) is issued only when it is the head of that queue and its tile is armed. A batch's windows
are released to the writer once every pass of it has been fetched, in batch order, so a second pass never
reads an overwritten segment. A batch without a bank makes no pass and runs no job. Its slot sends a
bypass close to post-processing once the slot's output buffer is free, which closes the batch with no
write and raises ``pp_done_valid`` with ``CLOSE``.

Batches alternate between batch slots 0 and 1, and the alternation continues across lock episodes,
because the output buffer reads its slots in turn. A batch enters its slot once the previous batch of that
slot has written its last row. The layer count and the ``K``, ``N`` and first weight word of each layer
come from the bank's layer descriptors (``spad_net_*``).

Jobs are issued one at a time, the next job of the slot that did not issue last first. A job is issued only
when the following holds, and then it never stalls in the engine.

.. list-table::
   :header-rows: 1

   * - Job
     - Condition at issue
   * - First layer of a network
     - It is the head of the pass order queue and its tile 0 has been requested from the store.
   * - Later layer
     - The slot's previous layer requested its last step at least 12 clocks earlier, so the first read
       of the hidden buffer comes at least 14 clocks after it (``PKD_MXE_HID_TURN``). A countdown
       loaded in the clock after that last step lets the job be picked in the eleventh clock and
       offered in the twelfth.
   * - Last layer of a network
     - ``pp_obuf_busy`` of its slot is low. The job carries ``WMASK`` of its bank's windows, and ``CLOSE``
       when it is the slot's final job.

A job's shadows are free at its end by the engine's own start rule, which delays the first step. A hidden
buffer is written only after every earlier job has read its rows, because the engine runs jobs in issue
order. With the reference network (48, 32, 32, 16) and a backlog, the first-layer jobs of consecutive
batches of one slot start 224 clocks apart in both builds, measured by ``make test`` (``seq_sched``).

A slot can step again 14 clocks after the last step of a job that writes a hidden buffer, and ``N + 17``
clocks after the last step of the job that closes its batch. Post-processing writes the last row
``N + 12`` clocks after the last step, the slot takes the queue head in the next clock, and the head's
first job is picked one clock later, offered and taken in the clock after and steps two clocks after
the take. With a backlog the other slot runs its own jobs in these clocks. When a network's layers are
shorter than the waits, the engine idles and a batch holds its slot for

.. code-block:: text

   S + 13 * (hidden layers) + N_L + 16 clocks

from its first step to the first step of the slot's next batch. A network of 8 inputs, one hidden output
and 4 outputs takes 42 clocks per two batches in both builds (``seq_sched``).

Symbol tags and erasure
-----------------------

The erasure tracker keeps the tags of the last 40 store words. A sample is tagged when its
``fsc_t2_tag`` is set, when it belongs to a placeholder or to a neighbour of a repair, or when it lies
before the episode's first symbol or after its last. A window's record is built eight words after the
later of its last input word and its last output word, which leaves room for the backward erasure of a
slip that arrives afterwards. Symbol ``j`` of a window is erased when

* any segment of the window's span was dropped on overflow or lies before the episode, or
* a tagged input sample ``i`` of the window (0 to ``K1 - 1``) satisfies ``|i - (LEAD + 2j)| <= ERASE_REACH``,
  where an ``ERASE_REACH`` of 128 or more (the reset value is 255) means any tagged input, or
* the window was discarded on loss of lock, or it was assigned no bank.

The distance rule is computed as an OR over a window of ``2 * ERASE_REACH + 1`` samples, built from two
overlapping windows of ``2^m`` samples by doubling. The tag queue walks the records in window order and
gives ``LANES`` entries per clock to post-processing with the type, descriptor and bank of the symbol,
``fstart`` on position 0 and ``flast`` on position ``FRAME_LEN - 1``. ``seq_tag_cnt`` comes from the queue
count register and never from ``pp_tag_pop``.

Overflow
--------

The writer decides at the first word of each segment. When the segment would need a slot that a window
still reads, the whole segment is dropped and counted on ``seq_evt_overflow``. Its words still pass the
erasure tracker with their drop mark, so every window whose span touches it becomes erasure placeholders.
Windows keep their order and every frame keeps its count. A dropped padding segment after the end of an
episode is not counted, because it holds no symbol and completes only windows that were discarded at
the loss of lock.

A window whose span touches a dropped segment is void. Its record carries the drop bit, the bank choice
assigns it no bank and no job, and it does not wait for a distance report. A batch of void windows runs
no job and closes through the bypass, so it releases its segments as soon as it reaches the head of the
batch queue and leaves at the output rate. A batch that also holds windows with a bank runs as usual and
writes only those windows. The engine therefore spends no step on dropped input, the ring drains as
fast as the output takes void windows, and a lasting overrun settles with the windows that the schedule
can serve computed and the rest erased.

The two record queues (the metric queue of ``pkd_seq_fb`` and the record queue of ``pkd_seq_tag``) are
run-length queues (``pkd_seq_rlq``). An entry holds a record and a run count of ``IDX_W - 1`` bits. A
record equal to the newest entry extends that entry while it is unread, and a new entry is written
otherwise. Before the compare the power bit of a held window is cleared, and so are the erasure bits of a
window whose span touches a dropped segment or lies before the episode, because they are never read. The
metric entries of all void windows are therefore equal, and their tag records differ only where their
symbol types, descriptor or frame markers differ. Within a frame the windows with one type pattern, no
tag and no frame marker share an entry. A new entry into a full queue is an overflow, which
``a_rec_fifo``, ``a_metric_fifo`` and ``a_rlq_ovf`` assert never happens, and ``a_rlq_take`` checks that
every window leaves each queue once and in order.

``pkd_seq_room`` keeps both queues from overflowing, for every layout and stall, with the rules of the
interface specification (Window rate and overflow). A tag entry is a pattern entry when the record's
types, descriptor or frame markers differ from those of the record before it, and such an entry is
written whatever the tags are. A frame of ``P`` pilot blocks has at most ``2 + 2 * P`` type changes. Each
change makes the window that holds it and the window after it differ from their predecessors, and the
first and last windows of a frame differ by their markers, so a frame takes at most ``4 * P + 7`` pattern
entries, and never more than one entry per window. The budget ``B`` bounds both counts by shifting by the
leading one of ``PILOT_SPACING + PILOT_LEN`` and of ``STEP``, from the configuration in two register
stages, so a FRAME commit at a frame start reaches ``B`` three clocks later and the admission register in
the fourth, when the frame's first symbol reaches the repair at the earliest.

The module keeps a reserve ``R``. A frame taken adds its ``B`` to ``R`` and to a four-entry budget queue.
Every pattern entry of the frame moves one unit from ``R`` into the queue, and the frame's last record
returns what it did not use. The repair takes a frame at its first entry only when ``E + R + B`` stays
within the queue less 8 entries (``E`` the tag queue's entries), fewer than 16 frames are in flight and
the budget queue has room. Otherwise it drops the frame whole. It reports the frame as not taken with the
descriptor of that entry, pulses ``seq_evt_frame_drop``, discards items up to the next frame start of
the stream and keeps its position at 0, so the next frame starts as after a frame that the frame unit
dropped. A record that is not a pattern entry can add an
entry only through its tags or power. While ``E + R`` or the metric queue's entries reach the queue less
8, every record is folded. It leaves with the drop bit set and no erasure bits, and the metric queue
takes it as void, so it merges with the void run before it. The margin of 8 covers the record taken while
the fold flag settles and the one fold entry that ends a run of stored windows, so ``E + R`` never
exceeds the queue, which ``a_room_fit`` asserts with ``a_room_budget`` (no frame exceeds its budget).
Memory-sourced windows belong to no frame taken, so they are not charged.

Loss of lock
------------

When ``fsc_lock`` falls, the input stops. The repair stage sees the fall three clocks later through its
own lock pipeline, in every clock and with or without items, so the flush never waits for the frame unit.
Windows not yet in an issued first-layer job are discarded, which means their symbols leave erased, and
issued jobs finish. The tag queue decides the discard of a window at its first entry. A window whose
first entry was queued before the fall reached the tag queue keeps its computed symbols, because the
engine computes every window of a formed batch, so no window leaves partly erased. The rest of the
current frame is filled with erased placeholders of the right types, then 48 or more words of erased
padding complete the spans of the last windows. Once every window has left, the queues are empty and no
beat waits between the output buffer and the demapper (``pp_eq_valid`` and ``spad_eq_valid`` low, and no
beat fetched in the clock before), the sequencer is idle (``seq_idle``), and it starts again at the next
frame start in lock or tentatively. A SEQ commit therefore applies between lock episodes, and a
memory-sourced run, which takes that stream for capture, never starts while a live window is still leaving.
The flag stays low through the clear that follows the end of an episode, an abandoned tentative episode
or a memory-sourced run. It stays high through the clear that settles the geometry after reset or a SEQ
commit, because that clear finds nothing in flight. ``a_idle_kept`` of ``pkd_seq_chk`` asserts that the
flag falls only when an episode or a run takes the input.

The flag is registered from the busy flags, which rise in the clock after the repair stage starts an
episode, so it falls in the second clock after the start, and a commit that the register block applies
at the flag can reach the sequencer (``reg_cmt_seq``) in the clock of a start or in one of the two after.
The sequencer keeps the two apart. ``reg_cmt_seq`` removes the start permission in its own clock, and the
three settle clocks and the settle clear that follow remove it as well. An episode that the repair stage
has already started when ``reg_cmt_seq`` arrives is abandoned as an undecided tentative episode is. The
repair stage returns to waiting, pushes nothing in that clock, reports the frame as not taken in the next
clock with the descriptor of its first symbol, empties its symbol queue and drops the word in flight, and
``seq_in_abort`` raises the restart clear two clocks before the settle clear. No window of the episode has
a bank by then, because a window record forms only after the writer and the five snapshot stages of the
erasure tracker, so the clear removes everything the episode took. A memory-sourced run that the
scratchpad starts at the same ``seq_idle`` needs nothing more. Such a commit reaches the sequencer at most
two clocks after ``spad_src_run`` rises, so its settle clear comes no later than the run's own entry clear,
six clocks after that rise, which resets the same state again. ``a_cmt_clear_quiet`` of ``pkd_seq_chk`` asserts that the settle
clear finds the repair stage waiting with an empty queue and nothing in the writer, the erasure tracker,
the scheduler or the tile store, and ``a_cmt_abandon`` of ``pkd_seq_in_untaken_chk`` asserts that a
commit leaves no episode running.

An episode that starts on a tentative frame holds the window assignment until the frame is decided.
``pkd_seq_in`` pairs the items on ``fsc_lock`` or ``fsc_tentative``, delays ``fsc_tentative`` beside the
lock pipeline of the pairing stage, and keeps a register of the tentative episode with the frame's
descriptor index. While it is set, ``seq_in_hold`` keeps ``pkd_seq_sched`` from offering any window to the
bank choice, so the symbols reach the writer, the window store, the erasure tracker, the frame admission
and the record queues, and stop there. By then nothing has changed that outlives a flush, because no
window has a bank, the hysteresis and every counter stand, and no batch, job, tag entry or capture record
exists. When
lock reaches the repair stage the register clears and the waiting windows are assigned. When the
tentative flag falls without lock, the repair stage returns to waiting, reports the frame as not taken in
the next clock, empties its symbol queue and drops the word in flight, and ``seq_in_abort`` raises the
sequencer clear in the clock after. The clear is the one of a restart between episodes, so it resets the
writer, the erasure tracker, the admission and both record queues whatever they hold, and no episode can
start before it has passed. The hold stays on until the clear, because the bank choice would otherwise
assign a waiting window in the clock before it, and in the clock of the clear the bank choice discards
what it takes.

The pairing stage holds an on-time item until the next item arrives. When the fall of lock reaches it while
the held item is a frame start, no symbol of that frame has formed and the frame ends unseen. The stage
then reports the frame as not taken one clock later in the repair stage, which gives the same four clocks
from the stream as every other report, and marks the held item so that it is no longer a frame start
when its symbol forms. The next on-time item clears the mark, and it is no frame start itself, an insert
that repeats the held item's position included. A formed frame start and such a report never fall in one
clock, because the held item is reported only when no frame start forms in the clock of the fall.

Bank ownership
--------------

``spad_load_req_bank[b]`` is high from a load request of bank ``b`` until the load has ended. From the
clock it is seen, no window takes bank ``b``. ``seq_bank_free[b]`` is a register that is high while no
window of the open batch, no queued batch and no batch slot uses bank ``b``. The assignment register
counts as a use, and so does every usable bank while a window waits at the head of the assignment,
because that window can take either of them in the clock. The flag is therefore low from the clock after
a window takes the bank, and the bank decision is not on the flag's path. A
batch slot releases its banks when post-processing has written the last row of its closing job, so every
parameter read of the bank has been answered. The scratchpad may start writing the bank in any clock in
which ``seq_bank_free[b]`` is high and it holds ``spad_load_req_bank[b]`` high.

The wait is bounded by batch closes. At the request up to eight batches can still use the bank: the two
batches in the slots, up to four queued batches, the open batch and the next batch, which the window in
the assignment register starts when the open batch closes in the same clock. Batches alternate between
the slots, so four of them go to each slot. The flag is high from the second clock after the later of
the two slots has closed its fourth batch since the request, and the loader starts one clock after that.
The ``seq_load`` proof (``make formal``) shows the bound in batches. In clocks, the engine takes at most
nine batches' steps during the wait, and a layer shorter than the wait of its slot after the layer's last
step leaves the engine idle for part of that wait. With a backlog the slots alternate, so two batches
spend ``K + max(K, R)`` clocks on a layer, where ``R`` is the slot's wait (13 clocks, or ``N`` when the
engine's drain spacing is longer, for a hidden layer, and ``N + 16`` for a last layer, as in Batches and
jobs). That gives the clock steps ``E`` of each layer and the bound ``W = 9 * S_E + N_L + 14`` of the
interface specification (1,038 clocks for the reference network with no output stall, whose layers all
have ``K >= R``). The sum ``S_E`` takes the layers of both networks when both banks are valid, which also
leaves room for a batch that runs while the other slot is empty, because a shorter batch of the other
network closed first and the queue head waits for this slot. The bound is not proved in clocks.

``a_load_wait`` of ``pkd_seq_chk`` counts the engine's step requests (``mxe_act_rd_en``) in every wait of
every simulation that binds it, top-level tests included, and asserts that they stay within nine times
the steps of a batch of the networks valid at the request. ``a_load_wait_clocks`` asserts ``W`` in the
same waits. It leaves out each clock in which the engine takes no step, no job is offered and the
sequencer waits for windows (no batch is queued) or for a free output-buffer slot (a slot's last-layer
job or bypass close is held by ``pp_obuf_busy``), because such a clock lengthens the wait by one clock,
and it counts every other clock against ``W``. Without an output stall and with a backlog of windows no
clock is left out.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and synchronized reset
   * - ``fsc_t2_cnt``, ``_i``, ``_q``, ``_tag``, ``_mid``, ``_slip``, ``_type``, ``_pos``, ``_desc``
     - in
     - as in the interface specification
     - Symbol-tagged T/2 stream
   * - ``fsc_lock``
     - in
     - 1
     - Frame lock
   * - ``fsc_tentative``
     - in
     - 1
     - The items of this clock belong to a tentative frame
   * - ``fsc_desc_tab``
     - in
     - ``PKD_DESC_N * PKD_DESC_W``
     - Frame descriptors, not used
   * - ``reg_fsc_cfg``
     - in
     - ``32 * PKD_FSC_CFG_WORDS``
     - Frame unit configuration (``FRAME_LEN``, ``UW_LEN``, ``HDR_REP``, ``PILOT_LEN``, ``PILOT_SPACING``)
   * - ``reg_seq_cfg``, ``reg_seq_ctl``, ``reg_seq_ctl_wr``
     - in
     - ``32 * 6``, 32, 1
     - Active configuration and control word
   * - ``reg_cmt_seq``
     - in
     - 1
     - SEQ commit. The derived geometry settles in three clocks. No episode starts in its clock, in the
       settle clocks or in the clear after them, and an episode started in the two clocks before is
       abandoned.
   * - ``seq_stat``
     - out
     - 64
     - Status words
   * - ``seq_idle``
     - out
     - 1
     - Idle, the SEQ safe point
   * - ``seq_job_valid``, ``seq_job``, ``mxe_job_ready``
     - out, out, in
     - 1, ``PKD_JOB_W``, 1
     - Job handshake
   * - ``mxe_act_rd_en``, ``_hid``, ``_slot``, ``_buf``, ``_row``
     - in
     - 1, 1, 1, 1, 6
     - The engine's activation requests
   * - ``seq_act_rd_data``
     - out
     - 16 x ``COLS``
     - Tile row, two clocks after a request with ``mxe_act_rd_hid`` low
   * - ``pp_done_valid``, ``pp_done_job``, ``pp_obuf_busy``
     - in
     - 1, ``PKD_JOB_W``, 2
     - Job completion and output-buffer slots in use
   * - ``seq_tag_cnt``, ``seq_tag_erase``, ``_type``, ``_desc``, ``_bank``, ``_fstart``, ``_flast``
     - out
     - ``CNT_W``, 1, 2, 4, 1, 1, 1 per lane
     - Tag queue head
   * - ``pp_tag_pop``
     - in
     - ``CNT_W``
     - Entries taken
   * - ``seq_byp_valid``, ``seq_byp_job``, ``pp_byp_ready``
     - out, out, in
     - 1, ``PKD_JOB_W``, 1
     - Close of a batch that runs no job (``LAST``, ``CLOSE``, ``N`` = ``STEP``, ``WMASK`` 0)
   * - ``pp_eq_valid``, ``spad_eq_valid``
     - in
     - 1, 1
     - Beats in the output queue and in the scratchpad's slice to the demapper, for ``seq_idle``
   * - ``dmap_dist_valid``, ``dmap_dist_bank``, ``dmap_dist_sum``, ``dmap_dist_cnt``
     - in
     - 1, 1, 24, 6
     - Distance report of every finished window, in window order
   * - ``spad_bank_valid``
     - in
     - 2
     - Banks that hold a valid image
   * - ``spad_load_req_bank``
     - in
     - 2
     - Load requested or running, per bank
   * - ``spad_net_layers``
     - in
     - 2 x 3
     - Layer count of bank ``b`` at ``[3*b +: 3]``
   * - ``spad_net_desc``
     - in
     - 2 x 4 x 40
     - Layer descriptor ``l`` of bank ``b`` at ``[160*b + 40*l +: 40]``, bits 39 to 0 of the image's
       descriptor beat (``K`` 6:0, ``N`` 13:8, first weight word 39:32)
   * - ``seq_bank_free``
     - out
     - 2
     - No assigned window of a batch in flight uses the bank
   * - ``seq_primary_now``
     - out
     - 1
     - Primary bank in use, for the scratchpad's load rule
   * - ``seq_evt_overflow``, ``seq_evt_erased``, ``seq_evt_fb_window``
     - out
     - 3, 3, 3
     - Segments dropped, erased tag entries and windows on the non-primary bank per clock
   * - ``seq_evt_frame_drop``
     - out
     - 1
     - A frame dropped whole because the record queues had no room for it, in the clock of its report
   * - ``seq_evt_src_err``
     - out
     - 3
     - A window of a memory-sourced run that takes a sample of a burst with an error response
   * - ``seq_evt_fb_entry``, ``seq_evt_mixed_fb``, ``seq_evt_fb_redirect``, ``seq_evt_no_bank``,
       ``seq_evt_swap_refused``
     - out
     - 1 each
     - Fallback events, one per clock at most

The ``spad_net_*`` inputs must hold while the bank is valid and not under load.

Verification
------------

The bound checkers of ``pkd_seq_chk.sv`` each read the signals of the module they are bound to
(``pkd_seq_chk`` the sequencer ports, ``pkd_seq_pair_chk``, ``pkd_seq_in_chk``, ``pkd_seq_wr_chk``,
``pkd_seq_fb_chk``,
``pkd_seq_rlq_chk``, ``pkd_seq_room_chk``,
``pkd_seq_batq_chk``, ``pkd_seq_issue_chk``, ``pkd_seq_tag_chk`` and ``pkd_seq_store_chk`` their modules),
except ``pkd_seq_arm_chk``, which is bound to the sequencer and reads the tile arming counts of
``pkd_seq_issue`` and the fetch counts of ``pkd_seq_tile`` by hierarchical path.
Together they assert that every on-time item leaves the pairing stage in exactly one symbol
(``a_pair_every_on``), the symbol and record queues never overflow, every window leaves each
run-length record queue once and in order (``pkd_seq_rlq_chk``), the job
handshake holds its descriptor, a last-layer job never targets a busy output slot, a hidden-reading job
keeps the turn-around, tile arming keeps the invariant of the tile fetch (Tile reads), a segment is
written only into a free slot, batches continue the window sequence, the tag queue is never popped
beyond its count, and
every frame leaves with exactly ``FRAME_LEN`` tag entries. Its repair-count property
(``fv_repair_count``) follows the frame position itself and expects the pushes of the slip table above,
including dropped items and the skip after a dropped frame, which ``fsc_seqdrop`` exercises, and every
frame pushed holds its length in entries with its first and last entries marked, the frame open at loss
of lock included (``fv_frame_flags``). The input
checkers also assert that an episode is abandoned only while it is tentative, with no push and no other
frame start or report in that clock, that the abandoned frame is reported in the next clock with the
descriptor of the episode's first symbol and no frame is reported while the episode is undecided, that
the pairing stage marks a symbol as a frame start exactly when its on-time item lies below its flywheel
step, unless the item was reported at a fall of lock (``fv_report_first``), that every frame start
either opens a frame of the repair or is reported as not taken in the clock in which its symbol forms and
that the repair opens a frame nowhere else (``a_start_kept``), and that the assignment is held through
the tentative episode and its clear. The
reference of ``pkd_seq_in_ref_chk`` empties its expected queue at the abandonment, checks the frame flags
of every word and asserts that no word of an undecided tentative episode leaves without the hold
(``fv_tent_hold``). For the banks it asserts that a window is only
assigned a bank that is valid and not under load, that every job is issued on a valid bank, that each
window leaves with the bank of its assignment (or the fill-mark bank of its batch) and a window without a
bank leaves without one, and that the metric and pass-order queues never overflow. For the store it asserts
that the tile fetch never reads both banks of a shared RAM in one clock and that a capture read takes one
bank in a clock without a tile read. The tests below run both builds under
``make test`` with ``pkd_mxe`` and ``pkd_pp`` instantiated and a bank model in the testbench. Each runs
its scenarios in turn from reset in one simulation. Their stimulus and expected symbols come from NumPy
(``dv/tb/seq_common``).

.. list-table::
   :header-rows: 1

   * - Test, scenario
     - Stimulus
     - Checked
   * - ``seq_stream``, order
     - A selection network that passes each on-time sample to its symbol, random skips and inserts,
       slips exactly at window boundaries (two strobes or none there), random rate and idle clocks
     - Every symbol value, erasure, type, descriptor and marker
   * - ``seq_stream``, reach
     - Midpoint selection, ``ERASE_REACH`` of 5, ``SLIP_ERASE`` of 3, batches of 3, random tags
     - As above, with the distance rule
   * - ``seq_stream``, lock
     - Loss of lock 137 symbols into a frame, 3,000 clocks without lock, a second episode
     - The lost frame is complete and erased from the loss on, the second episode is exact
   * - ``seq_stream``, overflow
     - Full rate and a stall of 2,600 clocks (3,600 small), slips and tags
     - Count, order, types and markers exact, every clean symbol exact, at least one erased window per
       dropped segment
   * - ``seq_stream``, short
     - ``K1`` 8, ``LEAD`` 0, ``STEP`` 4 with random rate, slips and tags, so a large-build beat is a
       whole window and the record queue is read in consecutive clocks
     - As in order
   * - ``seq_stream``, step2
     - ``K1`` 8, ``LEAD`` 0, ``STEP`` 2 at the full input rate with slips and tags, six frames
     - As in order, with the windows still waiting when lock falls at the end discarded, and at least
       32 windows assigned in consecutive clocks in the large build (48 measured). The first-layer jobs
       of this network start 24 clocks apart in the large build, so batches of 16 windows run at 0.67
       windows per clock and a backlog builds up.
   * - ``seq_banks``, load_wait
     - A load of bank 0 (the primary) requested in mid-stream while its windows are in flight, a
       loader model that runs 64 clocks once ``seq_bank_free`` is high
     - Bank 1 from the first window assigned after the request until the load ends, every symbol
       bit-exact to its bank, ``FB_REDIRECT`` for each such window, and ``a_load_wait``
   * - ``seq_banks``, load_backlog
     - As load_wait, with the request in the clock that a 1,500-clock output stall ends (900 small)
     - As load_wait, and the wait within ``W`` = 1,470 clocks of the reference pair
       (92 clocks large and 401 small measured)
   * - ``seq_step2``, step2_fill
     - ``K1`` 8, ``LEAD`` 0, ``STEP`` 2 at the full input rate for 40 frames (16 small), which the
       schedule cannot serve in either build
     - Segments dropped, count, order and types kept, at least one wholly erased window per dropped
       segment, and the batch period against the capacity formula
   * - ``seq_stall_long``
     - Reference geometry at the full input rate, frames of 2,048 symbols (1,024 small), 90% output
       readiness and a 12,000-clock output stall, in which 1,500 windows (375 small) arrive against
       1,024 (256) record entries, slips and tags
     - As in overflow
   * - ``seq_dense``, dense
     - The densest pilots that the commit rules allow (``PILOT_LEN`` 1, ``PILOT_SPACING`` 10 small and
       8 large, ``FRAME_LEN`` 256), reference geometry at the full input rate, tags on about a third of
       the windows, slips, 90% output readiness and a 17,000-clock stall, in which 531 windows (2,125
       large) arrive against 256 (1,024) record entries
     - Every frame dropped whole is reported as not taken at its start (19 small and 119 large
       measured), count, order, types and markers exact against the model of the frames kept, every
       clean symbol exact, and seven frames after the stall exact
   * - ``seq_dense``, dense_step2
     - As dense with ``K1`` 8, ``LEAD`` 0, ``STEP`` 2 and an input rate the schedule serves, tags on
       about a third of the windows and an 8,000-clock stall
     - As dense
   * - ``seq_fold``
     - ``REC_DEPTH`` of 64, ``K1`` 8, ``LEAD`` 0, ``STEP`` 2, no pilots, frames of 2,048 symbols, tags on
       about three quarters of the windows and an 8,000-clock stall
     - As dense, and at least one window folded (196 small and 592 large measured)
   * - ``seq_rules``
     - ``pkd_regs_rules`` and ``pkd_regs_commit`` alone, 4,000 FRAME and SEQ commits with random frame
       lengths, pilot layouts and steps, a quarter at the pilot-block bound and a quarter at the
       numbering bound, one step either side
     - Every FRAME and SEQ error code against the commit rules table
   * - ``seq_step2``, step2_k24
     - As above with ``K1`` 24 for six frames
     - The batch period (28 clocks large) and every symbol as in order
   * - ``seq_lock_idle``, idle_loss
     - Input stopped in mid-frame after the on-time half of a symbol, 200 clocks in lock with no item,
       then lock falls with no item, 3,000 clocks, a second episode
     - The lost frame complete and erased from the loss on, no frame reported as not taken, the
       sequencer idle at the end, the second episode exact
   * - ``seq_lock_idle``, untaken_lone
     - Two frames, then only the first on-time item of the next frame, lock falls with no further item
     - That frame reported as not taken with its descriptor four clocks after the fall, and nothing else
   * - ``seq_pair_orphan``
     - On-time items with no midpoint after them, each the last item of its clock and followed by one
       to three clocks without items and a full clock, in every lane, three in a row, on the last and
       the first symbol of a frame, with a skip or an insert on them or beside them, midpoints with no
       on-time item, a 300-clock input stop, ``ERASE_REACH`` of 255 and 0, and lock falling or rising in
       the clock before the next on-time item or with it
     - Every symbol against the sequencer model (``dv/model``), whose erased symbol of such an item keeps
       every later one at its position, and every clean symbol at its own frame position
   * - ``seq_lock_idle``, tentative_kept
     - Two frames, the first marked tentative for its unique word and 20 more symbols, then in lock, with a
       skip and an insert
     - Both frames exact from the tentative frame start, no frame reported as not taken
   * - ``seq_lock_idle``, tentative_lost
     - A frame marked tentative for its unique word and 20 more symbols, then neither locked nor
       tentative, 300 clocks, a second episode in lock
     - Nothing of the abandoned frame out, that frame reported once, the sequencer idle from the third
       clock after the report, the second episode exact
   * - ``seq_lock_idle``, untaken_insert
     - As untaken_lone, then out of lock the held item's midpoint and an inserted item at frame position 0
       of the same frame
     - That frame reported as not taken once, four clocks after the fall
   * - ``seq_skip_start``, tent_skip
     - ``REC_DEPTH`` of 64, a tentative frame whose first symbol is skipped and in which lock is
       declared, then in lock a skip of a frame's last symbol, skips of the symbols before and after a
       frame start and an insert that repeats a frame's first symbol
     - Every symbol against the NumPy reference, the episode from the placeholder at position 0 of the
       tentative frame, no frame reported as not taken
   * - ``seq_skip_start``, lock_last
     - An episode that starts in lock on a first item that carries a skip at position 0
     - Every symbol as the reference, with no placeholder before the first symbol
   * - ``seq_skip_start``, drain_skip
     - Loss of lock in mid-frame and an output stall, in which three frames start in lock while the
       sequencer drains, the first with its first symbol skipped, the second after a skip of the last
       symbol before it and the third with its first symbol repeated, then an episode that starts with
       a skipped first symbol
     - Each of the three frames reported as not taken once, in order, and none of them out, both
       episodes exact
   * - ``seq_skip_start``, dropped_skip and dropped_last
     - ``SLIP_ERASE`` 0, twelve frames in lock through an output stall of six frames, each frame after
       the first opening with a skip of its own first symbol (dropped_skip) or of the last symbol of the
       frame before (dropped_last)
     - Every frame either out or dropped whole and reported once (five dropped measured), the episode
       resumed at the frame after a drop, count, order, types and markers exact against the reference
       of the frames kept, every clean symbol exact
   * - ``seq_tent_idle`` (small build)
     - As tentative_lost, with the input stopped for 40 tentative clocks before the frame is given up,
       so that no word is on its way to the store at the abandonment
     - As tentative_lost, with ``seq_idle`` rising in the third clock after the report
   * - ``seq_cap_wrap``
     - ``pkd_seq_cap`` alone with 9-bit window numbers, ``STEP`` 2 at one window per clock with pauses,
       2,048 windows (four wraps)
     - One record per window in order, every record that is not void holds its own window's segments
   * - ``seq_wrap``
     - ``IDX_W`` of 12 (10 small), ``K1`` 8, ``LEAD`` 0, ``STEP`` 4 for 20,480 windows (5,120 small) in
       one episode, which wraps the window numbers five times, with 40 slips, output readiness of 90% and
       a 600-clock stall
     - As in order, and at least four wraps' worth of windows with clean symbols
   * - ``seq_sched``, sched
     - Reference network with random weights, a 700-clock stall to build a backlog
     - Every symbol bit-exact, and 224 clocks per two batches in at least eight consecutive pairs
   * - ``seq_sched``, sched_narrow
     - Network of 8 inputs, one hidden output and 4 outputs, ``LEAD`` 0, ``STEP`` 4, batches of 4
       windows at the full input rate (small build) and of 8 windows at about 0.9 symbols per clock
       (large build), a 700-clock stall to build a backlog
     - Every symbol bit-exact, no pair of batches faster than the slot time of 42 clocks (Batches and
       jobs), and 42 clocks per two batches in at least eight consecutive pairs
   * - ``seq_mixed``, mixed
     - Reference network in bank 0 and a one-layer 48 x 16 network in bank 1, window power alternating
       at ``PWR_LO`` with hysteresis counts of 1, a stall to build a backlog, ``FILL_MARK`` 0xFFFF
     - Every window's bank against a NumPy model of the power rule and hysteresis, every symbol
       bit-exact to its own bank's network, and 2 x (112 + 48) = 320 clocks per two mixed batches in at
       least eight consecutive pairs
   * - ``seq_mixed``, mixed_mark
     - As above with ``FILL_MARK`` 0
     - Every mixed batch on bank 1 alone, every symbol bit-exact
   * - ``seq_banks``, nobank
     - No valid bank
     - Every symbol erased in order, no job issued, ``NO_BANK`` counts every window
   * - ``seq_banks``, redirect
     - Bank 0 (primary) invalid
     - Every window on bank 1 and bit-exact, ``FB_REDIRECT`` and ``FB_WINDOW`` count every window
   * - ``seq_banks``, swap_refused
     - A swap to bank 1 while its load is requested
     - ``SWAP_REFUSED`` counts once, every window stays on bank 0
   * - ``seq_banks``, swap_stall
     - A swap to bank 1 in the middle of a 1,500-clock output stall (900 small)
     - The bank switches once, at the first window assigned after the swap, and the stalled windows keep
       bank 0, every symbol bit-exact to its bank

At the end of each episode the tests accept a run of wholly erased windows, because windows not yet
issued when lock falls are discarded. The benches report no decision distance (every report has ``n =
0``), so the distance rule is exercised only by the top-level chain. Capture and memory-sourced windows
are not covered here.
