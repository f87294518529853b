Scratchpad and loader
=====================

The scratchpad ``pkd_spad`` holds the two weight banks and their parameters, and its loader fills a bank
from a bank image in memory through the AXI4 manager. The engine reads one weight word per clock, and
post-processing reads row parameters and the activation table, all with a fixed latency of two clocks. A
bank is owned either by these readers or by the loader, never by both. The sequencer gives a bank up when a
load is requested and the loader hands it back, valid or invalid, when the load ends. The window store
belongs to the sequencer and the hidden and output buffers to post-processing. Capture and memory-sourced
windows are not built in this release, so the manager's write channels stay idle.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LANES``
     - 4
     - Build lane count, taken for uniformity and not used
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
     - 160, 64, 2
     - Configuration (capture, unused in this release), control words and their write strobes
   * - ``spad_stat``
     - out
     - 96
     - Status words
   * - ``reg_seq_k1``, ``reg_seq_step``, ``reg_seq_primary``
     - in
     - 7, 6, 1
     - Active ``K1`` and ``STEP`` of the sequencer, and its ``PRIMARY`` control bit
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
select drives more than 16 loads.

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
current ``PRIMARY`` bank of the sequencer, or when a load is already waiting or running. An accepted request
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
* It raises ``seq_bank_free[b]`` within two batches plus the job completion bound of the rise of
  ``spad_load_req_bank[b]``.

The loader samples ``seq_bank_free`` from the second clock of ``WAIT`` on and enters ``RUN`` in the clock
after it sees the bit high. The bank's valid bit falls as ``RUN`` begins, so a bank under load is never
valid. Because every engine and post-processing read of bank ``b`` belongs to a job of a window assigned to
it, no read of bank ``b`` is requested while the loader owns it. When the load ends, ``spad_load_req_bank[b]``
falls in the clock in which ``spad_bank_valid[b]`` takes its new value.

Verification
------------

The bound checker ``pkd_spad_chk`` checks the AR channel (stable while waiting, fixed size, burst type,
cache and ID, at most 16 beats, no 4 KB crossing, at most four bursts outstanding), idle write channels,
that the loader writes a bank only while it owns it, that no read of an owned bank is requested, that a
read names a valid bank, that ``RUN`` begins only after ``spad_load_req_bank`` was high and ``seq_bank_free``
seen high, and one-clock event pulses.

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
       interrupt), a good load afterwards, and reset in the middle of a load with every output checked in
       reset and a complete load after it
