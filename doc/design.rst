Puku-DEMOD design
=================

Puku-DEMOD is one synchronous block on a single 320 MHz clock. Samples enter on the ADC bus, pass through
the units below in a fixed order and leave as LLRs on the AXI4-Stream port. The reset input is synchronized
by ``pkd_rst_sync`` and every unit sees the synchronized reset, so reset is asserted at once and released on a
clock edge.

.. code-block:: text

   ADC -> fe -> dec -> mf -> str -> fsc -> seq ==> mxe -> pp -> dmap -> LLR stream
                                            ^        ^      |
                                            +- spad -+------+   (weights, windows, hidden layers, output)
                                               |
                                     AXI4 manager (loader, capture)      regs <- AXI4-Lite

Units 1 to 5 (``fe`` to ``fsc``) form a push pipeline with no backpressure, because the ADC cannot wait.
Each stream carries up to ``LANES`` items per clock packed from lane 0 with a count, and every item carries
an erasure tag. The only backpressure source is the LLR stream. It fills the output buffer, then the
sequencer stops issuing jobs, then the window store fills.

Streams between units
---------------------

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Signals
     - Contents per item
   * - Sample
     - fe, dec, mf, str
     - ``<u>_smp_cnt``, ``_i``, ``_q``, ``_tag``
     - 16-bit I and Q, erasure tag
   * - T/2
     - str to fsc
     - ``str_t2_cnt``, ``_i``, ``_q``, ``_tag``, ``_mid``, ``_slip``, ``_at``
     - as above, symbol phase (on-time or midpoint), slip code on on-time items, and per clock the
       filter sample of the first on-time item
   * - Symbol-tagged T/2
     - fsc to seq
     - ``fsc_t2_*``, ``fsc_desc_tab``
     - as above, derotated, frame position, symbol type, descriptor index, slip code 3 on every item of a
       dropped frame
   * - Equalized symbol
     - pp to spad, spad to dmap
     - ``pp_eq_*``, ``spad_eq_ready``, then ``spad_eq_*``, ``dmap_eq_ready``
     - INT8 I and Q, erasure, symbol type, descriptor index, bank, frame and window markers

In a stream with a count, lane ``l`` holds item ``l`` of the clock when ``l`` is below the count, and the
lanes at and above the count are don't-care. The equalized-symbol stream moves a beat in every clock in which
valid and ready are both high. The scratchpad and the demapper each take it into a two-entry register
slice, so both readies come from flip-flops and no path runs from one unit through another and back. Lane 0 is the oldest item. The midpoint item of a symbol
follows its on-time item, and a slip code rides on the on-time item of the symbol it concerns.

Register interface of the units
-------------------------------

``pkd_regs`` owns the AXI4-Lite port and every shadow and active copy. Each unit ``u`` receives its active
configuration as a flat vector ``reg_<u>_cfg``, in which configuration word ``w`` bit ``b`` is vector bit
``32*w + b``, the last written control words ``reg_<u>_ctl`` with one-clock strobes ``reg_<u>_ctl_wr``, and
it drives its status words ``<u>_stat``. Field positions are the localparams of ``pkd_<u>_regs.vh``. The
demapper's block is paged, so it receives both pages and the active page number.

Units
-----

.. include:: design/regs.rst

.. include:: design/fe.rst

.. include:: design/dec.rst

.. include:: design/mf.rst

.. include:: design/str.rst

.. include:: design/fsc.rst

.. include:: design/seq.rst

.. include:: design/mxe.rst

.. include:: design/pp.rst

.. include:: design/spad.rst

.. include:: design/dmap.rst

Memories and wrappers
---------------------

Every memory sits behind ``pkd_ram_1p`` (one port) or ``pkd_ram_1r1w`` (one read and one write port).
Both read with one clock of latency. The 1R1W wrapper returns the old word when a read and a write meet on
one address in one clock. Their bodies are behavioural arrays. In synthesis, arrays of 4,096 bits or more
map to the ASAP7 macros and smaller ones become flip-flops.
