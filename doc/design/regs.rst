Registers and statistics
========================

The register block ``pkd_regs`` terminates the AXI4-Lite port, keeps the shadow and active copies of every
unit's configuration, runs the commit checks and safe points, and holds the statistics counters and the
interrupt status. Units see plain vectors and never the bus.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``pkd_regs``
     - Ports and the connections between the modules below
   * - ``pkd_regs_axi``
     - AXI4-Lite handshakes, one waiting address and data word per channel, response FIFOs
   * - ``pkd_regs_fifo``
     - Small response FIFO in flip-flops
   * - ``pkd_regs_decode``
     - Transfer pipeline, block decode, refusal test, per-block copies and the read join
   * - ``pkd_regs_global``
     - Global block words, commit requests and error clears, interrupt sources
   * - ``pkd_regs_units``
     - The eight unit banks and the masks built for ``fe`` and ``dec``
   * - ``pkd_regs_bank``
     - Shadow, active (one or two pages), control words and strobes, read mux of one unit block
   * - ``pkd_regs_rules``
     - Commit rules that compare shadow fields against constants
   * - ``pkd_regs_commit``
     - Check, pending and apply state per group, frame counts per page, error codes
   * - ``pkd_regs_rem``
     - Pipelined remainder test of the frame length by the window step
   * - ``pkd_regs_evt``
     - Routing of the unit events to the counters and interrupt sources, edge detects of timing lock and
       input idle
   * - ``pkd_regs_cnt``
     - Saturating statistics counters and their read mux
   * - ``pkd_regs_irq``
     - Sticky interrupt status, enables and the registered ``irq``

Transfer pipeline
-----------------

A write issues in ``pkd_regs_axi`` when its address and data are both present and a response slot is free.
The slot test uses a registered count of issued and not yet returned responses, so no path runs from
``bready`` or ``rready`` to the issue logic. The count limits are four writes and five reads, which is
what it takes to issue one transfer per clock with the pipeline depth below while the manager takes every
response at once. The ready outputs are low in reset and in the first clock after it, because they are
gated by a flop that sets on the first clock edge out of reset.

.. list-table::
   :header-rows: 1

   * - Stage
     - Write
     - Read
   * - issue (clock ``t``)
     - address, data and strobes taken from the bus or the waiting register
     - address taken from the bus or the waiting register
   * - s1 (``t + 1``)
     - block decode, response code, refusal test, per-block copy
     - block decode, response code, per-block copy
   * - s2 (``t + 2``)
     - the addressed block writes its register, response pushed
     - each block muxes its addressed word into a register
   * - s3 (``t + 3``)
     - ``bvalid``
     - the block words are ORed and the response pushed
   * - ``t + 4``
     -
     - ``rvalid``

The per-block copies at s1 keep the write data, strobes and word index to one register level per block, so
the fan-out of the bus word is split by ten before it reaches the register flops. Every block register that
is not addressed returns zero, so the join at s3 is an OR of ten words. Reads have no side effects, which is
why a read can sample at s2 while an older write lands in the same clock without any hazard logic.

A configuration write is refused at s1 when its group is checked or pending, or when the write in s2 is the
``COMMIT`` request of that group. The second term closes the one-clock window between the request and the
group's hold bit.

Register banks
--------------

One ``pkd_regs_bank`` serves each unit block. Its parameters are the word counts, the reset and mask
vectors of the unit include, and ``PAGED``. Writes merge byte lanes and then apply the mask, so undefined
bits always read zero. The ``fsc``, ``seq``, ``spad`` and ``str`` includes give their masks. For ``fe`` and
``dec`` the masks are built inside ``pkd_regs_units`` from the field positions and widths of their includes. The
``mf`` and ``dmap`` includes give no mask yet, so their banks keep all 32 bits of every word. A unit with no
control or status words still gets a one-word port, tied to zero or ignored, because Verilog-2005 has no
zero-width vectors.

The active copy takes the shadow in the clock in which the group's ``cmt_apply`` is high. The paged bank
(``dmap``) keeps two active pages and writes the shadow into the page that new frames do not use, selected
by ``reg_frame_page`` before it flips. ``reg_dmap_cfg_p0`` and ``reg_dmap_cfg_p1`` are both always valid,
so a frame in flight keeps reading the page it took at its start.

Every ``reg_*`` output is the output of a register: the active copies and the control words and strobes of
the banks, and the page and commit pulses of ``pkd_regs_commit``. No gate follows the register, and the top
level wires the buses to the units unchanged (a unit port may take a field of a bus). The boundary timing of
the units relies on this, as described in the Timing section of the synthesis guide, so keep any new logic on
these outputs ahead of the register.

Commit machinery
----------------

A request starts a five-clock check in ``pkd_regs_commit``. The constant rules of ``pkd_regs_rules`` are
captured as a broken-rule mask in the request clock. The frame length rule needs a remainder, and three free
running ``pkd_regs_rem`` pipelines compute the frame length modulo the window step for the pairs (FRAME
shadow, SEQ active), (FRAME shadow, SEQ shadow) and (FRAME active, SEQ shadow). Each pipeline samples its
operands every clock and does four restoring steps per stage over four stages, so its result in clock
``T + 5`` belongs to the values of clock ``T``. The check joins that result with the captured mask and
reports the lowest broken rule. No divider is used, and the remainder of a zero step counts as a failure.

Because the shadow of a held group cannot change, only one check per group is ever in flight and one capture
register per group is enough. The cross-group terms are captured with the request, so a SEQ shadow that is
itself being checked or pending also constrains a FRAME request, and the reverse.

The apply strobe is the AND of the pending bit and the safe-point input. It drives the enable of every active
flop of its group, so it is the one combinational path from a unit input to several thousand loads. The
safe-point inputs must therefore come straight from unit flops. At 3,125 ps that leaves room for a buffer tree
after one AND gate. The FRAME safe point also needs the frame count of the page to be overwritten to be zero.
Those counts are five bits per page, incremented by ``fsc_frame_start`` and decremented by
``dmap_frame_done`` and by ``fsc_frame_untaken`` (a frame the sequencer does not take) with their page
inputs. The finish and the untaken pulse can meet in one clock, so the count can fall by two.

Counters and interrupts
-----------------------

Each counter adds a 3-bit event count in one 33-bit addition and saturates on the carry. The clear selects
zero as the addend base, so the events of the clearing clock are kept. The counter width is the parameter
``CNT_W`` of ``pkd_regs`` and ``pkd_regs_cnt``. The product uses only the default of 32, and a unit bench
may build the block with narrower counters to reach saturation in a short run. Interrupt status bits set on their
source and clear on a W1C write, with the set winning. ``irq`` is a flop fed by the OR of the enabled bits.
The commit-error and busy-cleared events come from ``pkd_regs_commit`` and are ORed into their ``irq_src``
bits, which ``pkd_regs_evt`` leaves at zero.

``pkd_regs_evt`` takes the event outputs of the units and builds the 3-bit event count of every counter
and the source of every other interrupt bit, as the table below lists. A bit whose source is an event
count is set when the count is not zero. ``FRAME_DROP`` adds the drops of the frame unit and the
sequencer, which fits three bits because each unit drops at most one frame per clock. Two flip-flops keep
``str_lock`` and ``fe_input_idle`` of the clock before, so ``TIMING_LOST`` fires in the clock of every fall
of timing lock and ``INPUT_IDLE`` in the clock of every rise of the input-idle level. The routing has no
other register, so every event reaches its counter and status bit in the clock that the interface
specification gives. This logic belongs to the block rather than to the top level, so that its delay lies
inside the block's boundary budget (see the Timing section of the synthesis guide).

.. list-table::
   :header-rows: 1

   * - Ports
     - Counters
     - Interrupt bits
   * - ``fe_evt_clip``, ``fe_evt_impulse``, ``fe_evt_dropout``
     - ``CLIP``, ``IMPULSE``, ``DROPOUT``
     -
   * - ``fe_evt_relearn``
     - ``AGC_RELEARN``
     - ``AGC_RELEARN``
   * - rise of ``fe_input_idle``
     - ``INPUT_IDLE``
     - ``INPUT_IDLE``
   * - ``str_evt_skip``, ``str_evt_insert``
     - ``TIMING_SKIP``, ``TIMING_INSERT``
     -
   * - fall of ``str_lock``
     -
     - ``TIMING_LOST``
   * - ``fsc_evt_lock``, ``fsc_evt_unlock``, ``fsc_evt_cycle_slip``
     - ``FRAME_LOCK``, ``FRAME_LOST``, ``CYCLE_SLIP``
     - ``FRAME_LOCK``, ``FRAME_LOST``, ``CYCLE_SLIP``
   * - ``fsc_evt_unconfirmed``, ``fsc_evt_seg_erase``
     - ``UW_UNCONFIRMED``, ``SEG_ERASE``
     -
   * - ``fsc_evt_frame_drop`` and ``seq_evt_frame_drop``
     - ``FRAME_DROP``, their sum
     - ``OVERFLOW``
   * - ``seq_evt_overflow``
     - ``OVERFLOW_SEG``
     - ``OVERFLOW``
   * - ``seq_evt_fb_window``, ``seq_evt_mixed_fb``, ``seq_evt_fb_redirect``, ``seq_evt_no_bank``
     - ``FB_WINDOW``, ``MIXED_FB``, ``FB_REDIRECT``, ``NO_BANK``
     -
   * - ``seq_evt_fb_entry``
     - ``FB_ENTRY``
     - ``FALLBACK``
   * - ``seq_evt_swap_refused``
     - ``SWAP_REFUSED``
     - ``SWAP_REFUSED``
   * - ``seq_evt_src_err``
     - ``SRC_ERR``
     - ``SRC_ERR``
   * - ``spad_evt_load_done``, ``spad_evt_load_err``, ``spad_evt_load_refused``, ``spad_evt_cap_written``,
       ``spad_evt_cap_drop``, ``spad_evt_cap_err``
     - ``LOAD_DONE``, ``LOAD_ERR``, ``LOAD_REFUSED``, ``CAP_WRITTEN``, ``CAP_DROP``, ``CAP_ERR``
     -
   * - ``spad_irq_load_done``, ``spad_irq_load_err``, ``spad_irq_load_refused``, ``spad_irq_cap_drop``,
       ``spad_irq_cap_err``, ``spad_irq_src_done``
     -
     - ``LOAD_DONE``, ``LOAD_ERR``, ``LOAD_REFUSED``, ``CAP_DROP``, ``CAP_ERR``, ``SRC_DONE``
   * - ``spad_irq_src_err``
     -
     - ``SRC_ERR``
   * - ``dmap_evt_erased``, ``dmap_evt_frames``
     - ``ERASED_SYM``, ``FRAME_OUT``
     -

Ports
-----

Widths use the word counts of the unit includes, raised to one where a unit has none (shown as ``N``).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset
   * - ``s_axil_*``
     -
     -
     - AXI4-Lite subordinate as in the interface specification, ``awprot`` and ``arprot`` ignored
   * - ``irq``
     - out
     - 1
     - Level interrupt
   * - ``reg_<u>_cfg`` for ``fe``, ``dec``, ``mf``, ``str``, ``fsc``, ``seq``, ``spad``
     - out
     - 32 x ``CFG_WORDS``
     - Active configuration
   * - ``reg_dmap_cfg_p0``, ``reg_dmap_cfg_p1``
     - out
     - 32 x ``PKD_DMAP_CFG_WORDS``
     - The two frame-level pages
   * - ``reg_frame_page``
     - out
     - 1
     - Page that new frames take
   * - ``reg_<u>_ctl`` for every unit
     - out
     - 32 x ``N``
     - Last written control words
   * - ``reg_<u>_ctl_wr`` for every unit
     - out
     - ``N``
     - One-clock strobe per control word, high with the new value
   * - ``<u>_stat`` for every unit
     - in
     - 32 x ``N``
     - Status words, sampled two clocks after a read issues
   * - ``reg_cmt_front``, ``reg_cmt_frame``, ``reg_cmt_seq``
     - out
     - 1
     - High in the first clock in which the new active copy is seen
   * - ``mf_blk``, ``fsc_frame_safe``, ``seq_idle``
     - in
     - 1
     - Safe points of the FRONT, FRAME and SEQ groups. ``seq_idle`` is also ``SEQ_IDLE`` in ``STATUS``.
   * - ``fsc_frame_start``, ``fsc_frame_page``
     - in
     - 1, 1
     - A frame started and the page its descriptor holds
   * - ``dmap_frame_done``, ``dmap_frame_page``
     - in
     - 1, 1
     - A frame's last LLR left and the page it used
   * - ``fe_evt_*``, ``str_evt_*``, ``fsc_evt_*``, ``spad_evt_*``, ``dmap_evt_*``, ``seq_evt_fb_window``,
       ``seq_evt_overflow``, ``seq_evt_src_err``
     - in
     - 3 each
     - Event counts per clock of the routing table, ``fsc_evt_frame_drop`` 0 or 1
   * - ``seq_evt_fb_entry``, ``seq_evt_mixed_fb``, ``seq_evt_fb_redirect``, ``seq_evt_no_bank``,
       ``seq_evt_swap_refused``, ``seq_evt_frame_drop``, ``spad_irq_*``
     - in
     - 1 each
     - One-clock events of the routing table
   * - ``fe_input_idle``
     - in
     - 1
     - Input-idle level, counted and raised at each rise
   * - ``str_lock``, ``fsc_lock``
     - in
     - 1
     - Timing and frame lock levels, ``str_lock`` also raised at each fall
   * - ``spad_bank_valid``, ``spad_load_busy``
     - in
     - 2, 1
     - Bank valid bits and loader busy

Verification
------------

The bound checker ``pkd_regs_chk`` asserts that responses hold until taken, that the response slots bound
the issued transfers, that ``irq`` is the registered OR of the enabled status bits, that a commit applies
only while held and its pulse follows one clock later, that shadows of a held group and active copies outside
a commit never change, that frame counts per page never wrap and a FRAME commit never overwrites a page
with frames in flight, that counters only grow, stick at full scale and fall only when cleared, that the
frame unit reports at most one frame drop per clock, and that no response FIFO overflows.

The checker also asserts that a read issued with no read response outstanding is answered exactly four
clocks later, so every test that binds it checks the read latency against write traffic.
``regs_latency`` measures the read latency from ``arvalid`` to ``rvalid`` of every block kind, at reset
release, beside back-to-back writes to the same block and address, across two shadow writes and their
commit, and with responses held back, and compares every response clock with the issue rule of the
interface specification.

The smoke test ``regs_smoke`` runs in both builds under ``make test``. It reads the identity words, reset
values and masks, writes with partial and empty strobes, reads undefined words and unmapped blocks, checks
the control strobe timing, a same-clock read and write, twelve back-to-back writes and reads at one per
clock, the counter clear in a counting clock, refused FRONT, FRAME and SEQ commits with their codes and the
interrupt, a FRONT commit at ``mf_blk`` with a refused shadow write while pending, a SEQ commit while idle
and two FRAME commits across both pages with ``BUSY`` and its interrupt. It then requests FRAME and SEQ
commits whose new frame length and step each fit the other group's active value but not each other, in one
write and with the FRAME commit pending, and expects both refusals. A last phase sends 200 writes with random gaps
and skew between address and data under random ``bready``, then 200 reads under random ``rready``, and
compares every read with a model of the shadow words. The full register tests and the
AXI4-Lite protocol checker are written separately from the interface specification.

The register benches drive the unit event ports through one source vector
(``dv/tb/common/pkd_regs_src.svh``), whose routing functions follow the counter and interrupt tables of the
interface specification, and ``regs_basic`` and ``regs_commit`` take their expected counts and status bits
from the same routing in the register model. ``regs_saturate`` builds the block with 10-bit counters,
drives every event port at random, at rates from one event every other clock to as many as the port can
report (seven, or one for a one-bit port and for ``fsc_evt_frame_drop``, and random levels of
``fe_input_idle``), until every counter has passed its top, and compares every counter with a saturating
model after reset, at partial counts, at the top, under further events and reads, after writes without
strobes, after a clear with one byte strobe and after clears that meet events. ``regs_irq_clear`` raises
every interrupt status bit from its source, checks the ``irq`` edges, clears the bit with a write of 1
while a neighbour bit is kept, and issues the clear from before to after a new event of the source,
expecting the bit to stay set when the event comes two clocks or more after the clear issues. Every bit
meets a clear issued one and two clocks before its event. A one-clock low of ``str_lock`` raises
``TIMING_LOST``, and the sweeps of ``OVERFLOW`` and ``SRC_ERR`` take each of their ports in turn.
``CMT_ERR`` comes from a refused FRONT commit and ``BUSY_CLEAR`` from a FRAME commit that one frame of the
page it would overwrite holds busy until the frame finishes. These two events have no port, so the bench
reads them inside the block to time its clears.
