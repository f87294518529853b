Scratchpad and loader
=====================

The scratchpad ``pkd_spad`` holds the two weight banks and their parameters, and its loader fills a bank
from a bank image in memory through the AXI4 manager. The engine reads one weight word per clock, and
post-processing reads row parameters and the activation table, all with a fixed latency of two clocks. A
bank is owned either by these readers or by the loader, never by both. The sequencer gives a bank up when a
load is requested and the loader hands it back, valid or invalid, when the load ends. The window store
belongs to the sequencer and the hidden and output buffers to post-processing. The capture writer
``pkd_spad_cap`` writes records into a memory ring through the manager's write channels, from the
equalized symbols that leave the output buffer (``CAP_MODE`` 2) or from the window-store words that the
sequencer's capture reader ``pkd_seq_cap`` fetches (``CAP_MODE`` 1). For a memory-sourced run the stream
reader ``pkd_spad_src`` reads the sample stream on ID 1 and hands its words to ``pkd_seq_src`` in the
sequencer, which puts them in place of the live input. The banks and their read ports are in
``pkd_spad_store``. The loader's control, its image checks and the bank ownership are in
``pkd_spad_load``, and its read engine is ``pkd_spad_rd``. ``pkd_spad_run`` decides the start and end of a
memory-sourced run, and ``pkd_spad_arb`` shares the AR channel between the loader and the stream reader.
``pkd_spad_stream`` holds the equalized-stream slice, the capture writer, ``pkd_spad_run`` and the stream
reader. ``pkd_spad`` itself decodes the control words, drives the fixed fields of the write channels and
joins the status words.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LANES``
     - 4
     - Build lane count, the width of the output-buffer stream that capture taps
   * - ``ROWS``
     - 32
     - Output rows of the engine. A weight word keeps its low ``16 * ROWS`` bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and synchronized active-low reset
   * - ``m_axi_*``
     - 
     - 
     - AXI4 manager, all five channels as in the interface specification
   * - ``reg_spad_cfg``, ``reg_spad_ctl``, ``reg_spad_ctl_wr``
     - in
     - 160, 128, 4
     - Active SEQ-group capture settings, control words and their write strobes
   * - ``spad_stat``
     - out
     - 96
     - Status words
   * - ``reg_seq_k1``, ``reg_seq_step``, ``reg_seq_primary``
     - in
     - 7, 6, 1
     - Active ``K1`` and ``STEP`` of the sequencer, and its ``PRIMARY`` control bit
   * - ``reg_cmt_seq``
     - in
     - 1
     - SEQ commit pulse, which restarts the capture ring and sequence numbers
   * - ``fsc_desc_tab``
     - in
     - ``PKD_DESC_N * PKD_DESC_W``
     - Frame descriptors, for the frame number of each record
   * - ``pp_eq_valid``, ``pp_eq_cnt``, ``_i``, ``_q``, ``_erase``, ``_type``, ``_desc``, ``_bank``,
       ``_fstart``, ``_flast``, ``_wlast``, ``spad_eq_ready``
     - in, out
     - as in the post-processing section
     - The output-buffer stream, written into the equalized-stream slice where ``pp_eq_valid`` and
       ``spad_eq_ready`` are both high. ``spad_eq_ready`` is high while the slice's second entry is free.
   * - ``spad_load_busy``
     - out
     - 1
     - A load waits or runs, for the global status word
   * - ``spad_evt_load_done``, ``spad_evt_load_err``, ``spad_evt_load_refused``
     - out
     - 3 each
     - Counter increments, 0 or 1 per clock
   * - ``spad_irq_load_done``, ``spad_irq_load_err``, ``spad_irq_load_refused``
     - out
     - 1 each
     - Interrupt pulses, in the same clock as the events
   * - ``spad_evt_cap_written``, ``spad_evt_cap_drop``, ``spad_evt_cap_err``
     - out
     - 3 each
     - Capture counter increments, up to three drops in one clock
   * - ``spad_irq_cap_drop``, ``spad_irq_cap_err``, ``spad_irq_src_err``, ``spad_irq_src_done``
     - out
     - 1 each
     - Interrupt pulses in the clock of the matching event, ``spad_irq_src_err`` one clock after a refused
       ``SRC_START`` is decided
   * - ``seq_cap_valid``, ``_data``, ``_last``, ``_void``, ``_zero``, ``_erased``, ``_bank``, ``_desc``,
       ``_fstart``
     - in
     - 1, 64, 1, 1, 1, 1, 1, 4, 1
     - Store words of input capture, one per clock, with the window's flags (see Input capture)
   * - ``spad_cap_in_on``
     - out
     - 1
     - ``CAP_MODE`` is 1, so the sequencer offers its windows
   * - ``seq_idle``, ``seq_src_free``
     - in
     - 1, 1
     - Sequencer idle, and its input stage is waiting with no run in progress
   * - ``spad_src_hold``, ``spad_src_run``
     - out
     - 1, 1
     - A start is being decided, and a run is active
   * - ``spad_src_valid``, ``_data``, ``_tag``, ``_tail``, ``_last``, ``seq_src_ready``
     - out, in
     - 1, 64, 1, 1, 1, 1
     - Store words of a run, taken where valid and ready are both high
   * - ``spad_eq_valid``, ``spad_eq_cnt``, ``_i``, ``_q``, ``_erase``, ``_type``, ``_desc``, ``_bank``,
       ``_fstart``, ``_flast``, ``_wlast``, ``dmap_eq_ready``
     - out, in
     - as ``pp_eq_*``
     - The head of the slice, passed to the demapper where ``spad_eq_valid`` and ``dmap_eq_ready`` are both
       high. ``spad_eq_valid`` is held low during a run, and the head then goes to capture only.

The weight, parameter and table read ports and the bank ownership signals are listed in their sections
below.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store, per bank
     - Size
     - Implementation
   * - Weight words
     - 256 x 512 bits
     - two ``pkd_ram_1p`` of 256 x 256 (``16 * ROWS`` bits in all, in macros of at most 256 bits)
   * - Row biases
     - 128 x 64 bits
     - ``pkd_ram_1p``, word ``{layer, row}``, real part in the low half
   * - Row scales
     - 128 x 16 bits
     - ``pkd_ram_1p``, same address
   * - Activation table
     - 64 x 16 bits
     - registers
   * - Header and layer descriptors
     - 3 + 4 x 28 bits
     - registers, reset to zero

Every RAM of a bank has one port. While the loader owns the bank the port takes the loader's writes, and
otherwise it takes the read requests. Because the two owners never overlap, no arbitration is needed and
neither side ever waits.

Read ports
----------

Every read port registers its request, reads the RAM or the registers in the next clock and presents the
data in the second clock after the request. The data holds until the next request of the same port. The
bank select that steers the output multiplexers is copied into one register per 16 output bits, so no
select drives more than 16 loads. The table port registers only its select and multiplexes the two table
registers behind it, because a table changes only while the loader owns its bank, and post-processing
registers the table it receives.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mxe_wt_rd_en``, ``mxe_wt_rd_bank``, ``mxe_wt_rd_addr``
     - in
     - 1, 1, 8
     - Weight word request
   * - ``spad_wt_rd_data``
     - out
     - 16 x ``ROWS``
     - Weight word, two clocks after the request (``PKD_MXE_RD_LAT``)
   * - ``pp_par_rd_en``, ``pp_par_rd_bank``, ``pp_par_rd_layer``, ``pp_par_rd_row``
     - in
     - 1, 1, 2, 5
     - Row parameter request
   * - ``spad_par_bias_i``, ``spad_par_bias_q``, ``spad_par_scale``
     - out
     - 32, 32, 16
     - Row parameters, two clocks after the request (``PKD_PP_PAR_LAT``)
   * - ``spad_par_shift``, ``spad_par_act``
     - out
     - 5, 2
     - Shift and activation of the requested layer, same clock
   * - ``pp_tab_rd_en``, ``pp_tab_rd_bank``
     - in
     - 1, 1
     - Activation table request
   * - ``spad_tab_rd_data``
     - out
     - 1024
     - The bank's table, entry ``i`` at bits ``[16*i +: 16]``, two clocks after the request
       (``PKD_PP_TAB_LAT``)

Loader
------

A write of the ``LOAD_START`` control word requests a load. The request is refused when the bank is the
current ``PRIMARY`` bank of the sequencer and valid, or when a load is already waiting or running. An accepted request
moves the loader through four states.

.. list-table::
   :header-rows: 1

   * - State
     - Loader
     - Bank
   * - ``IDLE``
     - No load
     - Owned by the readers
   * - ``WAIT``
     - ``spad_load_req_bank`` is high for the bank. The loader waits for ``seq_bank_free``.
     - Still read by jobs in flight, keeps its valid bit
   * - ``RUN``
     - Bursts are issued and their beats written
     - Owned by the loader, invalid
   * - ``CHECK``
     - The last beat is written, the header and layer counts are checked
     - Owned by the loader, becomes valid at the end of this clock if the checks pass

The loader reads the 1,280 beats of the image in INCR bursts of full 128-bit beats. A burst ends at the
next 256-byte boundary or at the end of the image, whichever comes first, so it holds at most 16 beats and
never crosses 4 KB. Up to four bursts are outstanding (``PKD_SPAD_RD_OUT``). The loader keeps ``rready`` high
for the whole load, because every beat is written in one clock and no buffer can fill. A load needs at
least 1,280 clocks, one per beat. Under ``make test``, with the random delays of the memory model, a load
takes about 1,700 clocks.

Each beat is registered and then written to its place by its index: the header and descriptors into
registers, the table eight entries at a time, one row parameter per beat, and weight words after their
fourth beat, when the first three have been collected in a holding register. The image format is given in
the interface specification, section AXI4 manager.

When a load completes, the loader checks the header and the layer counts of the bank's registers against
the rules of the interface specification (scratchpad section, load checks). The checks are one clock of
comparators in ``pkd_spad_chkimg`` and take the ``CHECK`` state.

A read error stops further bursts at once. Bursts already issued still return, and their beats are taken
and dropped, so the loader ends only when nothing is outstanding. Each of the three
outcomes (done, error, refused) pulses its event output for the statistics counters and its interrupt
output in the clock after it is decided.

Bank ownership with the sequencer
---------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Width
     - Meaning
   * - ``spad_load_req_bank``
     - spad
     - 2
     - Bit ``b`` is high from the clock after a load of bank ``b`` is accepted until the load ends
   * - ``seq_bank_free``
     - seq
     - 2
     - Bit ``b`` is high while no window assigned to bank ``b`` has a job waiting, issued or still in
       post-processing
   * - ``spad_bank_valid``
     - spad
     - 2
     - Bit ``b`` is high while bank ``b`` holds a checked image and the loader does not own it
   * - ``spad_net_layers``
     - spad
     - 2 x 3
     - Layer count of each bank, bank ``b`` at bits ``[3*b +: 3]``
   * - ``spad_net_desc``
     - spad
     - 2 x 4 x 40
     - Layer descriptors, layer ``l`` of bank ``b`` at bits ``[160*b + 40*l +: 40]`` in the layout of the
       image's descriptor beat (fields ``PKD_BANK_*`` in ``pkd_bank.vh``)

The sequencer must follow three rules:

* It assigns no window to bank ``b`` in any clock after the first clock in which ``spad_load_req_bank[b]`` is
  high, and none to a bank whose ``spad_bank_valid`` bit is low. It may therefore use a registered copy of
  ``spad_load_req_bank``.
* It drives ``seq_bank_free[b]`` low in the clock after it assigns a window to bank ``b`` and keeps it low
  until the last job of that window has been written by post-processing.
* It raises ``seq_bank_free[b]`` once each of its two batch slots has closed four batches after the rise
  of ``spad_load_req_bank[b]``, from the second clock after the later slot's fourth close. The loader
  then starts one clock later. With the reference network and no output stall this is about 960 clocks,
  computed and not measured.

The loader samples ``seq_bank_free`` from the second clock of ``WAIT`` on and enters ``RUN`` in the clock
after it sees the bit high. The bank's valid bit falls as ``RUN`` begins, so a bank under load is never
valid. Because every engine and post-processing read of bank ``b`` belongs to a job of a window assigned to
it, no read of bank ``b`` is requested while the loader owns it. When the load ends, ``spad_load_req_bank[b]``
falls in the clock in which ``spad_bank_valid[b]`` takes its new value.

Capture writer
--------------

``pkd_spad_cap`` has three parts: record assembly (``pkd_spad_cap_pack``), the capture buffer and the write
engine (``pkd_spad_cap_write``). It sees the
output-buffer stream at the head of the equalized-stream slice, only where the demapper takes a beat, so it
never holds the live path back.

Equalized-stream slice
~~~~~~~~~~~~~~~~~~~~~~

The stream from the output buffer passes through a two-entry register slice (``pkd_reg_slice``) on its way
to the demapper. A beat written into the slice in clock ``t`` is at its head, and so on ``spad_eq_*``, from
clock ``t + 1`` when the slice was empty. The head leaves where ``dmap_eq_ready`` is high, or during a run
where capture is ready. The slice moves one beat per clock while its sink is ready, and ``spad_eq_ready``,
``spad_eq_valid`` and the ``spad_eq_*`` fields are flip-flop outputs (``spad_eq_valid`` is gated by the
run flag), so no path runs from an input of the unit to these outputs. The slice adds one clock between the
output buffer and the demapper.

Record assembly decides at the first beat of each window. The window takes the next sequence number, and
it is kept when capture is on and not stopped and the buffer has room for its data beats and its header.
Otherwise it is dropped and counted at once. The symbols of a kept window are packed eight to a 128-bit
data beat at their position in the window (erased ones as zero), and each full beat, and the last partial
one, is written into the data RAM. The header (sequence number, frame number from the descriptor table,
window index, bank and erased flag) is written into the record RAM with the window's last beat, so a
record is visible to the write engine only when all its data is in place. The window index restarts at
0 on a beat with ``spad_eq_fstart`` set.

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Implementation
   * - Data beats
     - 32 x 128 bits (``PKD_SPAD_CAP_BEATS``)
     - ``pkd_ram_1r1w``
   * - Record headers
     - 16 x 70 bits (``PKD_SPAD_CAP_RECS``), header, data beat count, line count and epoch bit
     - ``pkd_ram_1r1w``
   * - Records in flight
     - 4 x 28 bits (``PKD_SPAD_CAP_OUT``)
     - registers

Room is counted by reservation. A kept window reserves its data beats and a header entry at its first
beat, and they are released when the write engine reads the beat or drops the record. The check therefore
never depends on how far the window has been packed.

The write engine takes the head record one clock after its header is read. A plan stage places the
record by the ring rule of the interface specification against the write position ``P`` of the records
already started and ``CAP_RD``, and registers the fit, the next position, the line address and the 4 KB
split, so the ring arithmetic has a clock of its own and the record is decided in the next clock. The fit
is false in a ring shorter than two records (fewer lines than twice the record's), which would otherwise
take its first record and then never place a second. When the record fits, the engine issues one address (two when the record
crosses a 4 KB page) and then generates the record's beats, the header beat, the data beats from the RAM
and zero padding, into a three-entry queue in front of the data channel, one beat per clock. The next
record is placed in the clock after the last beat of the current one is generated, so a one-line record
takes five clocks when the channels do not stall. When the record does not fit, or capture is stopped, it
is dropped and its data beats are skipped. Up to four records wait for their responses. ``wvalid`` does
not wait for ``awready``, as AXI4 requires. The memory models of the testbenches take a burst's data only
after its address, except in ``spad_cap_data_first`` and ``top_capture_early``, whose models raise
``wready`` without waiting for an address, so that bursts complete before their addresses.

Write responses are matched to the records in flight in order. The last response of a record publishes it
(``CAP_PTR`` moves to the position after it) when every response of the record was OKAY and capture is not
stopped. An error response is counted, stops capture and leaves ``CAP_PTR`` at the failed record. A
record whose responses return after the stop is counted as dropped.

A SEQ commit toggles an epoch bit that every buffered and in-flight record carries. Records of the old
epoch are discarded without a count when they reach the head, and their responses are taken without
effect, so the commit needs no flush of the RAMs. It also clears ``CAP_STOPPED`` and sets ``CAP_PTR``,
``P`` and ``CAP_SEQ`` to 0.

Input capture
-------------

The capture reader ``pkd_seq_cap`` sits in the sequencer beside the window store. It queues the erasure
record of every window (descriptor, frame start, held and bad bits) in a ``pkd_ram_1r1w`` of the record
depth, and the bank vectors of every batch as it is formed in an eight-entry queue. A window is taken
when both its record and its batch are known, so its bank is the one its tags carry, fill-mark rule
included. When either queue is full, the windows that do not fit are counted and later taken as void
windows, so the order between the two queues is kept.

A window walks its ``K1 / 4`` words from the first word of its span, one word per clock. A read is
issued only in a clock in which the tile fetch does not read the store, and the store bank's read port
is switched to capture for that clock. The tile fetch reads all four banks together and uses the data
in the next clock only after its own read, so capture data and tile data never mix. A window with no
bank, or whose span touches a dropped segment or lies before the episode, reads nothing and sends zero
words. For window ``w`` with ``a`` lead segments in a ring of ``S`` segments, the writer rewrites the
window's oldest slot only when it reaches segment ``w - a + S``, so a read is safe while
``seq_seg_done`` is below that limit. The limit is
checked before the first read and at the last one, because the segment count only grows, and a window
that fails it is sent void, which drops it whole in ``pkd_spad_cap``. Each word is registered and sent
two clocks after its read. A restart of the sequencer clears the queues but not the window being read,
because ``pkd_spad_cap`` has already opened its record. That window goes on to its last word, which is
sent void, so the record is dropped whole and counted, and the sequencer does not wait for it.

``pkd_spad_cap`` takes these words in place of the output-buffer beats. Four samples fill half a data
beat, the record has ``K1`` samples, and the header takes the bank, descriptor and erased flag of the
window. A void window is refused at its first word (counted in ``CAP_DROP``), or, when it becomes void at
its last word, its header is written with a void bit and the write engine drops it at the head.

Memory-sourced runs
-------------------

A write of ``SRC_START`` sets ``spad_src_hold`` for one clock, and the start is decided in that clock from
``seq_idle`` and ``seq_src_free``. The hold also keeps the sequencer from starting a lock episode, so
the two never meet. An accepted start raises ``spad_src_run`` and starts ``pkd_spad_src``, which sizes the
run in three clocks (own-segment words ``SRC_COUNT * STEP / 2``, stream words
``(2 * STEP * (SRC_COUNT - 1) + K1) / 4``, and the larger of the two to send). It issues bursts that end
at 256-byte boundaries when its 32-beat buffer has room for them, keeps the error flag of each burst in a
four-entry queue, and hands out a burst's beats only when its last beat has arrived, so a read error tags
every word of the burst. Words past the stream are zero, and words past the last window's own segment
carry ``spad_src_tail``.

``pkd_seq_src`` clears the sequencer three clocks after the run starts, once the geometry with a lead of
0 and a whole-window reach has settled, and then passes the words to the store writer in place of the
live input. It takes a word only when the writer will not drop its segment, by the writer's own rule on
its own count of segments. Tail words are written but marked like padding, so they make no window, and
``SRC_COUNT`` windows are built. After the last word it signals the end of the episode, the writer pads
as after a loss of lock, and the sequencer restarts. While the run is active the bank choice receives a
distance report of "none" for every assigned window, because the demapper sees nothing. When the run
ends, ``pkd_seq_src`` clears the sequencer again with the live geometry before the input stage may start.

During the run ``spad_eq_valid`` is held low, and the head of the slice leaves only when capture is ready,
which it is at a window's first beat only when its buffer has room for the record. The write engine waits
while the ring is full instead of dropping, except in a ring shorter than two records, where it drops
every record at the head as in live capture. ``pkd_spad_run`` counts the windows whose last beat
(``spad_eq_wlast``) has left the slice during the run, and the run ends when that count reaches
``SRC_COUNT``, no record is buffered or in flight and the reader is idle. The count is taken at the last
beat because a window whose record is refused at its first beat (capture stopped) leaves no state in
capture while the rest of its beats still wait in the output buffer, and those beats would reach the
demapper once the run flag falls. ``SRC_ERR`` counts records of the run whose held bit is set, in the
sequencer.

Verification
------------

The bound checker ``pkd_spad_chk`` checks the AR channel (stable while waiting, fixed size, burst type,
cache and ID, at most 16 beats, no 4 KB crossing, at most four bursts of each ID outstanding), the fixed fields and
strobes of the write channels,
that the loader writes a bank only while it owns it, that no read of an owned bank is requested, that a
read names a valid bank, that ``RUN`` begins only after ``spad_load_req_bank`` was high and ``seq_bank_free``
seen high, and one-clock event pulses. Its module ``pkd_spad_cap_chk``, bound to ``pkd_spad_cap``,
checks that the address and data channels hold while they wait, that every burst is whole lines inside
one 4 KB page with as many beats as its address asked for (the bursts of the two channels are paired in
order, whichever channel completes first), the buffer bounds, that data is written only for
a kept window, that responses come only for records in flight, that ``CAP_PTR`` and the write position stay
inside the ring, and the event ranges. ``pkd_spad_src_chk`` checks the source buffer and burst queue
bounds, that beats arrive only during a run and that a word holds until the sequencer takes it, and
``pkd_seq_cap_chk`` that capture reads one store bank only in clocks without a tile fetch, that the batch
queue holds at most eight batches and that every window sent to the capture writer ends with its last
word, also across a restart.
``pkd_spad_eq_chk`` checks that the equalized-stream slice holds at most two beats with ``spad_eq_ready``
low exactly when it holds two, that its head holds until its sink takes it, that ``spad_eq_valid`` is
low during a run, that a run starts only with the slice and the output queue empty, and that a run ends
only when all ``SRC_COUNT`` of its windows have passed the output buffer into the slice and the slice is
empty. ``pkd_spad_ring_chk``, bound to ``pkd_spad_cap_write``,
checks that no record is placed in a ring shorter than two records and that such a record is dropped as
soon as it could start, also during a run. The memory-sourced runs are exercised at the top level by
``top_capture_src`` and at the unit level by ``spad_src``.

The tests below run both builds under ``make test``. Their images come from ``gen.py``, which writes them
in the format of the interface specification, and the testbench compares every read-back against the image
it placed in its AXI4 memory model. The memory model answers with random address-ready delays, random
latency per burst and random gaps between beats, and fails on a burst that crosses 4 KB.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``spad_load``
     - Loads of both banks from bases next to 4 KB boundaries, read-back of every weight word, row
       parameter, shift, activation, table entry and descriptor, images with a bad magic number and with
       each layer-count fault, a load of the primary bank and a load during a load (both refused), and a
       load requested while the engine reads the bank, which waits for ``seq_bank_free`` and then
       completes within the bound, while the other bank is read throughout
   * - ``spad_fault``
     - SLVERR and DECERR injected at random beats (load aborted, bank invalid, outstanding bursts drained,
       interrupt), a good load afterwards, reset in the middle of a load with every output checked in
       reset, and after reset a load of the invalid primary bank (accepted) and a second one once it is
       valid (refused)
   * - ``spad_cap``
     - Output-mode capture from an output-buffer stream with random gaps, ready, erasures, banks and frame
       starts, against an AXI4 memory model with random ready on both write channels and random response
       latency, and a software reader that checks every record (header, symbols, zero padding) in ring
       order and advances ``CAP_RD``. Scenarios: capture off, a moderate rate with no drop, full rate with
       write backpressure (drops), two-line records across 4 KB boundaries (split bursts), a seven-line
       ring with a slow reader (wrap with a skipped tail, ring full), a ring too small for any record,
       SLVERR after 20 records and DECERR on the first (capture stopped until a commit, counts), a refused
       ``SRC_START``, reset under traffic, and a commit while records are buffered and in flight (none
       of them published or counted). Every written, dropped and failed record is counted against
       the windows offered, and the memory model fails a write into a record that is published and not yet
       read. ``pkd_axi4_chk`` runs on all five channels.
   * - ``spad_cap_data_first``
     - The bench of ``spad_cap`` with ``+data_first``. Its memory model keeps ``wready`` high while fewer
       than 64 beats wait for their address, takes the address on 40% of clocks and answers 1 to 60
       clocks late. Records of 64 bytes (``STEP`` 16, one 4-beat burst) and then of 128 bytes
       (``STEP`` 32, one 8-beat burst) are written and checked as in ``spad_cap``, and the bench fails
       when no burst completed before its address.
   * - ``spad_cap_input``
     - Input capture on the whole chain, because the records come from the sequencer's window store: 12
       frames of the four modulations at 4 samples per symbol, a ring of 48 records read by software, 10%
       output backpressure. Every record's mode, bank, sequence and ring offset, the shared samples of
       neighbouring windows, and the LLRs of every fully captured frame computed from the captured inputs
       through the bank's network against the LLR port, bit for bit, and ``CAP_WRITTEN`` and ``CAP_DROP``
       against ``CAP_SEQ``. In the large build the restart after the input-idle flush at the end of the
       file meets a window being read, which is dropped whole. The test reaches no other drop and no
       placeholder.
   * - ``spad_cap_sched``
     - The schedule test of the sequencer (reference network, a stall to build a backlog) with input
       capture forced on, so the capture reader reads the window store in every clock the tile fetch
       leaves free. Its own check still requires every symbol bit-exact and 224 clocks per two batches,
       and the bench fails if capture read no store word.
   * - ``spad_src``
     - Memory-sourced runs against a stand-in for the sequencer and the output buffer, with random ready
       on every channel, a software reader that checks every record and counts from the ring model.
       Cases: ``ring_r`` (``STEP`` 16, a 64-byte ring, 6 windows), ``ring_wrap`` (``STEP`` 32, a 192-byte
       ring for a run and for live capture, then a 256-byte ring that holds records), ``write_err``
       (SLVERR on record 9 of 16 and DECERR on record 0 of 20, with the last window held back until
       capture has stopped and paused inside, then a clean run) and ``read_err`` (SLVERR and DECERR on a
       stream burst, also in a ring too short for any record). Every run must end with nothing of it left
       in the output buffer and no beat offered to the demapper, with its counts, ``CAP_PTR``,
       ``CAP_SEQ``, ``SRC_RESULT`` and one ``SRC_DONE`` interrupt as the model gives them
