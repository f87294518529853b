Design review
=============

The architecture was reviewed against the requirements before any design work. Each finding below was
worked as a concrete case through the plan, and the plan was fixed as stated. The last column names the
test or run that covers the finding. Where that test does not exist yet, the column says so, and the
finding is also in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-0
     - A 4-path 256-point transform with 128 new samples per block keeps up with only 2 samples per clock, so
       overlap-save cannot run at the large build's 4 samples per clock (nor a 1-path one at 1).
     - high
     - The filter has 2 x ``LANES`` paths, 8 and 2.
     - ``mf_stream`` (20 blocks at 4 and 1 samples per clock, no output gap) and ``top_rate`` (600 Mbaud large and 150 Mbaud small through the whole chain)
   * - DR-1
     - Layer 1 of a 16-window batch needs one sample from each of 16 windows per step. With four samples per
       word in four banks a row takes 4 clocks, layer 1 takes 192 cycles and the large build falls to about
       320 Mbaud.
     - high
     - Tile reads of four steps through a double-buffered ``COLS`` x 4 tile. Lead and K1 are multiples of 4
       and the window step is even, and commit checks it.
     - ``seq_sched`` (224 cycles per two batches, layer 1 in K1 cycles) and ``regs_commit`` and ``regs_smoke`` (SEQ commit refused for a bad lead, K1 or step)
   * - DR-2
     - With a hysteresis count of one and input power at a range edge every batch is mixed and costs
       112 + 48 = 160 cycles per 16 windows (512 Mbaud large, 128 Mbaud small), so the window store overflows.
     - medium
     - A mixed batch issued while the window store is above a programmed fill mark runs on the fallback set
       alone and is counted.
     - ``seq_mixed`` (a mixed batch costs 112 + 48 cycles per batch, one bank stays at 224 per two), ``seq_fallback`` (fill mark at both ends, every split) and ``top_fallback`` (chatter at a range edge with counts of one at 600 and 150 Mbaud, no overflow, forced batches counted)
   * - DR-3
     - One decision-distance range for both banks keeps the fallback's worse output out of range, so the
       neural set is never restored after a short disturbance.
     - medium
     - Distances are tagged with their bank and compared against a per-bank range.
     - ``seq_fallback`` (distance metric with ``DIST_LAG``, entry and return against each bank's range) and ``top_fallback`` (distortion step out of the neural range and return)
   * - DR-4
     - The demapper's noise variance comes from neural-equalized pilots, so fallback windows get LLRs at least
       1.58 times over-confident and neural windows after return under-confident.
     - medium
     - One variance estimate per bank, updated by pilots of that bank, chosen by the symbol's bank tag.
     - ``dmap_model`` (per-bank estimates, seeds and selection by the bank tag) and ``top_fallback`` (LLRs of both banks' windows across real fallback transitions bit-exact to the model once each bank's estimate has closed a pilot block)
   * - DR-5
     - The mode is known only a few clocks after the last header symbol, so about four data symbols at
       600 Mbaud leave the frame unit with the previous frame's mode.
     - medium
     - A per-frame descriptor table written by the frame unit. Items carry the descriptor index and
       downstream units read it at their own frame start.
     - ``fsc_sync`` (QPSK and 32APSK mode changes between consecutive frames with header errors up to the majority limit, every locked data item reads the right mode, page and modulation through its descriptor)
   * - DR-6
     - A dropout that ends at symbol 16w leaves 8 tagged samples in window w's lead. All 16 outputs of
       window w depend on them but leave unflagged.
     - high
     - An equalizer output is erased when a tagged input of its window lies within a programmed reach,
       by default the whole window.
     - ``seq_stream`` (reach scenario: every output whose window touched a tagged input within the reach is erased)
   * - DR-7
     - Windows share samples, so dropping window w on overflow leaves windows w-1 and w+1 with missing or
       stale samples, either a hang or up to 32 wrong unflagged symbols.
     - high
     - Drop at segment granularity with segment valid bits, turn any window touching an invalid segment into
       placeholders, and admit a window only with its whole span reserved.
     - ``seq_stream`` (overflow scenario: a 2,600 to 3,600-clock output stall, order, count and flags kept)
   * - DR-8
     - A load waits until no job uses the bank, but windows keep being assigned to it during a fade, so the
       load never starts.
     - high
     - Stop assigning the bank from the request on, bound the wait, and refuse a load of the current primary
       bank.
     - ``spad_load`` (a load requested while the engine reads the bank waits and starts one clock after the bank is free, and a load of the primary bank is refused), ``make formal-seq_load`` (full proof that no window is assigned to the bank after the request and that the bank is free once each batch slot has closed four batches, computed as the wait bound W of the interface specification, 1,038 clocks with the reference network, and asserted in engine steps by ``a_load_wait`` and in clocks by ``a_load_wait_clocks`` in every simulation), ``seq_banks`` (waits of 92 and 401 clocks after a stall) and ``make formal-seq_fb`` (the bank choice never picks a bank under load)
   * - DR-9
     - A commit of new ring radii and mode table at a modulation change reaches the demapper while earlier
       frames are still upstream, so they are demapped with the new radii and no flag.
     - medium
     - Two pages of frame-level settings selected through the frame descriptor, and the commit is busy until
       the old page drains.
     - ``dmap_model`` (a page rewritten while old-page frames are in flight, old frames bit-exact), ``regs_basic`` (FRAME commit busy until the old page drains) and ``top_capture_page`` (two commits of new mode table, rings, labels and LLR scale at the top level under backpressure, every frame bit-exact on its own page)
   * - DR-10
     - A PE is about 1,000 cells, so even the small array is over 100,000 cells, 3 to 4 times the layout
       limit, and ``LANES`` was the only size parameter.
     - high
     - Separate ``ROWS`` and ``COLS`` parameters and one reduced-size layout configuration. Units are checked
       against 40,000 cells.
     - ``make pnr-mxe_4x2`` lays out the engine at 4 x 2 (24,374 cells, every slack met at both corners, no DRC). ``make synth`` gives 48,096 cells at 8 x 2 and 343,579 for the small build's full 32 x 4 array, and most other units are still over 40,000 cells, so the finding is not yet closed (see the README).
   * - DR-11
     - 10% backpressure in runs of 1,000 clocks overflows the store, and the plan budgeted only the average
       rate.
     - medium
     - The specification states the tolerated ``tready``-low run (512 clocks at 600 Mbaud), the window store
       holds about 4,096 T/2 samples, and the FEC model uses runs up to that length.
     - ``top_rate`` (600 Mbaud 32APSK large over 40,000 symbols, ``tready`` low on 10% of clocks in runs of up to 512 clocks, no overflow). The small build's tolerated run is not specified, see the README.
   * - DR-12
     - At 640 Mbaud the NCO is capped at one strobe per sample, so a fast symbol clock or loop jitter drops
       symbols.
     - low
     - The supported range is 10 to 600 Mbaud (150 small), and at exactly 2 samples per symbol every drop is a
       marked skip.
     - ``str_track`` (exactly 2 samples per symbol at +100 and +500 ppm with noise, every drop marked, no broken pair, items plus skips equal the symbols sent)

Second review
-------------

A second review worked further cases through the plan and the requirements. Every case below held for the
plan, and the design was changed as stated.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - SR-1
     - A lasting 20 dB rise of the input level below clipping makes every sample exceed the impulse limit
       of ten times the AGC estimate. The AGC holds on tagged samples, so the estimate never moves and the
       receiver stays blanked until software steps in.
     - high
     - When clip or impulse tagging lasts longer than ``4 * RELEARN`` samples (longer than the clipping
       bursts of the recovery target), the AGC estimate is updated from the unblanked input until tagging
       stops, counted in ``AGC_RELEARN``. The other loops stay held.
     - ``fe_agc_step`` (rise and fall of 20 dB, short bursts do not relearn) and ``top_agc_step`` (lock
       returns after a lasting step at the top rate)
   * - SR-2
     - With a 32-symbol unique word at 10 dB Es/N0 the lag-1 differential angle has about 0.016 rad per
       symbol rms error, while a loop updated once per 400-symbol pilot period resolves only 0.0079. Most
       acquisitions can settle a whole turn per pilot period away with every lock indicator good.
     - high
     - A fine frequency stage between the coarse estimate and tracking averages the unique-word-to-header
       angle and then the pilot-to-pilot angle over several frames before tracking starts.
     - ``fsc_fine`` (24 acquisitions and 4 relocks at 10 dB) and ``top_freq`` (8 acquisitions through the
       whole chain)
   * - SR-3
     - At 10 Mbaud window 0 can reach the demapper before the header is decided, so a change from QPSK to
       32APSK is demapped with the previous mode and no flag.
     - medium
     - Each descriptor has a pending bit from the frame start to the header decision, and the demapper reads
       the mode at the frame's first data or pilot symbol and waits while the entry is pending.
     - ``fsc_desc`` (a header decided 400 clocks late) and ``top_range`` (a QPSK to 32APSK change at
       10 Mbaud)
   * - SR-4
     - A 20,000-clock LLR stall at 600 Mbaud with 1,024-symbol frames wraps the 16-entry descriptor table
       twice, so stored frames are demapped with later frames' modes and no flag.
     - high
     - An entry is freed only when the demapper has sent its frame. A frame whose entry is still busy is
       dropped whole, marked on the item stream and discarded by the sequencer, and counted in
       ``FRAME_DROP``.
     - ``fsc_drop`` (two table wraps), ``fsc_seqdrop`` (the sequencer's discard), ``top_stall`` (a
       20,000-clock stall at 600 Mbaud) and ``fsc_untaken`` (frames the sequencer does not take free their
       entries)
   * - SR-5
     - A swap to a bank that is loading or invalid leaves windows with no usable bank, the model and the RTL
       can read the rule differently, and after reset the initial primary bank cannot be loaded.
     - medium
     - A swap to an invalid or loading bank is refused and counted in ``SWAP_REFUSED``. A load into the
       primary bank is allowed while that bank is invalid. Windows with no usable bank bypass the engine as
       erased placeholders, counted in ``NO_BANK``.
     - ``seq_banks``, ``seq_fallback`` (swaps, refused swaps, loads, no usable bank) and ``spad_load``
       (load of an invalid primary bank)

Third review
------------

The front-end loop hold (the frame unit's ``fsc_ref_hold`` output into the front end's DC and IQ loops) and
the timing loop's acquisition and tracking gains were reviewed from the specification alone. The cases
below were found. Those still open in part are also in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - TR-1
     - At rates that use decimation the matched filter takes its input at ``LANES / 2^S`` samples per clock
       and sends its output in bursts at ``LANES`` per clock, so the latency differs across a block by up to
       ``128 (2^S - 1) / LANES`` clocks. The lead rule uses the latency of a block's first sample, so at
       10 Mbaud in the large build the hold falls up to 15.5 symbols early against a guard of 9, and up to
       6 reference symbols at the end of each held range update the loops.
     - high
     - The hold is timed from the symbol stream. The front end counts its sample groups, decimation and
       timing recovery report the front-end sample at the centre of each symbol, and the frame unit decides
       per front-end group, 16 groups ahead, from the measured symbol rate. No lead or latency constant is
       left, so filter bursts, decimation and input pauses cannot shift the hold.
     - ``top_hold`` (both builds, ``DEC_STAGES`` 0 to 4, every held range covered, never early),
       ``fsc_hold``, ``fsc_hold_burst``
   * - TR-2
     - The half-frame limit on the hold counts steps of the led position, which stands still between output
       bursts at decimated rates. With pilot blocks of 8 every 8 symbols, no guard and 16-symbol bursts at
       10 Mbaud large, the front end can be held in about 15 of every 16 clocks.
     - high
     - The hold is limited to half of the clocks of the frame before, and starts from the second wrap in
       lock.
     - ``fsc_hold_burst`` case ``budget`` and ``fsc_hold``
   * - TR-3
     - A FRAME commit that changes the layout or the lead applies at a flywheel frame start, when the first
       ``REF_LEAD`` symbols of the new frame have already passed the front end under the old layout, and the
       pilot tracker steps from its old block start by the new period. A commit that lowers ``REF_LEAD``
       reads as a wrap and restarts the half-frame count.
     - medium
     - The specification states the hold across a FRAME commit: samples already in flight keep the old
       layout's decisions, each decision repeats the one before until a symbol of the new frame has passed
       the decision pipeline, and an active hold carries across the commit when its samples also lie in a
       range of the new layout. The lead no longer exists.
     - ``fsc_hold_burst`` case ``commit`` (a header range held in one run across a change of frame length
       and pilot spacing), unit level only
   * - TR-4
     - The tracking gains halve the proportional gain at the first lock decision, when the integrator holds
       only about a quarter of a clock offset. At roll-off 0.05 and 10 dB the hold range falls from 316 to
       158 ppm, so an offset above about 205 ppm is held in acquisition and can slide after lock.
     - medium
     - The supported range is stated, +-100 ppm at every roll-off and +-500 ppm from roll-off 0.2, at 10 dB
       and above. The kick is clamped to 1/32 strobe so that a noise peak cannot overrun the NCO, and
       ``ACQ_KI`` resets to +1 so that the integrator holds about half of the offset at lock.
     - ``str_lock_offset`` (both ends of the range, both builds)
   * - TR-5
     - A timing ``RESTART`` or loss of ``str_lock`` while frame sync stays locked lets the hold run for up to
       ``MISS_N`` frames on a flywheel that has moved by unmarked slips.
     - low
     - The hold is also gated by the registered ``str_lock``.
     - ``fsc_hold`` (300 clocks without timing lock in frame lock, nothing held there)
   * - TR-6
     - The lead table gave 150 for the small build at 80 Mbaud, where the rule gives 149.375.
     - low
     - The table gives 149, which the tests use.
     - ``top_corner`` (80 Mbaud small with the hold on)

Findings of the closure tests
-----------------------------

The top-level tests run from random initial state, the tests written from the interface specification alone
and the unit tests of the release blockers found the cases below. Those marked open are also in the
known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - CT-1
     - At 2.13 samples per symbol an insert, or a slow real slip, moves the strobes through the half-symbol
       point over many symbols, and symbols outside the ``SLIP_ERASE`` neighbourhood were decided wrong
       with no flag (12 and 13 on a 32APSK insert ramp).
     - high
     - While locked, every item of an NCO clock is erased when the timing monitor phase lies within
       ``ERASE_THR``/256 strobe of the half-symbol point (reset 48).
     - ``str_events`` (no unerased wrong decision within 64 items of a slip) and ``top_corner`` (8 skips and
       8 inserts at 2.13 samples per symbol through the whole chain)
   * - CT-2
     - When the ADC input stopped mid-frame, the open frame stayed open and held its page until ``RELOCK``,
       so the LLR stream stopped inside a frame.
     - high
     - Input-idle timeout ``IDLE_TIMEOUT`` (reset 1,024 clocks, armed by the first sample after reset): loss
       of lock, the open frame completed with erased slots, ``INPUT_IDLE`` counted with its interrupt. The
       timing lock detector keeps its averages over the stop, so relock takes 4 frames.
     - ``fe_idle``, ``fsc_idle``, ``seq_lock_idle`` and ``top_idle``
   * - CT-3
     - A carrier offset that steps at a frame start while frame lock holds gives a frame derotated at the old
       frequency, delivered unerased with about 0.45 BER, because the differential correlator does not see
       frequency.
     - high
     - Every unique word is tested: its two half-word sums must agree within 1/8 turn and the whole sum must
       reach 1/4 of its summed magnitudes. A frame that fails, or whose header is decided during the fine
       stage, has its data erased and keeps the previous mode.
     - ``fsc_freq_step`` and ``top_freq``
   * - CT-4
     - Status ``MODE`` before the first lock read a value left by simulator initial state, because the
       header vote used a reference that was never reset.
     - low
     - Every control register of the frame unit is reset, and no header is decided in the frame where the
       search acquires.
     - ``fsc_reset_state`` (three seeds from random initial state) and ``top_freq``
   * - CT-5
     - Under a lasting overrun at ``STEP`` 2, or an output stall longer than the record queue holds windows
       (about 8,700 clocks at the top rate with frames over 1,024 symbols in the large build, or over 256 in
       the small build), windows of dropped segments keep their records and engine batches, so the record
       queue overflows and symbols are lost.
     - high
     - Windows that touch a segment dropped on overflow are void: they run no job, take no bank and skip
       the distance wait. The record queues of the bank choice and the tag queue hold runs of equal records
       (``pkd_seq_rlq``). A frame is taken only when the record queues hold its budget of runs and is
       dropped whole otherwise (counted in ``FRAME_DROP``, reported untaken), windows fold into void runs
       while the queues are short, FRAME refusal code 8 bounds the pilot blocks per frame, and code 5
       bounds ``FRAME_LEN`` to 1,900 x ``STEP`` for the window numbering.
     - ``seq_step2``, ``top_step2``, ``seq_stall_long``, ``seq_dense``, ``seq_fold``, ``seq_rules``, with
       ``a_rec_fifo``, ``a_rlq_ovf``, ``a_rlq_take`` and ``a_room_fit`` on in every simulation;
       ``top_stall_long`` (a listed failure on its recovery time)
   * - CT-6
     - A frame whose first on-time item still waited for its midpoint when lock fell was not reported as
       untaken, so its descriptor entry and page were held until a later frame.
     - medium
     - The frame is reported as not taken four clocks after the fall of lock.
     - ``seq_lock_idle`` case ``untaken_lone``
   * - CT-7
     - In input capture the reader took three clocks per lost window, so at ``STEP`` 4 or below the lost
       counts grew through a lock episode and the record numbering and overwrite check went wrong after about
       32,768 windows.
     - medium
     - A lost window leaves as a void record in one clock, and the overwrite check accepts only a margin
       between 1 and the ring size.
     - ``seq_cap_wrap`` (9-bit window numbers, four wraps)
   * - CT-8
     - The sequencer's ``FILL`` read 32 after reset, counting the lead segments reserved before the
       episode's first segment.
     - low
     - ``FILL`` counts from the episode's first segment.
     - ``top_regs`` and ``top_user_regs`` (reset values)
   * - CT-9
     - A top-level checker armed its reset grace on the asynchronous fall of ``rst_n`` from a random count,
       so seeds 1 to 3 failed at the first clock edge. In an RTL simulation from random state the outputs
       can also be random until the first rising clock edge with ``rst_n`` low.
     - low
     - The checker counts reset clocks on the clock only. The reset section of the interface states that the
       outputs are inactive from the first rising edge after ``rst_n`` falls at the latest.
     - ``top_e2e_seeds`` (three further seeds in both builds) and ``top_regs``
   * - CT-10
     - The Gardner detector did not check that the two items before an on-time item are a midpoint and an
       on-time item, which happens after ``RESTART``.
     - low
     - The detector uses a symbol only after a midpoint that follows an on-time item.
     - ``str_gardner``
   * - CT-11
     - A sequencer restart while a captured input window was being read left its capture record open, so
       one sequence number was neither written nor counted as dropped.
     - medium
     - The window is finished as void, so it is dropped and counted in ``CAP_DROP``. The checker asserts
       that no captured window is left open.
     - ``spad_cap_input`` (large build), ``spad_cap_input_fast``
   * - CT-12
     - The scratchpad checker's ``read_valid`` property was checked while reset was held, because
       Verilator ignores ``disable iff`` on a property built with the property ``and``. It fired on random
       initial state before the first clock edge cleared the unit.
     - low
     - The property is one expression under ``disable iff``, the form of the formal harness.
     - ``top_e2e_seeds`` (seed 11)
   * - CT-13
     - At loss of lock the discard was applied symbol by symbol, so a window whose first symbol had already
       left for post-processing could leave partly erased.
     - medium
     - The discard is decided once per window at its first symbol, so a window that had started leaving
       keeps its computed symbols.
     - ``seq_mut_step2``
   * - CT-14
     - Padding segments dropped after an episode ended were counted in ``OVERFLOW_SEG``, so a relock
       under backpressure counted 5 to 11 overflow segments that held no symbol.
     - low
     - Padding segments are not counted.
     - ``top_freq`` (seed 13, small build)
   * - CT-15
     - The timing integrator clamped its increment before the sum, so with a shift below about 15 an
       update from one limit toward the other stopped near zero instead of at the far limit.
     - low
     - The integrator is clamped once, on the sum.
     - ``str_loop_sat``
   * - CT-16
     - A timing excursion or slip slower than the phase monitor's reference is neither marked nor erased,
       so wrong decisions leave unflagged (104 small and 27 large after a -500 to +500 ppm step on 32APSK
       at roll-off 0.35 and 30 dB, 2.13 samples per symbol).
     - high
     - Open. The monitor sees only the NCO, which moves the same way for a slow slip as for a drift that the
       loop follows, so a fix needs a detector that works from the signal. A study on the timing RTL with
       framed symbols (scripts not kept) found that the pilot blocks' phase error misses most such
       segments, because equal pilot symbols add up to a constant at any sampling phase. A least-squares
       fit of each pilot block and unique word at its place and one item either side would catch about
       81% (small) and 88% (large) of the bad segments with no added erasure in clean tracking. It is not
       built, and the rest needs a timing-error measure in the timing unit.
     - ``str_slow_slip`` (a listed failure)
   * - CT-17
     - With ``AGC_SHIFT`` + ``DEC_STAGES`` at 0 a full-scale input drove ``AGC_GAIN`` to 0, and the step,
       which is proportional to the gain, kept it there until ``AGC_LOAD`` or reset.
     - high
     - Every update leaves at least ``AGC_GAIN_MIN`` (``0x00040000``, a gain of 1/64), from which a low
       input steps the gain up at every reset ``AGC_SHIFT`` and ``DEC_STAGES``.
     - ``fe_loop_sat`` (phases ``lift``, ``burst0``, ``recover0``, ``recover7``), ``a_agc_min``
   * - CT-18
     - A phase step, cycle slip or frequency step between pilot blocks left its data wrong and unflagged
       until the next unique word, as did data of the first frame after a fine stage without its second
       step.
     - high
     - Every unique word and pilot block in lock is judged against ``SEG_THRESH``, and the data segments
       on both sides of a failed one are erased. The demapper holds data in a segment buffer behind the RAM
       wrapper until its segment is judged, so the hold never stalls the chain. The check is off past the
       buffer's pilot period (768 symbols small, 1,792 large) or below a ``PILOT_LEN`` of 2. Open for a
       frequency step of a whole turn per pilot period.
     - ``fsc_seg_check``, ``top_car_step``, ``fsc_seg_off``, ``top_freq``, ``top_rate``; ``fsc_seg_turn``
       (a listed failure)
   * - CT-19
     - A ``RESTART`` in frame lock let the old run end on an on-time item without its midpoint. The frame
       unit counted it as a position and the pairing stage dropped it, so every later frame came one
       symbol late with no erasure. The symbols of the new run before its loop pulled in also left
       unflagged while frame lock held.
     - high
     - The pairing stage forms an erased symbol from every on-time item, and frame sync leaves lock at
       every fall of ``str_lock``, with the lock flag cleared from the items of the clock of the fall.
     - ``seq_pair_orphan``, ``top_restart``, ``fsc_str_fall``, ``a_pair_every_on``, ``a_str_lock_kept``
   * - CT-20
     - A capture ring shorter than two records (``CAP_SIZE`` 64 at ``R`` 64, 192 at ``R`` 128) hung a
       memory-sourced run until reset, because a record that can never be placed was never dropped.
     - high
     - Such a ring takes no record. Every record offered to it is dropped and counted, in live capture
       and in memory-sourced runs.
     - ``spad_src`` (``ring_r``, ``ring_wrap``, ``read_err``), ``top_capture_ring``
   * - CT-21
     - After a capture write error in a memory-sourced run, the run ended while the rest of its last window
       was still in the output buffer, and those beats reached the LLR port with no frame start.
     - high
     - The run ends only once its last window has left the output buffer, on every path.
     - ``spad_src`` (``write_err``), ``top_capture_werr``, ``eq_run_end``
   * - CT-22
     - The frame in which lock is declared never reached the demapper, because its first item leaves the
       frame unit before lock is declared, so recovery after a dropout ending just before a frame took
       4.03 frame lengths.
     - high
     - That frame is taken tentatively from its start. The sequencer holds its windows until lock is
       declared and abandons the frame whole, with no LLR beat, when it is not.
     - ``fsc_seq_lock``, ``seq_lock_idle``, ``top_recovery_uw``, ``top_recovery``, ``top_idle``
   * - CT-23
     - When the pilot block that completes the fine stage was the last of a frame, its phase step waited
       over the next unique word, which re-anchored the phase with the same error, so the data of the
       next frame started rotated (133 of 388 32APSK symbols wrong and unerased in a lock frame).
     - high
     - After a stage that ended with its second step, the next unique word gives no loop update and is
       judged by the segment check only on presence and acceptance.
     - ``top_recovery``, ``fsc_seg_check``
   * - CT-24
     - Two bound checkers fired on legal behaviour: tile arming at ``K1`` 4 (two passes armed ahead of
       the first job), and a capture write burst whose data came before its address.
     - medium
     - The arming checker asserts the invariant that the tile fetch keeps (sequencer design, Tile reads).
       The burst checker pairs the two channels in order, whichever comes first.
     - ``top_capture_src_k1_4``, ``spad_cap_data_first``, ``top_capture_early``
   * - CT-25
     - ``SRC_START`` written as soon as ``IDLE`` reads 1 after a live episode while the LLR port is held
       back: ``seq_idle`` rose once the output buffer had been fetched, with the last live beats still in
       the output queue and the scratchpad's slice. The run took them for capture, the live frame lost its
       end, and the run ended before its own last windows had left.
     - high
     - ``seq_idle`` also waits for the output queue, the slice and a fetch in the clock before, so a
       window is in flight until its last beat has left for the demapper.
     - ``top_capture_after_live``
   * - CT-26
     - The top held logic between units (the ``FRAME_DROP`` sum, the interrupt joins and the edge
       flip-flops of ``TIMING_LOST`` and ``INPUT_IDLE``) that no synthesis or layout run timed, although
       the unit budgets split the whole period between driver and receiver.
     - medium
     - The logic is in the register block (``pkd_regs_evt``), and ``make elab`` fails when the top holds
       any cell but the unit instances and the reset synchronizer.
     - ``make elab``, ``regs_commit``, ``regs_irq_clear``, ``regs_saturate``
   * - CT-27
     - ``seq_idle`` rose in the clock of the clear after an abandoned tentative episode, two clocks before
       the third clock after the report that the sequencer section gives, so a SEQ commit or a
       memory-sourced start could apply during the clear.
     - medium
     - Idle also waits for the abort and for the clear that ends an episode or a run, but not for the
       settle clear of reset or a commit.
     - ``seq_tent_idle``, ``a_idle_kept``
   * - CT-28
     - When lock fell while a frame's first item waited for its midpoint, an inserted item at position 0
       that followed reported the frame as not taken a second time.
     - low
     - An inserted item is never a frame start, because a frame start lies below its flywheel step, and
       the reported mark holds the frame's first item until the next on-time item.
     - ``seq_lock_idle`` (scenario ``untaken_insert``), ``make formal`` (``seq_in``, ``seq_in4``)
   * - CT-29
     - At an ``IDLE_TIMEOUT`` of 1 to 4, frame lock fell on the clock count of the idle flag while the
       filter and timing recovery still held items of samples before the stop, so the frame open at the
       stop left erased from an earlier symbol than the flush rule gives.
     - medium
     - The filter passes the idle flag on only behind the output of the blocks completed before the stop,
       and timing recovery carries it beside its items to frame sync.
     - ``top_idle_flush_short``, ``mf_idle_flag``
   * - CT-30
     - A bank load during a run of networks with a one-output hidden layer outlasted the load-wait bound
       in clocks. The issue stage offered a hidden-reading job two clocks after its turn-around rule
       allows, and the bound assumed the engine steps every clock, which layers shorter than their
       turn-around do not give.
     - low
     - The issue stage offers the job at the clock of its rule, and the bound counts for each layer its
       steps and half the part of its turn-around that they do not cover (sequencer section, Banks).
     - ``top_load_wait_narrow``, ``seq_sched`` (scenario ``sched_narrow``), ``hidden_written``
   * - CT-31
     - After timing lock at a symbol-clock offset of about 420 ppm the loop's integrator still lacks part
       of the offset, and the timing error of 0.04 to 0.075 symbol that remains for about 7 frames is not
       flagged and decides 32APSK symbols wrong.
     - high
     - None yet. The lock rule or the loop gains must change.
     - ``top_restart_offset`` (a listed failure)
   * - CT-32
     - A false unique-word candidate on data after a dropout was confirmed against data a frame later,
       and the true unique word that passed meanwhile was not searched, so the first clean frame came
       4.006 to 4.009 frame lengths after the dropout.
     - high
     - The unit keeps searching while it confirms and holds up to four backup candidates, and a
       rejection takes the oldest as the acquisition. A candidate is rejected at its own pilot blocks
       when their differential products do not add coherently, so a false window close before the true
       word costs a frame only when it passes that test or the layout has too few pilot pairs (frame
       sync section, Frame lock and the first frame).
     - ``top_recovery_false_uw``, ``fsc_false_cand``, ``fsc_backup``
   * - CT-33
     - In the large build, the symbols tagged in the clock after an acquisition carried the new epoch with
       the old flywheel's positions, which cleared the check mark, so the next correlator result was taken
       as the confirm check and a true acquisition was given up 15 clocks after it was made.
     - high
     - The tagging stage loads the epoch in the same clock as the new flywheel position.
     - ``fsc_epoch_pos``, ``top_recovery_false_uw`` (cases ``early_*``), ``a_epoch_placed``
   * - CT-34
     - An item inserted by timing recovery after the last position of the unique word repeated that
       position and closed the word a second time with the inserted item alone. The second verdict closed
       the frame's segment entry with its bounds failed, so all 436 data symbols of the frame left erased.
       The header closed twice in the same way, and an insert after a pilot block was typed as data.
     - high
     - An inserted item keeps the position, type and descriptor of the item it repeats and is left out of
       every block sum, so it never opens or closes a block.
     - ``fsc_slip_block``, ``fsc_insert_last``, ``top_slip_block_end``
   * - CT-35
     - A skip of a frame's position 0 left no item at that position, and the sequencer found frame starts
       only there, so a lock frame with that skip was neither delivered nor reported as not taken, and the
       register block's count of frames on a page kept one too many, which would hold the next FRAME
       commit after a page change.
     - high
     - A frame starts at the on-time item whose position lies below its flywheel step.
     - ``seq_skip_start``, ``fsc_seq_lock`` (scenarios with slips at a frame start)
   * - CT-36
     - At a loss of lock the erased-header mark was cleared while items tagged in lock were still in the
       rotator and output delays, so up to 34 data items of a frame with an undecided header left in lock
       with no erasure and the previous frame's mode. A frame that started in the clock of the loss of
       lock kept its descriptor entry pending.
     - high
     - The mark is one bit per descriptor entry and clears behind the last item tagged in lock, and a
       frame started in the clock of the loss of lock is written as at a loss of lock.
     - ``fsc_erase_unlock``
   * - CT-37
     - In the large build at ``LOCK_SPAN`` 4 or less and about 2 on-time symbols per clock, the timing
       lock detector lost the swap of its averages whenever a span update landed in the swap clock or the
       two clocks before it.
     - medium
     - The swap applies before the update of the same clock, and the update's step is taken from the
       swapped averages.
     - ``str_lock_exact`` (cases ``late`` and ``short_span*``)
   * - CT-38
     - ``seq_idle`` falls two clocks after a lock episode starts, so the register block could apply a SEQ
       commit in the clock of the start or in one of the two after. The sequencer's clear at the end of
       the settling after the commit then reset the record-queue room and window state under the running
       episode, and the room checker failed in both builds.
     - high
     - Fixed. The commit removes the start permission in its own clock, and it abandons an episode started
       in the two clocks before as an undecided tentative episode is abandoned, so the frame is reported
       once as not taken and the settle clear finds nothing in flight. ``a_cmt_clear_quiet`` and
       ``a_cmt_abandon`` assert it.
     - ``seq_commit_race`` (commits in the clock of the start and the two after), ``seq_commit_start``
       (commits around the start that do not meet it)
   * - CT-39
     - With fewer than ``2^FINE_PILOT + 1`` complete pilot blocks a frame the fine stage paired only blocks
       of one frame and ended without its second step four frames after the first, so ``FINE`` was still
       set at the lock frame's header and that frame left wholly erased. After a 2,000-symbol dropout the
       first clean frame came 4.007 frame lengths after the first clean ADC sample with two blocks a frame
       and 6.01 to 7.01 with one, and at 10 dB the first-step error left the loop 0.1 to 0.5 turn per
       pilot period off.
     - high
     - The second step also pairs the unique word of its frame with the first complete block, with the
       phases that were applied at both centres, and completes at the frame's last complete block with the
       pairs it has.
     - ``top_recovery_pilots``, ``top_freq_pilots``, ``fsc_fine_few``, ``fsc_fine_skip``
   * - CT-40
     - A false candidate that gets no pilot verdict before its check is rejected a frame later, and when
       the true word's next frame starts fewer than about 27 clocks after that check, the word of that
       frame was derotated at the false candidate's frequency, so the fine stage had no first-step frame
       and the lock frame left wholly erased (first clean frame 4.007 to 4.009 frame lengths after the
       first clean ADC sample). One rotator cannot serve both candidates over that word.
     - high
     - ``pkd_fsc_shd`` measures the oldest backup's next unique word and header at the backup's own
       coarse frequency, and a switch to that backup takes its first fine step from that measurement.
     - ``top_recovery_late_backup``, ``top_recovery_late_backup_far``, ``top_recovery_late_backup_few``,
       ``top_freq_late_backup``, ``fsc_shadow``, ``fsc_late_switch``, ``fsc_fine_shd``
   * - CT-41
     - The block that completes the second step set the phase, and the step's frequency landed some 35
       clocks later, so the phase drifted by the first-step error until then. When that block was the last
       one before a unique word, that word left the loop alone, and at 10 dB the offset made the carrier
       check erase part of the lock frame in 9 of 36 acquisitions with one or two blocks a frame.
     - medium
     - The frequency lands with a phase step of the correction times the symbols from the block's centre,
       and the unique word after the stage updates the loop and sets its phase when it saw both steps.
     - ``fsc_fine_few``, ``fsc_fine_lock_one``, ``fsc_fine_shd``
   * - CT-42
     - A ``RELOCK`` written in the clock in which the unit judges the unique word of a frame in lock puts
       the unit in confirm on that word without the coarse load and the fine stage, so lock is declared on
       the previous lock's frequency, up to 1.8 turn per pilot period off, and in one case of the small
       build two frames leave unerased with more than half of their bits wrong.
     - high
     - None yet. Listed in the README as a data loss.
     - ``top_relock_word`` (known issue)
   * - CT-43
     - Without pilots the loop sees the carrier only at the unique word and keeps the first fine step's
       error, and the carrier check of the data segments is off, so at 10 dB the frames after a lock leave
       with 17 % to 20 % of their unerased bits wrong.
     - high
     - None yet. Listed in the README as a data loss.
     - ``top_freq_late_backup_p0`` (known issue)
   * - CT-44
     - With one complete pilot block a frame the unique-word pair resolves the first-step error only within
       half a turn over its lag, and about one acquisition in 180 at 10 dB settles a whole turn over that
       lag off. Its blocks then count as cycle slips, which leave the frequency alone, and every frame of
       that lock is erased until a ``RELOCK``.
     - medium
     - None yet. Listed in the README.
     - ``top_freq_pilots_one8b`` (known issue)
   * - CT-45
     - With one complete pilot block a frame the unique-word pair compared the pattern-weighted word sum,
       in which a leftover DC offset of the front end cancels, with a pilot block of +1 symbols, which
       takes it whole. At 10 Mbaud with 256-symbol frames and 35 dB the DC bias of about 0.04 rad over the
       180-symbol lag left the loop about 2.5 x 2^-16 turn per symbol off for some 8 frames, and two
       32APSK frames after the lock frame left with 5 and 15 wrong bits and no erasure.
     - high
     - The word end of the pair is the sum of the word's +1 symbols, whose angle a DC offset moves as it
       moves a pilot block's, so the bias cancels in the pair. Its noise is about twice that of the
       pattern-weighted sum.
     - ``top_range`` (case ``slow``), ``fsc_fine_lock_one_small`` (known issue)

Review of the tentative lock frame
----------------------------------

The tentative lock frame and the loss of lock at a fall of timing lock change the interface between the
frame unit and the sequencer, so they were reviewed in the same way, against the specification, the RTL
and the cases below. Cases that held include the hand-over at a hit, abandonment in its second clock, a
tentative frame given up at its word and followed by one that is kept, ``RELOCK`` in the clock of the
tentative start, the clear of every sequencer store after an abandonment, and memory-sourced runs, which
cannot start during a tentative episode.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - RV-1
     - When ``str_lock`` fell in a clock with items in frame lock, the items of that clock left with
       ``fsc_lock`` high, because the state changes one clock after they reach the tagging stage.
     - low
     - The lock and tentative flags of the tagging stage are gated with the registered timing lock.
     - ``fsc_str_fall``
   * - RV-2
     - When a FRAME commit lowers ``CONFIRM_N`` after a frame has started in confirm, lock is declared at
       that frame's unique word, but the frame is not tentative, so the next frame is the first delivered.
     - low
     - None. The frame sync section states the exception.
     - None (not tested, listed in the README)

Review of the backup measurement and the new fine steps
--------------------------------------------------------

The backup measurement, the unique-word pair of the second fine step and the landing step change the
carrier loop of the frame unit, so they were reviewed in the same way, against the requirements, the frame
sync interface and the frame unit's design, without the RTL. Figures that the review recomputed and found
to hold include the 27- and 21-clock distances of a late switch, the 16-symbol threshold of the
measurement, the pair lags of 332 and 232 symbols with their whole-turn rates, and the 10-bit bound of the
landing count.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - RB-1
     - An acquisition that the fine stage leaves a whole turn off (over the unique-word pair lag with one
       block a frame, about one in 180 at 10 dB, or a whole turn per pilot period with several, about 3 in
       1,000) is never corrected: the unique word after it counts as a cycle slip, which leaves the
       frequency alone, and lock holds. With one block a frame every frame is erased until a ``RELOCK``,
       and with several blocks the data between in-phase blocks turn unflagged.
     - high
     - None yet. Listed in the README.
     - ``top_freq_pilots_one8b`` and ``fsc_seg_turn`` (known issues)
   * - RB-2
     - When the pilot period is shorter than the loop's latency of about 24 clocks times the symbol rate
       (up to about 46 symbols at 2 symbols a clock, 10 to 12 at 0.5), several blocks are measured against
       the same prediction and each applies its correction, so a 0.3-turn phase step gives a limit cycle of
       slips, and at ``PILOT_LEN`` 2 and ``PILOT_SPACING`` 8 the reset ``CAR_KP`` of 0.375 is above the
       loop's stability limit. This was found with a model of the loop outside the repository.
     - high
     - None yet. Listed in the README.
     - None (not simulated)
   * - RB-3
     - With ``FINE_EN`` 0, the half-word pull-in takes the slope of the backup's next unique word after a
       late switch, which was derotated at the rejected candidate's frequency, and leaves the loop about
       0.01 turn per symbol off.
     - high
     - The unique-word sums carry a flag that only a coarse load clears, set when the whole word was
       derotated after the last load, and the pull-in needs it (``a_pull_in_after_load``).
     - ``fsc_late_switch_fll``
   * - RB-4
     - After a late switch the measurement's sums reach the CORDIC later than the main path's, so a layout
       whose last complete block ends less than about 46 symbols after the header loses the second step in
       that frame and the lock frame at ``CONFIRM_N`` 2 leaves erased.
     - medium
     - The frame sync interface lists the case among those that still cost a frame.
     - None (not tested)
   * - RB-5
     - Results of the measurement still in the CORDIC when a second answer was taken after a new coarse
       load could become the new acquisition's first step.
     - medium
     - The requests carry a count of coarse loads, and results of an older load are dropped
       (``a_shd_result_current``).
     - ``fsc_fine_shd`` (case ``ok1_reload``)
   * - RB-6
     - The outcome of a rejection that meets a ``RELOCK``, a layout commit, a fall of timing lock or the
       input-idle flag in one clock, and of a passed check with a failed pilot verdict, was not stated.
     - medium
     - No RTL change was needed. The frame sync interface states the priority.
     - None (not tested)
   * - RB-7
     - The header vote is taken against the unique-word sum, so the angle from the word to the signed
       header always lies within a quarter turn, and the first fine step resolves a frequency error only
       within about ``1/(4 L_h)`` turn per symbol, not the half-word range the interface gives. With
       ``FREQ_EN`` 0 and 0.015 turn per symbol the step comes out about 0.023 turn per symbol wrong.
     - medium
     - None yet. Listed in the README.
     - None (not tested)
   * - RB-8
     - A pilot rejection hands over late not only at the last block of a frame: with short pilot periods
       every block that ends within about 21 clocks of the backup's next frame does.
     - medium
     - None yet. Listed in the README.
     - None (not tested)
   * - RB-9
     - The answer contract of the measurement contradicted itself for a switch whose coarse load never
       came and for causes that come after the load.
     - low
     - The interface states the answer once per coarse load of a switch, in the clock after the later of
       the load and the cancelling event.
     - ``fsc_shadow``
   * - RB-10
     - A commit of ``FINE_EN``, ``FINE_UW`` or ``FINE_PILOT`` while the fine stage runs, and a fine step
       dropped by ``CAR_HOLD``, have no stated outcome.
     - low
     - None yet.
     - None (not tested)
   * - RB-11
     - Some latency figures differ by a clock between the interface and the design (the pilot verdict,
       the 14-clock rule of the fine stage) or are stated only as "about".
     - low
     - None yet.
     - None
   * - RB-12
     - The slip window of the measurement was wider in the design than in the interface.
     - low
     - The interface gives the design's window.
     - ``fsc_shadow``
   * - RB-13
     - The ``FREQ_EN`` commit window of the measurement differed between the interface and the design.
     - low
     - The interface gives the design's window, from arming to the load.
     - None (not tested)
