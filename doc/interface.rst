Puku-DEMOD interface specification
==================================

Puku-DEMOD takes complex ADC samples on a push bus, demodulates the buyer's framed waveform and delivers
soft decisions on an AXI4-Stream port. Software configures it over AXI4-Lite and gives it weight images
in memory that it fetches through a 128-bit AXI4 manager. Everything is synchronous to one clock, ``clk``,
at 320 MHz.

This document is what you need to drive the block and check it from its ports. The microarchitecture is
in the design document.

Builds
------

One RTL source gives both builds. The top-level parameter ``LANES`` sets every width that scales, and
``ROWS`` and ``COLS`` set the matrix array.

.. list-table::
   :header-rows: 1

   * - Parameter or figure
     - Large build
     - Small build
   * - ``LANES`` (ADC samples per clock)
     - 4
     - 1
   * - ``ROWS`` x ``COLS`` (matrix array)
     - 32 x 16
     - 32 x 4
   * - ADC rate
     - 1.28 GS/s
     - 320 MS/s
   * - Supported symbol rate
     - 10 to 600 Mbaud
     - 10 to 150 Mbaud
   * - LLR symbol slots per beat
     - 4
     - 1
   * - ``m_axis_llr_tdata`` width
     - 144
     - 40
   * - ``m_axis_llr_tuser`` width
     - 13
     - 7

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 320 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. It is synchronized inside the block and released on a clock edge.
   * - ``adc_valid``
     - in
     - 1
     - All lanes carry a sample in this clock. The ADC cannot be stalled.
   * - ``adc_i``, ``adc_q``
     - in
     - 12 x ``LANES``
     - Two's complement samples, lane ``l`` at bits ``[12*l +: 12]``, lane 0 oldest.
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite subordinate, 16-bit byte address, 32-bit data, all five channels with ``awprot``
       and ``arprot`` (ignored).
   * - ``m_axi_*``
     - 
     - 
     - AXI4 manager, 32-bit address, 128-bit data, 4-bit ID, INCR bursts, all five channels.
   * - ``m_axis_llr_tvalid``, ``m_axis_llr_tready``
     - out, in
     - 1, 1
     - LLR stream handshake.
   * - ``m_axis_llr_tdata``
     - out
     - 144 or 40
     - Symbol slots of six 6-bit LLRs, see `LLR stream`_.
   * - ``m_axis_llr_tuser``
     - out
     - 2 x ``LANES`` + 5
     - Per-slot valid and erasure, frame start and mode.
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - Beat holding the frame's last data symbol.
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high, the OR of the enabled interrupt status bits.

The AXI4 manager signals are ``m_axi_awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``,
``awprot``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``,
``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arcache``,
``arprot``, ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid`` and ``rready``,
each with the prefix ``m_axi_``. The AXI4-Lite signals are ``s_axil_awaddr``, ``awprot``, ``awvalid``,
``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``,
``arprot``, ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid`` and ``rready``, each with the prefix
``s_axil_``.

Reset
-----

``rst_n`` is asserted asynchronously and released on a clock edge. Inside the block it drives a two-flop
synchronizer whose flops are cleared at once by a low ``rst_n``, and the block leaves reset at the second
rising edge of ``clk`` at which ``rst_n`` is high.

.. list-table::
   :header-rows: 1

   * - Output
     - In reset
   * - ``irq``, ``m_axis_llr_tvalid``
     - low
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``
     - low, and also in the first clock after the release
   * - ``s_axil_bvalid``, ``s_axil_rvalid``
     - low
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready``, ``m_axi_rready``
     - low

In silicon these outputs fall together with ``rst_n``. A testbench must check them from the first rising
edge of ``clk`` after the fall of ``rst_n`` on, and at every edge while ``rst_n`` stays low. Before that
edge an RTL simulation that starts from random initial state can show any value on them, because the
synchronizer output starts at a random value and its asynchronous clear only acts on a falling edge of
``rst_n``, which a simulation that starts with ``rst_n`` low never sees. The first rising edge clears the
synchronizer, and with it every control flop of the block.

After the release every register holds its reset value, no frame is locked and both weight banks are
invalid. ADC samples that arrive during reset are dropped. A reset in mid-operation abandons every
transfer in flight on the AXI4-Lite and AXI4 ports without a response, so the manager of the AXI4-Lite
port and the memory must be reset with the block.

Frame format
------------

The waveform is a sequence of frames of ``FRAME_LEN`` symbols. Symbols are numbered from 0 at the first
unique-word symbol, and this number is the frame position carried by every item after frame sync.

.. list-table::
   :header-rows: 1

   * - Part
     - Length in symbols
     - Content
   * - Unique word
     - ``UW_LEN``, 32 to 128
     - BPSK. Symbol ``k`` is +1 when bit ``k`` of the pattern registers is 0 and -1 when it is 1.
   * - Header
     - 4 x ``HDR_REP``
     - BPSK, the 4-bit mode with each bit repeated ``HDR_REP`` times (odd, 1 to 15). Mode bit 0 is sent
       first, so header symbol ``h`` carries mode bit ``h / HDR_REP``. A bit of 0 is sent as +1.
   * - Payload
     - the rest
     - Data symbols of the frame's modulation, with a block of ``PILOT_LEN`` pilot symbols after every
       ``PILOT_SPACING`` data symbols. A pilot is the point +1 (zero phase, the data constellation's
       reference amplitude). The frame ends after ``FRAME_LEN`` symbols, wherever that falls.

The frame length must be at least 256 symbols and a multiple of the window step. The unique word and
header together take at most 188 symbols, so they always fit. A commit that breaks one of these rules is
refused. The mode indexes a
16-entry table that gives the modulation (QPSK, 8PSK, 16APSK or 32APSK). A ``PILOT_LEN`` of zero sends no
pilots.

Symbols are sent at unit average energy for every modulation. The pilot, unique-word and header symbols
have unit energy as well.

LLR stream
----------

.. include:: interface/llr.rst

Register map
------------

Software sees 32-bit registers at 16-bit byte addresses. Byte address bits 15 to 9 select a block, one
for each unit that has registers, and bits 8 and 7 select a section of the block.

.. list-table::
   :header-rows: 1

   * - Block base
     - Block
   * - ``0x0000``
     - Global: identity, commit, interrupts, status
   * - ``0x0200``
     - Front end (``fe``)
   * - ``0x0400``
     - Decimation (``dec``)
   * - ``0x0600``
     - Matched filter (``mf``)
   * - ``0x0800``
     - Timing recovery (``str``)
   * - ``0x0A00``
     - Frame sync and carrier (``fsc``)
   * - ``0x0C00``
     - Inference sequencer (``seq``)
   * - ``0x0E00``
     - Scratchpad and loader (``spad``)
   * - ``0x1000``
     - Soft demapper and frame-level pages (``dmap``)
   * - ``0x1200``
     - Statistics counters
   * - others
     - Unmapped

.. list-table::
   :header-rows: 1

   * - Offset in a unit block
     - Section
     - Behaviour
   * - ``0x000`` to ``0x0FC``
     - Configuration
     - Read and write. A write goes to the shadow copy, a read returns the shadow copy. The unit uses
       the active copy, which takes the shadow at the commit of the unit's group.
   * - ``0x100`` to ``0x17C``
     - Control
     - Read and write. Takes effect when the write lands (see the timing table below), with a one-clock
       strobe to the unit. The unit acts on the whole word as it reads after the write, so an action bit
       whose byte is not strobed acts with its last written value (after a write that set ``LOAD_START``, a
       write of byte 0 alone to change ``LOAD_BANK`` requests a load). A read returns the last value written.
   * - ``0x180`` to ``0x1FC``
     - Status
     - Read only. Writes are accepted and ignored.

Words inside a section that the unit does not define read as zero, ignore writes and respond OKAY.
An access to an unmapped block returns DECERR, and a read of it returns zero. Byte strobes are honoured on
every writable register, so a write with ``wstrb`` of ``4'b0001`` changes bits 7 to 0 only. Bits that a
register does not define read as zero. The C register header ``sw/pkd_regs.h`` gives every address, field
shift, mask and reset value. It is generated from the RTL include files by ``sw/gen_regs_h.py``.

A write issues in the clock in which both its address and its data are present and the response path has
room, which is the clock of the later of the two handshakes while ``bready`` is high. The address and the
data may arrive in either order. One of each can wait inside the block, so ``awready`` and ``wready`` are
low only while a waiting address or data word cannot issue, and in reset and the first clock after it. The
same holds for ``arready``. A read issues in the clock of its ``arvalid``
and ``arready`` handshake. Writes issue one per clock and reads one per clock, independently of each other,
for as long as the manager takes the responses. Up to four write responses and five read responses are
buffered, and responses of each channel return in issue order. Reads have no side effects.

.. list-table::
   :header-rows: 1

   * - Event, for a transfer that issues in clock ``t``
     - Clock
   * - Register takes the written value, and a control word's strobe is high at the unit
     - ``t + 3``
   * - ``bvalid`` rises, when no earlier response is waiting
     - ``t + 3``
   * - Register value returned by a read is sampled
     - ``t + 2``
   * - ``rvalid`` rises, when no earlier response is waiting
     - ``t + 4``

A read therefore returns every write that issued in an earlier clock and no write that issued in the same
or a later clock. A read and a write of one register that issue in the same clock are both served, and the
read returns the value before the write. A status word and a counter are sampled in clock ``t + 2``. A write
with ``wstrb`` of zero changes nothing and is answered as usual.

A write to a configuration word of a group whose commit is being checked or is pending (see `Commit
groups`_) is refused with SLVERR and leaves the shadow unchanged. The test is made in clock ``t + 1`` of the
write, so a configuration write that issues after the ``COMMIT`` write of its group is refused until the
pending bit has cleared. Writes issue one per clock, so a configuration write never issues together with
the ``COMMIT`` write, and one that issues before it is among the checked values and becomes active with the
commit. This keeps the values that were checked equal to the values that become active.

Commit groups
~~~~~~~~~~~~~

Configuration is grouped by the point at which it can change without corrupting the stream.

.. list-table::
   :header-rows: 1

   * - Group
     - Blocks
     - Safe point
   * - FRONT
     - ``fe``, ``dec``, ``mf``, ``str``
     - The next filter block boundary, that is the clock in which the filter input has taken the last of
       a block of 128 new samples, or any clock in which no partial block is held.
   * - FRAME
     - ``fsc``, ``dmap``
     - The next frame start while frame sync is locked, or any clock in which the frame unit ``STATE`` is
       not lock.
   * - SEQ
     - ``seq``, ``spad``
     - The next clock in which the sequencer ``IDLE`` status is set (not locked, no window in flight).

Software writes the shadows, then writes 1 to the group's bit of ``COMMIT``. A ``COMMIT`` write that
issues in clock ``t`` is a request in clock ``t + 2``, and the group's bit reads 1 from clock ``t + 3``.
The rules of the group (see `Errors and interrupts`_) are checked against the shadow values of that clock and decided
five clocks later, in clock ``t + 7``. If a rule is broken the commit is refused. The group's error code is
set in ``COMMIT_STATUS``, the commit-error interrupt status bit is set, the bit in ``COMMIT`` clears and the
active copy stays as it was, all from clock ``t + 8``. Otherwise the commit is pending from clock ``t + 8``
until the first clock in which the group's safe point is present, at the end of which the shadow becomes
active. The group's bit clears in the next clock, which is the clock in which the units first see the new
values. The shadow cannot change while the bit reads 1, because configuration writes to the group are
refused. A request while the group's bit reads 1 is absorbed and is not checked again.

A FRONT commit therefore applies within 128 samples at the filter input, which is 128 x 2^``DEC_STAGES``
ADC samples. When the ADC input stops while a partial block is held, the commit waits for the input. A SEQ
commit requested while the sequencer runs a lock episode stays pending until lock is lost and every window
has left (a write of ``RELOCK`` forces this).

The frame length rule joins two groups (the frame length is in the FRAME group, the window step in the SEQ
group). A request of either group checks its own shadow against the other group's active value and, when
the other group's bit reads 1 or is requested in the same clock, against the other group's shadow as well.
Every order in which the two commits can complete then leaves a valid pair active.

The frame-level settings in the ``dmap`` block (mode table, constellation, bit labels, LLR scale) are kept
in two pages. A frame takes the active page at its start and keeps it until its last LLR has left the
block. A FRAME commit writes the shadow into the page that new frames do not use and then flips
``FRAME_PAGE`` in ``STATUS``, so frames that start from then on take the new page. While frames of the page
that would be overwritten are still in flight, the commit stays pending with ``BUSY`` in ``COMMIT_STATUS``
set, and it completes at the first safe point after they have drained. Frames that start meanwhile take
the current page.

A frame is in flight for its page from its header decision until its last beat (``tlast``) is accepted on
the LLR port. A frame that the sequencer does not take, such as one that starts while the sequencer drains
after a loss of lock (see the sequencer section), sends nothing to the LLR port. It is released shortly
after its start, so it never holds a commit. A frame dropped for want of a descriptor entry
(``FRAME_DROP``) is never in flight.

Global block
~~~~~~~~~~~~

.. include:: interface/global.rst

Unit blocks
~~~~~~~~~~~

.. include:: interface/fe.rst

.. include:: interface/dec.rst

.. include:: interface/mf.rst

.. include:: interface/str.rst

.. include:: interface/fsc.rst

.. include:: interface/seq.rst

.. include:: interface/spad.rst

.. include:: interface/dmap.rst

Statistics counters
~~~~~~~~~~~~~~~~~~~

.. include:: interface/counters.rst

AXI4 manager
------------

.. include:: interface/maxi.rst

Errors and interrupts
---------------------

.. include:: interface/errors.rst

Resource conflicts and ordering
-------------------------------

.. include:: interface/ordering.rst

Chain latency
-------------

.. include:: interface/latency.rst
