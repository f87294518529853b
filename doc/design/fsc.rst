Frame sync and carrier recovery
===============================

The frame sync unit takes the T/2 stream of the timing unit, finds the unique word, keeps a flywheel on
the frame, derotates every sample by the carrier phase and tags every item with its symbol type, frame
position and descriptor index. The stream passes through a fixed pipeline and is never stalled, so every
input item leaves the unit, in order, 19 clocks after it arrived.

.. code-block:: text

   str_t2 -> input reg -> tagging (flywheel, NCO) -> rotator per lane (11 clocks) -> tap -> delay (6) -> fsc_t2
                               |                                                    |
                               +-> correlator -> lock state                         +-> carrier loop, header vote, SNR
                                   (trees, test)     |                                        |
                                                     +----> descriptors <---------------------+

The unit is built from ``pkd_fsc`` (configuration, rotator side path, unit wiring), ``pkd_fsc_pos``
(input register, flywheel, tagging, NCO), ``pkd_fsc_ref`` (front-end loop hold), ``pkd_fsc_desc``
(descriptor table), ``pkd_fsc_corr`` (correlator history and sums), ``pkd_fsc_tree`` (pipelined adder
tree), ``pkd_fsc_det`` (peak test), ``pkd_fsc_pil`` (pilot test), ``pkd_fsc_sync`` (lock state), ``pkd_fsc_rot`` (rotator),
``pkd_fsc_vec`` (angle CORDIC), ``pkd_fsc_shd`` (backup measurement) with its rotator ``pkd_fsc_shd_rot``, ``pkd_fsc_car`` (carrier loop and
header vote), ``pkd_fsc_acc`` (block sums of the carrier loop), ``pkd_fsc_fine`` (fine frequency stage), ``pkd_fsc_snr`` (pilot power
estimates) and ``pkd_fsc_out`` (output delay). The fine frequency stage shares the reciprocal ``pkd_recip`` with the
demapper.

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
     - Clock and synchronized reset.
   * - ``str_t2_cnt``, ``_i``, ``_q``, ``_tag``, ``_mid``, ``_slip``
     - in
     - T/2 stream
     - Items of the timing unit.
   * - ``str_lock``
     - in
     - 1
     - Timing lock. A unique word starts a search candidate only while it is high.
   * - ``str_input_idle``
     - in
     - 1
     - The ADC input has stopped past ``IDLE_TIMEOUT``, passed on behind the items of the samples before
       the stop. Registered, then it forces search.
   * - ``fsc_t2_cnt``, ``_i``, ``_q``, ``_tag``, ``_mid``, ``_slip``
     - out
     - T/2 stream
     - The same items, derotated. Lanes at and above the count are zero.
   * - ``fsc_t2_type``, ``fsc_t2_pos``, ``fsc_t2_desc``
     - out
     - 2, 16, 4 per lane
     - Symbol type (``PKD_TYPE_*``), frame position and descriptor index of each item.
   * - ``fsc_lock``
     - out
     - 1
     - The items of this clock were tagged in lock.
   * - ``fsc_tentative``
     - out
     - 1
     - The items of this clock were tagged in a tentative frame before lock was declared in it. Never
       high together with ``fsc_lock``.
   * - ``fsc_desc_tab``
     - out
     - ``PKD_DESC_N`` x ``PKD_DESC_W``
     - Descriptor table, entry ``d`` at bits ``[PKD_DESC_W*d +: PKD_DESC_W]``.
   * - ``fsc_seg_tab``
     - out
     - ``PKD_DESC_N`` x ``PKD_SEG_W``
     - Segment check table, entry ``d`` at bits ``[PKD_SEG_W*d +: PKD_SEG_W]``, read by the demapper.
   * - ``reg_fsc_cfg``, ``reg_fsc_ctl``, ``reg_fsc_ctl_wr``, ``fsc_stat``
     - in, in, in, out
     - 352, 32, 1, 128
     - Register words, see the interface specification.
   * - ``reg_dmap_cfg_p0``, ``reg_dmap_cfg_p1``, ``reg_frame_page``
     - in
     - 480, 480, 1
     - Frame-level pages. Only word 0 (mode table) is read.
   * - ``reg_cmt_frame``
     - in
     - 1
     - FRAME commit pulse.
   * - ``fsc_frame_safe``
     - out
     - 1
     - High whenever the unit is not locked, and in the clock of a frame start in lock.
   * - ``str_t2_at``
     - in
     - 24
     - Filter output sample of the first on-time item of the clock, with 8 fraction bits.
   * - ``dec_map_from``, ``dec_map_base``, ``dec_map_stages``
     - in
     - 16, 16, 3
     - Decimation output sample from which the map applies, the front-end sample it is centred on,
       and the stage count.
   * - ``fe_ref_grp``
     - in
     - 16
     - Groups that have passed the front end's loop stage.
   * - ``fsc_ref_hold``, ``fsc_ref_grp``
     - out
     - 1, 8
     - Hold decision for the front-end group of that number, see below.
   * - ``fsc_frame_start``, ``fsc_frame_page``
     - out
     - 1, 1
     - Pulse and page of each descriptor written for a frame that started in lock or tentatively.
   * - ``dmap_frame_done``, ``dmap_frame_desc``
     - in
     - 1, 4
     - The demapper sent the last beat of the frame in this descriptor entry.
   * - ``fsc_nvar``, ``fsc_nvar_valid``
     - out
     - 16, 1
     - Pilot noise variance and its update pulse.
   * - ``fsc_evt_lock``, ``_unlock``, ``_cycle_slip``, ``_unconfirmed``, ``_frame_drop``, ``_seg_erase``
     - out
     - 3 each
     - Event increments for the statistics counters, 0 or 1 per clock.

Item tagging
------------

The tagging stage keeps the flywheel position ``P`` (the position the next normal on-time symbol will
take), the frame number and the bounds of the next pilot block. Each on-time item advances the flywheel by
a step of 1, or 2 when it carries a skip, or 0 when it carries an insert, so the position of an item with a
skip is one more than it would have been and an inserted symbol repeats the previous position. An
inserted item also keeps the type of the item it repeats, because the bounds of a pilot block move on to
the next block as soon as the flywheel has passed the block's end. A midpoint item takes the position,
type and descriptor of the on-time item before it, also across clocks. The position of on-time item
``j`` of a clock is ``P + c_j - 1`` modulo ``FRAME_LEN``, with ``c_j`` the sum of the steps up to and
including item ``j``. An insert at position 0 therefore belongs to the previous frame.

The type follows from the position: unique word below ``UW_LEN``, header below ``UW_LEN + 4*HDR_REP``,
pilot inside a pilot block and data otherwise. The first pilot block starts ``PILOT_SPACING`` symbols
after the header, and each following one ``PILOT_SPACING`` symbols after the end of the previous one. The
last block of a frame is cut at the frame end. The descriptor index of an item is its frame number modulo
16.

While the unit is searching, positions and types are still present but mean nothing, and ``fsc_lock`` is
low.

The lock state takes an acquisition one clock before the tagging stage places the flywheel for it, so the
items tagged in that clock keep the state and the acquisition count (epoch) of the clock before. Every
item's state, epoch and position therefore belong to one flywheel. The correlator tags carry the epoch,
and the lock state judges tags of its current epoch only.

Unique-word correlator
----------------------

The correlator takes the on-time symbols, up to two per clock in the large build. Each symbol is reduced
to 8 bits, ``s = sat127((x + 2^(CORR_SHIFT-1)) >> CORR_SHIFT)``, and an erased symbol is zero. The
differential product ``d_n = s_n conj(s_(n-1))`` is kept as ``floor(d/16)``, 12 bits per part, and the
energy ``e_n = floor(|s_n|^2 / 16)``. Both go into histories of 128 entries.

For every symbol ``n`` the unit forms, with ``L = UW_LEN`` and ``u_k`` the pattern symbol (+1 or -1),

``C_n = sum over k = 1..L-1 of u_k u_(k-1) d_(n-L+1+k)``, ``E_n = sum over k = 0..L-1 of e_(n-L+1+k)``

through two pipelined 128-input adder trees per symbol position (real and imaginary), so every
position is tested. Each level of a tree is one bit wider than the level below it, which keeps every
partial sum exact with the least adder width. ``E_n`` is a running sum kept beside the history: each new
symbol adds its energy and subtracts the energy of the symbol that leaves the window, read from the
history at index ``L - 1``. ``E_n`` is normalized by a shift ``m`` that places it in ``[2^14, 2^15)``, and the same
shift is applied to ``C_n`` with saturation to 16 bits. With ``P = Cr^2 + Ci^2`` and
``Qh = floor(En^2 / 2^14)`` the peak is accepted when ``4 P > ACCEPT_FRAC * Qh`` and ``E_n`` is not zero.
This is ``|C|^2 > ACCEPT_FRAC / 2^16 * E^2`` to within the truncation of ``Qh``. A window is counted only
when none of its ``L`` symbols was erased since reset, so neither a dropout nor the empty history after
reset can pass the test.

A change of ``UW_LEN`` restarts the running sums with the symbols of the clock in which the new length
reaches the correlator, because the sum held so far belongs to the old length. A window whose ``L``
symbols did not all enter after the restart reads ``E_n = 0`` and is not accepted. Such a change is a
FRAME commit that changes the layout, which sends a searching unit back to search in any case.

The angle of the first accepted window of a clock is taken by a 16-iteration vectoring CORDIC, which
the correlator shares with the carrier loop, on 27 bits. The angle of a window becomes the coarse
frequency when the window is acquired, so the correlator sends its windows only while the unit searches.
Each result also carries the normalized sums of its window, and the lock state sends those of a backup
candidate once when it becomes the oldest backup and once when it replaces a rejected candidate (Backup
candidates, below). The 16-bit normalized sum sign-extended to the CORDIC width gives exactly the angle
of a 19-bit CORDIC, because neither can overflow. A request takes the CORDIC ahead of the carrier
blocks, which then wait one clock. This happens in the few clocks after the unit returns to search, at
each switch to a backup and once for each new oldest backup. A switch and its new oldest backup ask in
two consecutive clocks. The angle, in ``2^-16`` turn per symbol, is the coarse frequency, because the differential product removes
the modulation and leaves ``exp(j 2 pi f)``.

Every register of the unit that holds control state has an asynchronous reset, including the registered
configuration fields and the layout bounds derived from them, which reset to the values of the reset
configuration. Only datapath registers whose contents are qualified by a reset valid bit go without reset.

Lock rules
----------

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Result
   * - search
     - a window is accepted while ``str_lock`` is high
     - The flywheel is placed so that the window's last symbol has position ``UW_LEN - 1``, the frame
       number advances, and the state becomes confirm (lock when ``CONFIRM_N`` is 0).
   * - confirm
     - the window ending at position ``UW_LEN - 1`` is accepted
     - After ``CONFIRM_N`` such frames the state becomes lock and ``fsc_evt_lock`` pulses.
   * - confirm
     - that window is not accepted, or the pilot test of the candidate fails (Pilot test, below)
     - ``fsc_evt_unconfirmed`` pulses. The oldest backup candidate becomes the acquisition when one is
       held, and the state stays confirm. Otherwise back to search.
   * - lock
     - that window is not accepted
     - The miss count rises, and at ``MISS_N`` the state becomes search and ``fsc_evt_unlock`` pulses.
       An accepted window clears the count.
   * - any
     - ``RELOCK`` written
     - Search, with ``fsc_evt_unlock`` when the unit was locked.
   * - any
     - a fall of the registered ``str_lock``
     - Search, with ``fsc_evt_unlock`` when the unit was locked.
   * - any
     - registered ``str_input_idle`` high
     - Search in the next clock, with ``fsc_evt_unlock`` when the unit was locked, and no acquisition while
       it stays high.
   * - search or confirm
     - FRAME commit that changes the frame layout (compared with the registered fields)
     - Search.

The expected window is the first one in the frame at or past position ``UW_LEN - 1``, so a skip over that
position still gives one check per frame. The first check after an acquisition into confirm is found by
symbol number: it is the first window that ends ``FRAME_LEN`` or ``FRAME_LEN + 1`` symbols after the
acquired one, whatever its tag. That is the same window, because the flywheel counts the same steps and
``FRAME_LEN`` cannot change in confirm, and it is also found when the flywheel was placed after it was
tagged. A unique word found in noise is therefore never enough: lock needs it again at the same place in
``CONFIRM_N`` more frames, and lock is declared in the ``CONFIRM_N + 1``-th frame, about 16 clocks after
its unique word ends.

That frame started before lock was declared, so ``pkd_fsc_sync`` takes it as a tentative frame. In
confirm, when the confirmations so far plus one reach ``CONFIRM_N``, a flywheel frame start whose new
entry is free opens the tentative frame: ``fsc_try_start`` allocates the descriptor and segment entries as
a frame start in lock does, and the ``fsc_try`` register holds the frame open. The tentative flag is
registered beside ``fsc_lock_s1`` from the same state, so it travels with the items through the rotator
delay and the output delay and leaves as ``fsc_tentative``. The register clears at the frame's unique-word
check and whenever the state leaves confirm. A check that declares lock hands the frame over to the lock
state without a break in the flags. Any other end raises ``fsc_try_fail``, which closes every waiting
segment entry as a loss of lock does, the erased marks end with the tentative flag at the output (Header
vote, below), and the sequencer's report of the given-up frame frees its descriptor entry or cancels its
pulse. The frame's unique-word verdict reaches the segment table only after the check, so a given-up
frame never opens its segment entry or counts a failed bound.

Backup candidates
-----------------

While the unit confirms a candidate, the correlator keeps testing every window. An accepted window with
no erased symbol that is not the candidate's check is a backup when its last symbol lies at least 4
symbols past the last accepted window, so that the neighbours of one peak take one entry. ``pkd_fsc_sync``
holds up to ``PKD_FSC_BACKUP_N`` (4) backups, oldest first, each as the symbol number of its last symbol and
the two normalized 16-bit sums of its window. A backup found while the queue is full is dropped. A passed
check empties the queue, and so do lock and every return to search.

When the candidate is rejected, at its check or by the pilot test, and a backup is held, the oldest one
becomes the acquisition instead of a return to search. A window accepted in the same clock as the
rejection counts as held.

* ``fsc_evt_unconfirmed`` pulses for the rejected candidate, a tentative frame open for it is given up by
  ``fsc_try_fail``, and the confirmations restart from 0.
* The epoch advances and the flywheel is placed so that the backup's window ends at position
  ``UW_LEN - 1``. Up to a frame has passed since that window, so the position is reduced once modulo
  ``FRAME_LEN``, and the frame number advances by 1, or by 2 when the backup's next frame has already
  begun.
* The backup's sums go to the CORDIC in the next clock, and their angle is loaded as the coarse frequency
  when it returns, about 10 clocks after the switch. That restarts the fine frequency stage, as any
  acquisition does.
* ``fsc_uw_good`` takes the failed verdict, so the rejected word's measurement, which leaves the CORDIC
  after the switch, moves neither the loop nor a segment entry.
* The other backups stay queued as backups of the new candidate, and windows found after the switch join
  them.

A backup lies after the candidate, so its own check comes after the candidate's, and the backups are
taken in the order of their checks. The failed check reaches the lock state 14 clocks after its last
symbol was tagged, a failed pilot verdict 8 clocks after the last symbol of its block, and the placed
flywheel applies from the 16th clock after that one. When the backup's next frame has begun by then, the
frame number takes the second step and that frame is not seen to start, so it is not tentative. Its
check is still judged, because the first check after an acquisition is found by symbol number. The fine
stage takes no unique word whose first item reaches the tap (12 clocks after tagging) less than 14 clocks
after a change of ``w``. When the backup's next frame starts less than about 27 clocks after the last
symbol of the rejected check window, or 21 clocks after that of a failed pilot block, the main path
therefore measures no unique word of that frame at the loaded frequency, and the fine stage takes that
frame from the backup measurement (below). A pilot rejection
comes in the candidate's own frame, before the frame ends, so it leaves the backup a whole frame ahead of
its next frame, except when the failing block is the last one of that frame. The frame sync interface
section (Frame lock and the first frame) gives these distances in symbols.

Backup measurement
~~~~~~~~~~~~~~~~~~

``pkd_fsc_shd`` measures the next unique word and header of the oldest backup at that backup's own
coarse frequency, beside the carrier loop, so that a switch that comes too late for the loop to derotate
that word at the new frequency still gives the fine frequency stage a first-step frame. It takes the raw
on-time symbols that the tagging stage sends to the correlator, with their symbol numbers and erasure
tags, and it needs no other item of the stream.

When a backup becomes the oldest, ``pkd_fsc_sync`` sends its two sums to the angle CORDIC once
(``fsc_head_req``). The request goes in the clock after the change, or one clock later when a switch
sends the taken backup's sums in that clock, so the lock state never makes two requests in one clock and
the correlator makes none outside search. The request sets the top bit of the CORDIC tag, so its result
loads nothing, and ``pkd_fsc_shd`` keeps the newest such result with its symbol number. A switch sends
the same sums again, and the CORDIC gives the same angle, so the frequency of the measurement, the angle
when ``FREQ_EN`` is 1 and zero otherwise, is exactly what the switch loads into the loop. The path still
compares the two at the load, and a FRAME commit of ``FREQ_EN`` between them makes the measurement not
usable.

For a backup whose window ends at symbol number ``n``, the path measures the symbols numbered
``n + FRAME_LEN - UW_LEN + 1`` to ``n + FRAME_LEN + 4*HDR_REP``, the unique word and header of the frame
that the backup predicts, as positions 0 to ``UW_LEN + 4*HDR_REP - 1``. Symbol numbers step by two over a
skip and stand still at an insert, as the flywheel counts, so a slip between the backup and this span
leaves the positions right. A slip seen as a symbol number that does not follow the one before by exactly
one, at any symbol from the word's first symbol (position 0, so a skip over position ``FRAME_LEN - 1``
carried by it counts) to the first symbol after the header (a skip over the first data symbol counts),
makes the measurement not usable. The path arms for the oldest backup once its angle is known, and only while no
symbol of the span has reached it, so a backup whose angle comes too late is not measured.

The phase of position ``p`` is ``p`` times the coarse angle, in 2^-16 turn. That is exactly the top half
of the loop phase after a coarse load, because the loaded frequency has a zero low half. The symbols pass
one ``pkd_fsc_shd_rot`` per correlator symbol lane (two in the large build, one in the small) with their
position, sign and class beside them. That rotator is a narrower CORDIC than the loop's ``pkd_fsc_rot``:
the input is rounded to 12 bits, the datapath has 3 guard bits and 17 bits in all, 12 iterations take
the arctangents in 2^-18 turn, and the gain is removed by shifts and adds (9949 / 2^14, within 2e-5 of
the inverse gain) before the result is rounded back to the 16-bit scale of the input, 10 clocks after
it. The sums are those of ``pkd_fsc_acc``, 24 bits each with erased symbols left out: the unique-word sum
with the pattern signs, the half-word sums ``A1`` and ``A2``, the sum ``Y_+`` of the word's +1 symbols and
the four header-bit sums. The sums are
therefore not bit-exact with the loop's, only as accurate in effect. Against an exact derotation the
rotator's phase error is about 5.9e-4 rad rms per symbol, against 8e-5 for ``pkd_fsc_rot``, mostly from
the 12-bit rounding. That is about 20 dB below the thermal phase noise of a symbol at 40 dB Es/N0, and
about 1 LSB of the word sum's angle in 2^-16 turn. These are estimates from a NumPy model of both
rotators over random symbols of amplitude 6,000 to 16,000, outside ``make test``.

After the header the bits are voted with one 16-bit multiplier, which forms the I product of a bit in
one clock and its Q product in the next, bits 19 to 4 of each bit sum against bits 23 to 8 of the
unique-word sum as the header vote does, and the header sum with the decided signs is formed. The phase
reported for the word's centre is that of the middle symbol, position ``(UW_LEN - 1)/2`` rounded down,
plus half the angle for an even length.

Every coarse load of a switch (``fsc_car_coarse_switch`` set) gets one answer, a pulse of
``fsc_shd_valid`` with ``fsc_shd_ok``, the four sums and the centre phase, in a later clock and before
the next coarse load. A switch that is followed by another acquisition or switch before its load comes
gets no load and no answer, because the new acquisition takes the coarse load.

.. list-table::
   :header-rows: 1

   * - Switch
     - Answer
   * - To the measured backup, whose word starts more than 16 symbols after the newest symbol seen at the
       coarse load
     - ``fsc_shd_ok`` 0 in the clock after the load. The fine stage takes a main-path word whose first
       symbol is tagged 3 clocks or more after the load, 6 symbols at 2 symbols a clock, so it measures
       this one itself, with a margin of about 10 symbols in the large build and more in the small.
   * - To the measured backup, whose word has begun or starts within 16 symbols of the load
     - In the clock after the load or 6 clocks after the header's last symbol leaves the unit,
       whichever is later. ``fsc_shd_ok`` is 1 when both half words and the header hold a symbol that
       was not erased and the span holds no slip.
   * - To another backup: one that was not the oldest when it could be armed, or the window accepted in
       the clock of the rejection
     - ``fsc_shd_ok`` 0 in the clock after the load.
   * - Followed, after its load, by another acquisition or switch before the answer
     - ``fsc_shd_ok`` 0 in the clock after the new acquisition.
   * - Followed by a return to search or a FRAME commit that changes the layout before the answer
     - ``fsc_shd_ok`` 0 in the clock after the later of the load and that event.

The path follows the oldest backup. It drops its measurement when the oldest changes without a switch to
it, at a new oldest after a switch, a passed check, lock, a return to search or a layout commit, except
while a switch to the measured backup waits for its answer. It measures one backup at a time, so a new
oldest whose word starts before that answer is not measured, and a switch to it is answered with
``fsc_shd_ok`` 0. When a late switch goes to a backup that is rejected late in turn, the next backup's
word has begun before that answer, and the next switch costs a frame when it is late too (Frame lock
and the first frame in the interface specification).

Synthesized alone, the path has 13,758 cells (1,269 flip-flops) in the small build and 21,289 cells (1,912
flip-flops) in the large build. One ``pkd_fsc_shd_rot`` synthesized alone has 6,678 cells, against 9,662
for ``pkd_fsc_rot``, so the rotators take about half of the path in the small build and 60% in the large
one. The path meets the clock at the slow corner with 1.25 ns of slack in both builds. These figures
come from ``make synth-fsc-small`` and ``make synth-fsc-large`` with ``PKD_TOP`` set to the module in the
environment and ``PKD_TOP_PARAMS`` set to ``SYM 1`` or ``SYM 2`` for ``pkd_fsc_shd``, timed with
``syn/timing.tcl`` against the unit SDC.

Pilot test
----------

A candidate found on data predicts pilot blocks that hold data, so the lock state also rejects a
candidate in confirm whose pilot pairs fail the pilot test of the frame sync interface section (Frame
lock and the first frame). The test is built on the correlator's differential products ``d_n`` and
energies ``e_n``, which carry no carrier phase, so it needs neither the coarse frequency nor the carrier
loop and is independent of ``FREQ_EN``, ``FINE_EN`` and ``CAR_HOLD``.

``pkd_fsc_pos`` marks each on-time symbol for the correlator with two bits: a pilot pair (the symbol and
the on-time symbol before it are pilots of the flywheel, not erased and without a slip, and the
flywheel was not placed between them) and the last position of a pilot block. ``pkd_fsc_corr`` carries
the marks beside ``d_n`` and ``e_n`` to its second stage, where ``pkd_fsc_pil`` takes them:

1. The sums ``D`` (two 20-bit parts) and ``E`` (20 bits) and a 9-bit pair count add the pairs of the
   clock. A symbol out of sync, or with another epoch than the sums, restarts them, so they belong to
   one flywheel. They stop at 256 pairs, which bounds their width.
2. At a block end with 12 pairs or more, the sums are registered with the epoch and the symbol number of
   the block's last symbol, and the leading one of ``E`` is found.
3. ``D`` and ``E`` are shifted right alike, so that ``E`` lies below ``2^15``. ``|D|`` is at most the
   geometric mean of the energies of the pairs' two symbols, so it stays below ``2^16``.
4. The squares of the two parts of ``D`` and of ``E``.
5. The sum ``Di^2 + Dq^2``.
6. ``5 (Di^2 + Dq^2) >= 2 E^2``, one add and one compare, registered as the verdict 8 clocks after the
   last symbol was tagged.

``pkd_fsc_sync`` takes a failed verdict only in confirm and when its epoch is the current one, so a
verdict still in the pipeline at a switch or an acquisition never judges the new candidate. It rejects
in the clock it arrives, by the same path as a failed check: ``fsc_evt_unconfirmed``, the switch to
the oldest backup, ``fsc_try_fail`` for an open tentative frame and ``fsc_uw_good`` low. The block's
symbol number serves as the reference of the new placement in place of the check's, because it lies
after every queued backup and a few clocks before the placement. A failed verdict in the same clock as
a passed check rejects.

Blocks cut at the frame end, pairs lost to erasures or slips and a flywheel placed inside a block only
lower the pair count, so the test keeps its meaning in every layout with ``PILOT_LEN`` of 2 or more. A
layout with ``PILOT_LEN`` of 0 or 1 has no pairs and no test. The test adds three multipliers of 17 and
15 bits and about 250 flip-flops to the correlator.

The queue absorbs the false candidates that come before the first clean unique word. Each one after the
first takes an entry, and the word one more, so up to four false candidates in a row cost no frame. A
fifth one fills the queue, the word is dropped and is found again a frame later. On random data with the
reset ``ACCEPT_FRAC`` a window of a 32-symbol word passes with a probability of about 2.4e-4, because
``|C|^2`` must exceed ``E^2 / 4`` with ``C`` a sum of 31 unit differential products. That is about 0.1
false candidates per 512-symbol frame and 0.45 per 2,048-symbol frame, so a fifth one before the word
comes about once in 10^7 recoveries with 512-symbol frames and once in 10^4 with 2,048-symbol frames. With
48 symbols a window passes with a probability of about 5e-6. These are estimates for random QPSK data at
high Es/N0, which no test of ``make test`` measures. Two entries would cover two false candidates in a
row. Four keep the fifth one rarer than one recovery in 10^4 at the reset ``FRAME_LEN`` with the shortest
word, at 48 flip-flops an entry.

Descriptors
-----------

Each frame gets a descriptor ``{pending, page, modulation, mode, frame number}`` in entry ``frame number
mod 16``, and a busy bit per entry records that a frame in flight holds it. In the clock in which the
flywheel passes the end of a frame in lock, the new frame's entry is tested. When it is free, the frame
takes it: the busy bit is set and the entry is written with the frame number and the pending bit. When it
is busy, the frame is dropped: the drop flag of the frame is set for its items, ``fsc_evt_frame_drop``
pulses, and no descriptor is written for it. The tagging stage keeps the drop flags of the current and
the previous frame, and of the next frame combinationally, so each item takes the flag of the frame its
position belongs to, as its descriptor index does. A dropped item leaves with slip code 3.

The header vote writes mode, modulation (from word 0 of the page ``reg_frame_page`` selects at that time)
and page, and clears the pending bit, in the entry of the frame that took it. ``fsc_frame_start`` pulses in
the clock in which that entry first shows. When lock is lost before the header of a frame that took an
entry has been decided, the descriptor is written at the loss of lock with the mode of the previous
header and its erased mark set, so every frame counted by ``fsc_frame_start`` has exactly one pulse. A
frame that takes its entry in the clock of the loss of lock is written in the next clock
(``fsc_unlock_late``), after the pending one. When the frame end falls inside the clock, its first items
are tagged in that clock, still with ``fsc_lock``, so the sequencer can take the frame and the demapper
needs its entry. A tentative frame takes its entry at its start in the same way, and the other frames of the confirm state write their entry at their
header decision only when it is not busy. No descriptor is written while the unit searches. The entry is in ``fsc_desc_tab`` at least one
clock before the frame's first data symbol leaves the unit at 600 Mbaud, which is why the output passes a
6-clock delay after the tap. At low rates the first window of a frame can reach the demapper before the
header, and the pending bit makes the demapper wait.

``dmap_frame_done`` and ``dmap_frame_desc`` are registered. In the next clock the unit reads the frame
number of the named entry and clears the busy bit of every entry whose frame number is the same or older
(the 16-bit difference is not negative). An entry is never freed and taken in one clock, because a taken
entry was free.

``seq_frame_untaken`` and ``seq_untaken_desc`` are registered in the same way. In the next clock the
named entry is freed when it is busy and the current frame number is less than 16 ahead of its frame
number. A frame dropped or started out of lock has the index of an older frame, which that test keeps.
When the entry is still pending and the frame's header vote is not in that clock, the pending descriptor
pulse is cancelled, and the later vote finds the entry free and writes it without a pulse. Otherwise the
pulse has gone out (or goes out in that clock), and ``fsc_frame_untaken`` pulses with the page of the
entry (or ``reg_frame_page`` for a pulse in that clock), so the register block lowers that page count.

A frame start in lock is the clock in which the flywheel passes the end of the frame, and
``fsc_frame_safe`` is high then. A FRAME commit that completes in that clock is seen by the unit from the
next clock. At most the new frame's first two symbols are tagged before that, and they are unique-word
symbols under any layout, so the new frame is tagged wholly with the new settings.

Front-end loop hold
-------------------

``pkd_fsc_ref`` decides the hold of each front-end group by the rule of the front-end loop hold in the
frame sync interface section. It works in front-end sample indices modulo 2^16.

The anchor is the first on-time item of a clock without a slip code. Its timing position ``str_t2_at``
is delayed two clocks to meet the item at the tagging stage's output, where its flywheel position is
known. The filter input sample of the symbol centre is the integer part less 64, the centre that the
filter coefficients are designed around. Decimation gives a map per stage count, so the front-end index
of the centre is ``dec_map_base + (n - dec_map_from) * 2^S`` with the fraction carried along. The unit
keeps the current and the previous map and uses the previous one for centres before the current map's
first sample, until a centre at or after it has been seen, because the index difference wraps after
2^15 samples.

The rate is measured without a divider. Each anchor also carries a 12-bit running symbol count, which
advances by the flywheel step of every on-time item (1, 2 for a skip, 0 for an insert), so it does not
depend on the frame length. When the front-end index of an anchor
passes a multiple of 4,096, the count at that multiple is the anchor's count less the anchor's distance
past it times the rate in force, and the difference of two such counts over 4,096 is the new rate,
in symbols per front-end sample with 20 fraction bits. The first counts are taken at rate 0 and are
rough, so the rate is used from the fifth crossing on, when each correction has shrunk by the ratio of
the anchor spacing to 4,096. The rate, the crossings and the anchor are cleared outside lock and at a
new map.

The decision pipeline takes the front-end group count, registered at the input because the front end
sits far away on the floorplan, and decides for the group 16 ahead of it:

1. The distance from the anchor's front-end index to the group's first sample, 15 integer and 4
   fraction bits.
2. The distance times the rate.
3. The anchor's flywheel position plus the product rounded to the nearest symbol.
4. The sum less 0, 1, 2 or 3 frame lengths, chosen by compares, so ``q`` lies in the frame. A sum of
   4 frame lengths or more holds nothing.
5. The range test, the pilot block tracker and the clock budget, registered into ``fsc_ref_hold`` with
   the low 8 bits of the group number in ``fsc_ref_grp``.

The group count reaches the front end again 8 clocks after it left, so 16 groups ahead leave at least 8
groups to spare and at most 16, which the front-end hold checker asserts. The pilot blocks are followed
by a tracker rather than found by a division of ``q``. It holds the start ``s`` of the next block and
``s + PILOT_LEN + REF_GUARD``. When ``q`` falls by more than half a frame (a wrap), when no decision is
valid, or while the registered layout and guard fields settle after a change, the tracker returns
to the first block after the header. A change of those fields starts a settling time, 2 clocks, then
up to the next anchor, then 6 clocks, during which each decision repeats the last, no wrap is taken
and the clock budget neither restarts nor ends, because anchors of the old frame reduced by a new frame
length would give wrong positions. A loss of lock ends the wait for the anchor. Otherwise, when ``q`` has reached the end of the held range of the
block, it steps by ``PILOT_SPACING + PILOT_LEN``, one block per clock and never beyond the frame. ``q``
moves by at most two symbols per clock and a pilot period is at least nine, so the tracker keeps up.

A 22-bit counter takes the clocks between wraps of ``q``, half of it is registered at each wrap as the
allowance of the next frame, and a 22-bit count of held decisions stops the hold at the allowance. 22
bits cover a frame of 65,535 symbols at 32 clocks per symbol (10 Mbaud). The allowance is used only from
the second wrap in lock on.

Carrier NCO and rotator
-----------------------

The NCO holds a 32-bit phase ``F`` (turns times ``2^32``) and the loop frequency ``w`` (turns per symbol
times ``2^32``). ``F`` is the phase of the last symbol tagged. The unit keeps the multiples
``M_h = h * (w >>> 1)`` for ``h = 0..9``, registered one clock after ``w``. On-time item ``j`` of a clock
takes phase ``F + M_(2 c_j)``, and a midpoint takes ``F + M_(2 c + 1)`` with ``c`` the sum of the steps up to
its on-time item (0 when that item was in an earlier clock). At the end of the clock
``F = F + M_(2 c_total)``. A phase step of the loop waits in a pending register and is added to ``F`` in
the next clock, which keeps the update to two adds. Steps that would be added while the flywheel is
between position ``FRAME_LEN - 4`` and the end of the header are held and added after it, so that the
unique word and the header see one phase.

The rotator derotates every item by its phase ``p``, the top 16 bits of the item phase. It is exact as
follows (``>>`` is an arithmetic shift):

1. ``a = (-p) mod 2^16``, ``q = (a[15:14] + a[13]) mod 4`` and ``r`` = ``a[13:0]`` read as a signed 14-bit
   number.
2. Rotate by ``q`` quarter turns: ``(x, y)`` = ``(i, q_in)``, ``(-q_in, i)``, ``(-i, -q_in)`` or
   ``(q_in, -i)`` for ``q`` = 0 to 3, then ``x = 4x``, ``y = 4y`` and ``z = 16 r``.
3. For ``k = 0..13``: when ``z >= 0``, ``x, y, z = x - (y >> k), y + (x >> k), z - A_k``, otherwise
   ``x, y, z = x + (y >> k), y - (x >> k), z + A_k``, all at once from the old values.
4. ``i_out = sat16((x * 19898 + 65536) >> 17)`` and likewise ``q_out`` from ``y``.

``A_k`` is ``round(2^20 atan(2^-k) / (2 pi))``: 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
652, 326, 163, 81, 41, 20. The words are 20 bits, so nothing overflows. The rotator takes 11 clocks and the
item tags travel beside it.

Carrier loop
------------

The loop is measured at the tap, on derotated on-time items that are tagged in sync (confirm or lock) and
not erased. A block closes on its last position, or when an item of another kind arrives while it is open
(which covers a skip over the last position). An item tagged out of sync gives up the open blocks, and
the first item in sync after it can open one again.

An inserted item is left out of every block. It is the extra symbol that the sequencer drops, and the
position it repeats can be the last one of a block that has already closed, in the same clock or in an
earlier one. The tagging stage marks it and gives it no last mark, and the block sums, counts, step
parities and header flags leave it out, so it can neither reopen a block nor add to one. Every unique
word, header and pilot block is therefore measured exactly once and with its own symbols, whatever slips
land on or next to its last position, and the header vote, the segment check and the fine stage each see
one result per block.

* A pilot block gives ``Y = sum of y``.
* The unique word gives ``Y = sum of u_k y_k``, and the half-word sums ``A1`` over positions ``[0, H)``
  and ``A2`` over ``[H, 2H)``, with ``H`` = 16, 32 or 64 for ``UW_LEN`` below 64, below 128 and 128.
  It also gives ``Y_+ = sum of y_k`` over the positions where ``u_k`` is +1, which only the fine stage
  uses.

The angles come from one vectoring CORDIC, in ``2^-16`` turn, the unique word's four in consecutive
clocks (``Y``, ``A1``, ``A2``, ``Y_+``), then the signed header sum of the fine stage, then a pending
pilot block, then the five sums of a backup's own measurement (Measurement of a backup candidate,
below). ``Y_+`` is sent only for a word with a usable item, and its tag is ``OK`` when at least one +1
item was summed. Every closed pilot block
is fed, also one without a usable item, so that the fine stage sees each block in turn. With ``e`` the
angle of ``Y`` the loop updates once per block that has a usable item:

* normally ``F = F + KP * e`` and ``w = w + ((KI * e) >>> 8)``;
* in lock, when ``|e| > SLIP_THRESH``, a cycle slip: ``F = F + e * 2^16``, ``w`` unchanged, and
  ``fsc_evt_cycle_slip`` pulses. Re-anchoring the phase keeps the jump out of the frequency integrator.

With ``FINE_EN`` 0, before lock the unique word also pulls in frequency:
``e_f = angle(A2) - angle(A1)`` modulo one turn and ``w = w + ((e_f << (16 - log2 H)) >>> FLL_SHIFT)``.
This runs only when no phase step fell inside the unique word and the word's first item reached the tap
at least 14 clocks after the last coarse load, with no load while the word was summed. ``pkd_fsc_acc``
notes this in a flag of its own beside the unique-word sums. The fine stage's ``use`` flag cannot serve
here, because the pilot loop's updates before lock change ``w`` shortly before most words. Only a coarse
load clears this flag, and it also clears the flag of a word already summed. The half-word request
carries the load count, so a slope still in the CORDIC at a load is dropped. The word after a late
switch, derotated wholly or in part at the rejected candidate's frequency, therefore leaves the newly
loaded ``w`` alone. At acquisition ``w`` is loaded with the coarse estimate (times ``2^16``), or with
zero when ``FREQ_EN`` is 0.

The loop holds on erasures: erased items add nothing, and a block without a usable item gives no update.
A unique-word measurement counts only in a frame whose unique word the correlator accepted at the expected
position, so a missed or erased unique word leaves the loop alone. ``CAR_HOLD`` stops every update.
Between blocks the phase is extrapolated at ``w``.

Segment check
-------------

``pkd_fsc_car`` judges every unique word and pilot block that leaves the angle CORDIC, by the rule of the
carrier check of the data segments in the interface specification. The CORDIC tag carries the
descriptor index of the block, taken from the last on-time unique-word or pilot item seen at the tap. The
first pilot block of a frame comes at least 22 clocks after the last one of the frame before, so the
index still belongs to a block that waits for the CORDIC. A unique word without a usable item now also
passes the CORDIC, so that it can be judged, and reaches neither the loop nor the fine stage. The
verdict (``fsc_car_seg_valid``, ``_uw``, ``_desc``, ``_bad``) is registered one clock after the angle.

``pkd_fsc_desc`` keeps the table ``fsc_seg_tab`` beside the descriptors, 41 bits per entry. The entry is
set to wait when its frame takes its descriptor entry, and left at zero instead while the check is off.
The unit registers the on state from its registered layout (``PILOT_LEN`` at least 2 and the pilot
period at most the build's limit, one comparison with a constant), so the state follows a FRAME commit by
two clocks and is read as ``SEG_OFF``. A register names the entry being judged: a
unique-word verdict closes that entry and opens the entry it names when that one waits with no bound
yet, and a pilot verdict counts only for the named entry. A loss of lock closes every waiting entry with
its remaining bounds failed, and the entry taken in that clock with all of them failed. The demapper
reads the table through a 16-to-1 select, as it reads the pending bits, and ``pkd_dmap_seg`` holds and
erases the data symbols.

Fine frequency stage
--------------------

``pkd_fsc_fine`` runs from the coarse load at acquisition until tracking starts. It takes the CORDIC
results with their kind and flags and returns one frequency step per fine step. The coarse load clears its
sums, counts, pair state and the unique-word measurement it holds for the header lag, so a header whose
unique word was measured under the previous lock or the previous ``w`` never enters the sum. While it runs,
pilot results give no loop update except the one that completes the second step, unique-word results give ``F = F + e * 2^16`` with ``w`` unchanged and no slip
test, and the half-word pull-in is off. ``w`` therefore changes only at the coarse load and at the end of
each fine step, and the phase only after unique words, outside the held window of ``FRAME_LEN - 4`` to
the end of the header.

The first step works per frame. With ``a = angle(A2) - angle(A1)`` and ``t = angle(Y_uw)`` of the unique
word, and ``g = angle(Y_h)`` of the header sum ``Y_h = sum over b of (1 - 2 m_b) H_b`` with the decided mode
bits ``m_b``:

* ``p = (a * L_h) >>> log2 H``, the phase at lag ``L_h = floor(UW_LEN/2) + 2*HDR_REP`` that the half-word
  slope predicts, and
* ``v = p - wrap16(p - (g - t))``, the header angle unwrapped to within half a turn of the prediction.

``v`` is added to a 28-bit sum in every frame whose unique word, halves and header are all valid. A
unique word is valid here only when its first item reached the tap at least 14 clocks after the last
change of ``w``, ``w`` did not change until the block closed (``pkd_fsc_car`` carries this in the
``use`` flag of the unique-word result), and its result left the CORDIC at least 24 clocks after the coarse
load. The frame in which the coarse estimate is loaded therefore never counts. After
``N = 2^FINE_UW`` frames the step is ``(sum * R(L_h)) >>> (n(L_h) + FINE_UW)``, where ``n(x)`` is the
position of the leading one of ``x`` and ``R(x) = round(2^23 / (129 + 2 i))`` with ``i`` the six bits below
that leading one, the table the demapper uses for its noise variance. This is ``sum * 2^16 / (L_h N)`` to
within 1%, the mean frequency error in ``2^-32`` turn per symbol.

The second step pairs pilot blocks. A block is usable when its count of usable items equals
``PILOT_LEN``, no phase step fell inside it, and the loop frequency had not changed for 14 clocks when each
of its items reached the tap, which is the tagging-to-tap latency plus the clock of the ``M_h`` multiples.
For each usable block whose predecessor in the same frame was usable and had the same phase-step parity,
``wrap16(angle(Y_k) - angle(Y_(k-1)))`` is added to the sum, and ``2P`` to a 22-bit lag sum in half
symbols, with ``P = PILOT_SPACING + PILOT_LEN``. A unique word, an unusable block and the start of the
step break the chain. Results in the first 24 clocks of the step are ignored for these pairs, because a
block that closed before the frequency changed can still leave the CORDIC then. After ``2^FINE_PILOT``
pairs the step is ``(sum * R(P)) >>> (n(P) + FINE_PILOT)``.

Layouts with fewer blocks complete the step with the unique-word pair. The stage keeps the angle ``t1`` of
``Y_+`` of every unique word that would count for the first step, with the derotation phase ``p1`` that
the rotator applied at the centre of the word. When the first pilot block of the same frame (the same descriptor
index) leaves the CORDIC, whatever the stage does at that time, it keeps ``r1 = t2 + p2 - t1 - p1``
modulo ``2^16``, with ``t2`` the angle of the block and ``p2`` the phase at its centre. ``pkd_fsc`` notes
both phases from the items that leave the tagging stage: the item at position ``floor((UW_LEN - 1)/2)``,
the midpoint item after it when ``UW_LEN`` is even, and the item ``floor((PILOT_LEN - 1)/2)`` past the
start of the first pilot block, again the midpoint item for an even ``PILOT_LEN``. The midpoint item
between two on-time symbols carries exactly the phase of the point between them, so both centres are
taken to the half symbol. Every item before a centre marks its phase as not yet seen in the frame, so a
word whose centre a timing skip passes over forms no pair. The residual of the pair is ``wrap16(r1 - q)``, where
``q = round(w * D / 2^17)`` is the advance of the loop frequency after the first step over the pair lag
``D = 2 s1 + PILOT_LEN - UW_LEN`` in half symbols, ``s1`` being the start of the first pilot block.
Because both phases are the ones that were applied, the frequency step of the first step and the word's
own phase step, which both land between the two centres, drop out of the residual. ``q`` needs only the
low 33 bits of ``w * D``, which are formed from the registered ``w`` in two halves of ``D``, and the
references are in place 4 clocks after ``w`` changes.

The word end of the pair is ``Y_+`` and not ``Y``, because the front end leaves a DC offset ``d`` of up
to 0.04 of the signal rms. ``Y_+`` has the angle of ``s + d`` for a derotated signal ``s``, as the sum of
a pilot block of +1 symbols has, so the offset cancels between the two ends as it does in a block pair.
In ``Y`` the nearly balanced pattern cancels the offset, and a pair of ``Y`` and a block sum would carry
the angle of ``d`` across the pilot direction as a frequency error over the pair lag (about 0.04 rad
over a lag of 180 symbols, which the loop needs several frames to pull out). ``Y_+`` holds about half
the word's symbols, so the variance of its angle noise is about twice that of ``Y``. Its angle is the
phase at the mean position of the +1 symbols, so the pair also holds the residual frequency of the word
times the distance of that mean from the word's centre (1.5 symbols for the 32-symbol pattern of the
benches). The word was derotated before the first step landed, so that residual is the error of the
coarse estimate.
The angle of ``Y_+`` leaves the CORDIC at least three clocks after that of ``Y``, and the word pairs only
from then on, so a block result between the two pairs with no word.

``pkd_fsc_pos`` marks the pilot items of each clock as items of the first block of the frame and of its
last complete block, the one that ends inside the frame while the next one would not, from its block
bounds alone and off the path of the item positions. ``pkd_fsc_acc`` keeps both marks with the block sum,
and they reach the fine stage in the CORDIC tag. At the last complete block, when the block pairs of the
frame are fewer than ``2^FINE_PILOT``, the step completes with the pairs it has: the unique-word pair when
it belongs to the frame and its block was usable, and the block pairs, at least one pair in all. The
unique-word pair adds ``D`` to the lag sum ``S``, and the step is ``(sum * R(S)) >>> (n(S) - 1)``, which
is ``sum * 2^16 / (S/2)`` to within 1%. The reciprocal of ``S`` takes 2 more clocks, so such a step
lands 2 clocks after the time a step of whole block pairs would. For ``2^FINE_PILOT`` block pairs ``S`` is
``2^(FINE_PILOT + 1) P`` and gives the same result bit for bit, so those layouts keep the path of ``P``. A
frame without a usable pair leaves the step to the next frame. The unique word of that frame has set the
phase during the stage with no frequency step since, so it forms the unique-word pair of that frame. Four
frames without a completed step end the stage without it.

The last complete block of a frame ends at least ``(FRAME_LEN - UW_LEN - 4*HDR_REP)/2`` symbols after the
header, at least 34 symbols in the shortest frame, so its result leaves the CORDIC at least 16 clocks after
the header result that completed the first step, when the first step and the references are in place
(``a_fine_last_block_settled``). A layout whose first pilot block does not fit whole in the frame skips
the second step as ``PILOT_LEN`` 0 does, a condition that ``pkd_fsc`` registers beside the layout values.

Each step is a registered multiply of the sum by the table value and a shift, three clocks, and the
result is added to ``w`` in the clock after. The pilot block that completes the second step also takes
``F = F + e * 2^16``, in the same way as a unique word during the stage, so that the phase does not drift
at the first-step error until the next unique word, whose step lands only after the header and the first
data symbols. When that block is the last one before a unique word, its result can arrive after the
flywheel has passed ``FRAME_LEN - 4``, and its step and the landing step below then wait until the header
has passed, while the unique word is derotated without them. The word's error would then hold the same
correction again. ``pkd_fsc_pos`` therefore tells the loop whether each word saw the landing step. It sets
``fsc_land_wait`` when a landing step enters the pending register and clears it when the pending step is
added to ``F``, which sets ``fsc_land_new``. One clock after every frame start it registers
``fsc_land_new`` as ``fsc_uw_landed`` and clears it. No step is added to ``F`` between the frame start and
that clock, and the landing step comes after the completing block's own step, so ``fsc_uw_landed`` is set
exactly when both steps were in ``F`` before the word's first item. The flag is held for a frame, long
after the word's result leaves the CORDIC. The first unique word after a stage that ended with its second
step (``fsc_car_skip_uw``) is handled by that flag:

* With ``fsc_uw_landed`` set, the word is judged by the segment check as any word, and it updates the
  loop as a word in tracking with the slip test and ``w = w + ((KI * e) >>> 8)``, but with
  ``F = F + e * 2^16`` in place of the ``KP`` step. Its error holds the measurement error of the completing
  block and the error of the second step over the span from that block, and a ``KP`` of 0.375 would
  leave most of it in the phase up to the next pilot block.
* With ``fsc_uw_landed`` clear, the word gives no loop update, and its segment verdict fails only for a
  missing or unaccepted word.

A pilot block that updates the loop first clears the mark, because the completing step has then been
applied before the next word. When the stage ended without its second step, ``FINE`` falls and the next
block that updates the loop takes ``F = F + e * 2^16`` with ``w`` unchanged, because the phase ran free.

The phase that the completing block sets is its own at its centre, but it runs on at the old frequency
until the NCO takes the second step, some 35 clocks later. The stage therefore lands the step with a phase
step of its own, the step times the symbols in between. It keeps the centre of every pilot block result
in half symbols from its frame start, that of the first block of the frame from the layout
(``2 * first pilot position + PILOT_LEN - 1``) and each later one a pilot period on, because every closed
block reaches the CORDIC in order, and it notes the centre of the completing block. The NCO takes a new
``w`` one clock after the loop register, so two clocks after the step is added the position before the
flywheel register (``fsc_pos_reg - 1``) is the last symbol stepped at the old frequency. The half symbols
from the centre to that symbol, plus ``2 * FRAME_LEN`` when the frame has wrapped, are registered in 10
bits, which the latency from a block to its step bounds (``a_fine_land_count``). A registered multiply by
the step, halved, gives the landing step (``fsc_car_land_step``) two clocks later, and ``pkd_fsc_pos``
adds it to the pending phase step beside the loop's own, so it is held over a unique word and header as
any step is. The flywheel counts a skip as two positions and an insert as none, exactly as the NCO steps,
so the count holds at every symbol rate and across slips. A ``CAR_HOLD`` in the clock of the step or in
the clock the landing step is registered drops the landing step, as it drops the loop's updates.

When the unique-word pair completes the step, the completing block is the last complete block of its
frame. Unless a block cut by the frame end follows it, the first unique word after the stage then sets the
phase, and the first pilot block of the next frame sees the error of that word and of the second step over
the lag from the word to the block. In the layouts of ``fsc_fine_few`` the landing step is applied before
the word, and the tests check that the word and header of the lock frame are derotated with it. The
interface specification gives the phase error of that block for those layouts.

Measurement of a backup candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A switch to a backup that comes after the backup's next frame has begun leaves the main path without a
unique word measured at the loaded frequency in that frame (Backup candidates, above). The carrier loop
therefore takes the answer of a measurement of the backup's next unique word and header made at the
backup's own coarse frequency, which ``pkd_fsc_shd`` makes and sends (Backup measurement, above).

.. list-table::
   :header-rows: 1

   * - Port of ``pkd_fsc_car``
     - Width
     - Meaning
   * - ``fsc_car_coarse_switch``
     - 1
     - With ``fsc_car_coarse_valid``, the coarse load comes from a switch to a backup.
   * - ``fsc_car_shd_valid``
     - 1
     - The answer, one clock, once per coarse load of a switch, in a clock after that load and
       before the next coarse load.
   * - ``fsc_car_shd_ok``
     - 1
     - The answer holds a measurement.
   * - ``fsc_car_shd_uw_i``, ``_q``
     - 24, 24
     - Unique-word sum ``Y_uw``, defined and scaled as the block sums of ``pkd_fsc_acc``.
   * - ``fsc_car_shd_plus_i``, ``_q``
     - 24, 24
     - Sum ``Y_+`` of the word's +1 symbols.
   * - ``fsc_car_shd_h1_i``, ``_q``, ``fsc_car_shd_h2_i``, ``_q``
     - 24 each
     - Half-word sums ``A1`` and ``A2``.
   * - ``fsc_car_shd_hdr_i``, ``_q``
     - 24, 24
     - Header sum ``Y_h`` with the signs of the decided mode bits.
   * - ``fsc_car_shd_phase``
     - 16
     - Derotation phase at the centre of the word in ``2^-16`` turn, as the rotator applies it.

A coarse load with ``fsc_car_coarse_switch`` set makes the fine stage wait for the answer. While it waits,
the main path's unique words and half words are noted as usual, but no header enters the first step. An
answer with ``fsc_car_shd_ok`` 0 ends the wait, and the stage goes on exactly as after any acquisition.
An answer with ``fsc_car_shd_ok`` 1 that comes while the stage waits, or in the clock of the coarse load,
is taken: ``pkd_fsc_car`` holds its sums and sends them to the CORDIC after every pending block request,
as unique-word, half-word, ``Y_+`` and header results with the tag bit ``TAG_SHD``, ``Y_+`` before the
header and marked ``OK`` when it is not zero. An answer in the clock of a
coarse load belongs to that load, so it is taken only when that load is a switch's. The requests carry
a 2-bit count of coarse loads (``TAG_RUN``). A coarse load cancels the requests that have not gone out,
and a ``TAG_SHD`` result whose count is not the current one is dropped before the fine stage and the
half-word register, so no result of an answer reaches the stage of a later load
(``a_shd_result_current``). The count wraps at the fourth load, so this holds unless four coarse loads
come within the 10 clocks that a request spends in the CORDIC. These results reach only the
fine stage, and a half-word register of their own gives their slope, so the loop, the segment check, the
header vote and the main half-word register never see them. Until the header result of the answer has
arrived, the stage takes no main-path result for the first step. The answer counts as one frame of the
first step, so with ``FINE_UW`` above 0 the later frames come from the main path. Its word is the word of
the unique-word pair for the frame whose items are at the tap when the answer arrives, with
``fsc_car_shd_phase`` as its phase, and it pairs with the first pilot block of that frame when that
block's result leaves the CORDIC after the word's. A first step that ends later than the main path's
header would can meet the last complete block of its frame before the step is in place, and that frame
then leaves the second step to the next one. ``a_fine_last_block_settled`` is therefore judged only in a
stage that took no answer.

Header vote
-----------

The header symbols of each mode bit are summed, ``H_b``, and the bit is 1 when
``Re(H_b conj(Y_uw)) < 0`` with ``Y_uw`` the unique-word sum of the same frame (both truncated to 16 bits).
The unique word is the phase reference, so the header decodes right after acquisition, before the loop has
settled. When the frame's unique word was missed, the loop phase is the reference instead. A bit with
``HDR_REP = 2t + 1`` is therefore decided right with up to ``t`` symbol errors. Erased header symbols add
nothing. ``pkd_fsc_car`` also keeps two flags per mode bit, one set by an untagged and one by a tagged
symbol, and reports the header as erased when a bit has only tagged symbols. ``pkd_fsc_desc`` then writes the previous decided mode
into the entry and sets the entry's bit in the erased mark ``fsc_erase_tab``, one bit per entry, and
``pkd_fsc_out`` sets the tag of every data item of a marked entry as it leaves. The descriptor is written
before the frame's first data item reaches the output, so every data item of the frame is caught. Every
descriptor write sets or clears the bit of its entry, and a frame start clears it. A bit per entry keeps
the mark of a frame whose last items are still in the delays when the next frame's entry is written at a
loss of lock.

The marks are not cleared at the loss of lock itself, because the items tagged before it are then still
in the rotator and output delays with ``fsc_lock`` set. ``pkd_fsc_out`` instead raises ``fsc_out_fall``
when ``fsc_lock`` or ``fsc_tentative`` falls at its output stage, which is the first item tagged after a
loss of lock or after a given-up tentative frame. That item and every later one leave without a mark, and
the table is cleared in the next clock, so an item's mark and lock flag always change together.

The header is reported as erased in the same way when the carrier of its frame is not trusted, by the
rule of the frame descriptors in the interface specification. ``pkd_fsc_acc`` keeps a third unique-word
sum beside ``Y_uw`` and the half words, of ``|I| + |Q|`` with the one's complement standing in for each
magnitude. In the clock of the unique-word snapshot ``pkd_fsc_car`` takes bits 23 to 8 of ``A1``, ``A2``,
``Y_uw`` and that sum, registers the four cross products of the half words and the three squares, adds them
in the next clock and compares in the one after, so the result is held three clocks after the snapshot.
The shortest header (4 symbols at 2 symbols per clock) closes two clocks after the unique word, and its
vote reads the result in the clock after that, so the test is always in time. Every header voted while
the fine stage runs is also reported as erased. Taking both cases into the existing erased-header path keeps
the previous mode in the descriptor and ``MODE``, so a header derotated at a wrong frequency can never
change the modulation of a frame.

Pilot SNR and noise variance
----------------------------

Each derotated on-time pilot ``y`` is quantized as the sequencer does it,
``y8 = sat127((y + 2^(NVAR_SHIFT-1)) >> NVAR_SHIFT)``. With ``N = 2^SNR_AVG``:

* the signal amplitude is ``a = round(sum of Re(y8) / N)`` over ``N`` pilots, and ``SIG_POW = a^2``;
* the noise is measured on differences of consecutive pilots of one block,
  ``NOISE_POW = round(sum of |y8_k - y8_(k-1)|^2 / (2N))`` over ``N`` pairs, which needs no reference
  and is blind to a constant phase error.

An inserted pilot is neither counted nor breaks the run, so the pilots on either side of it make a pair.
Both counts run across blocks. ``fsc_nvar`` is ``NOISE_POW`` and ``fsc_nvar_valid`` pulses when it is
updated. The assumed scale is the sequencer's: INT8 steps squared per complex symbol when ``NVAR_SHIFT``
equals ``QSHIFT``. The rounding noise of the quantizer (1/6 step squared) is part of the estimate.

Bounds
------

* ``PILOT_SPACING`` must be at least 8 when ``PILOT_LEN`` is not 0. Smaller spacings can put two block
  boundaries in the symbols of one clock and close a pilot block while the previous one is still waiting
  for the CORDIC. A bound checker assertion watches the second case.
* An acquisition from search places the flywheel with the correlator latency of about 16 clocks, and a
  backup up to a frame and that latency after its window. One reduction modulo ``FRAME_LEN`` covers
  both, because the minimum frame length of 256 symbols exceeds ``UW_LEN`` plus the latency for every
  unique-word length.
* The descriptor leads the first data symbol of its frame out of the unit by at least one clock at every
  rate. A window can still reach the demapper before the header is decided at low rates, and the pending
  bit makes the demapper wait for it.
* The acquisition range is a quarter turn per symbol in magnitude (a quarter of the symbol rate). The
  differential estimate itself is unambiguous up to half a turn, and the range is held to a quarter so that
  the residual after the coarse step stays inside the ``1/(2H)`` turn per symbol that the half-word slope
  can resolve. ``fsc_sync`` acquires at 0.24 turn per symbol of either sign at 15 dB Es/N0, and
  ``fsc_fine`` over the whole range at 10 and 30 dB.
* The pilot loop holds lock while the frequency error stays below about a quarter turn per pilot period
  (``PILOT_LEN + PILOT_SPACING`` symbols). With ``FINE_EN`` 0 the loop can settle a whole turn per pilot
  period away at low Es/N0, because the coarse and half-word estimates are not accurate enough for it.
* The fine stage ends in the frame of its first step whenever a pilot block fits whole in the frame and
  erasures leave that frame a usable pair. Otherwise it ends after four frames without its second step.

Verification
------------

The testbenches drive the unit from NumPy stimulus built on the frame format of the waveform generator,
with the T/2 items formed directly from the symbols (midpoints are the mean of neighbours) and the carrier,
noise, slips and erasures applied in NumPy. A NumPy check compares every output item with the transmitted
stream. The table gives what ``make test`` measured on both builds, with frames of 1,024 symbols and a
64-symbol unique word. ``fsc_sync`` runs its cases as segments separated by resets, with 5-symbol header
bits and pilot blocks of 16 every 224 data symbols, and ``fsc_carrier`` uses pilot blocks of 32 every 96.
These three tests and ``fsc_model`` program ``FINE_EN`` 0. ``fsc_fine`` uses 2,048-symbol frames with a
32-symbol unique word, ``HDR_REP`` 5, pilot blocks of 16 every 400 data symbols, ``ACCEPT_FRAC`` of one half
and ``FINE_UW`` and ``FINE_PILOT`` of 1, and ``fsc_drop`` uses 1,024-symbol frames at full rate. The
harness stands in for the demapper and reports each frame's last beat 1,000 clocks after its descriptor
pulse, or later when a test holds it back.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result
   * - ``fsc_sync``
     - Frequency of +0.24 and -0.24 turn per symbol at 15 dB
     - Lock declared in frame 2 (``CONFIRM_N`` = 2) in both, positions and types exact in every frame
       that started in lock, largest pilot block phase error 4.8 degrees after the first locked frame
   * - ``fsc_sync``
     - Unique words removed from frame 5 on, ``MISS_N`` = 3
     - Lock held through frames 5 and 6 and lost at the unique word of frame 7
   * - ``fsc_sync``
     - 20 frame lengths of noise with one unique word
     - One candidate, rejected, never locked
   * - ``fsc_sync``
     - Modes alternating QPSK and 32APSK and others, 2 errors in each 5-symbol header bit, full rate,
       the frame page flipped at two frame starts with a different mode table in page 1
     - Every data item in lock (about 17,800) reads its own frame's mode, page and modulation, one
       descriptor pulse with the right page per frame started in lock or tentatively
   * - ``fsc_sync``
     - Two skips, two inserts and a skip inside a unique word, and a 1,500-symbol erasure over the unique
       word and header of frame 9, whose mode (6) differs from frame 8's (3)
     - Lock held, every position and type exact. Every data item of frame 9 is tagged and reads mode 3,
       frames 8 and 10 read their own modes, and only the erased items of frame 8 are tagged
   * - ``fsc_sync``
     - Reset under traffic
     - Lock again in frame 2 after the reset, positions exact
   * - ``fsc_carrier``
     - 0.003 turn per symbol, Wiener phase noise of 0.002 rad per symbol, 20 dB
     - Pilot block phase error 2.4 degrees rms, largest 6.0, stated bound 8 degrees and 4 degrees rms
   * - ``fsc_carrier``
     - Phase jump of 0.3 turn
     - One cycle slip reported, none before it, phase back within the bound in the next frame
   * - ``fsc_carrier``
     - Es/N0 of 5, 10, 15, 20 and 25 dB
     - Pilot SNR within 0.11 dB of the channel, noise variance within 0.25 dB of the expected INT8 value,
       stated tolerance 1 dB
   * - ``fsc_carrier``
     - Rotator against the arithmetic above
     - About 75,000 items bit-exact per build
   * - ``fsc_fine``
     - 24 acquisitions at 10 dB at random offsets within 0.24 turn per symbol, and two at 30 dB at +0.24
       and -0.24, separated by resets
     - Lock in frame 2 in all 26. From frame 3 on, the phase of the derotated data against the sent
       symbols, in chunks of 32 symbols, stays within 14.2 degrees at 10 dB and 1.0 at 30 dB (bound
       30), and the loop frequency within 0.0141 turn per pilot period (bound 1/16)
   * - ``fsc_fine``
     - Four pairs at 10 dB: lock at one offset from reset, a change of offset by 0.05 to 0.15 turn per
       symbol at a frame start, and ``RELOCK`` a quarter frame later while the old lock runs
     - Lock in frame 4 after the ``RELOCK`` in all four. From frame 5 on, the data chunk phase stays within
       13.2 degrees and the loop frequency within 0.0102 turn per pilot period. Without clearing the
       fine stage at the coarse load, all four settled 1 to 8 turns per pilot period off
   * - ``fsc_commit``
     - A FRAME commit in frame 1 while confirming, first without and then with a change of
       ``PILOT_SPACING``
     - The candidate is kept and lock declared in frame 2 without the change, the search restarts at
       once and lock follows in frame 4 with it
   * - ``fsc_uwlen``
     - A FRAME commit in frame 4 while locked, applied at the next frame start as the register block
       does, that takes ``UW_LEN`` from 64 to 48, and after a reset from 48 back to 64, with ``MISS_N`` 1
       and no pilots. The stream carries the 64-symbol word, whose first 48 symbols are the shorter word
     - Lock declared in frame 2 after the word in both segments and held to the end, with no miss
   * - ``fsc_hold``
     - 20 frames at 20 dB with ``REF_HOLD`` 1 and ``REF_GUARD`` 8, timed as the chain delivers them
       (8 front-end samples per symbol, items 200 clocks after their samples, the timing position of
       each clock and the front-end group count driven beside the items), and ``str_lock`` low for 300
       items in frame lock
     - Every held range of the sent frames, before the timing drop and after the hold has restarted,
       held in one run that starts at most ``W`` symbols and a group before the guard and ends at most a
       group after it, neither end more than a quarter symbol inside the guard, nothing held elsewhere,
       and no decision held 2 clocks after a clock without timing lock
   * - ``fsc_idle``
     - Lock at 20 dB, a 700-clock pause of the item stream in frame 2, then in frame 4 a pause of 1,024
       clocks followed by 3,000 clocks of ``str_input_idle``, then frames from a new timing phase and a new
       position
     - Lock held over the short pause with every position exact, one loss of lock 2 clocks after the idle
       rise, ``fsc_lock`` low 20 clocks after it, no locked item until the new lock, which comes in frame 2
       of the resumed input
   * - ``fsc_str_fall``
     - The frames of ``fsc_idle`` without its pauses, and ``str_lock`` low for 200 clocks from a clock in
       lock that carries an item in every lane
     - The 64 items before that clock locked, every item from that clock on for 100 clocks unlocked, and
       one loss of lock
   * - ``fsc_erase_unlock``
     - Full rate at 20 dB with a different mode in every frame, and six losses of lock six frames apart,
       by ``RELOCK``, by ``str_lock`` low for 200 clocks or by an input stop followed at once by 300
       clocks of ``str_input_idle`` (one case each): at positions 600, 80 and 1,000 of a frame whose
       header is erased, at position 2 of the frame after one, at position 80 of a clean frame whose
       header is not yet decided, and at the last position before a frame start
     - Every data item that leaves with ``fsc_lock`` in a frame with an erased header is tagged, every
       untagged one reads its own frame's decided mode, none of a decided frame is tagged beyond the
       input, and every frame that starts in lock or tentatively has its descriptor written by its last
       item, also the one that starts in the clock of ``RELOCK``
   * - ``fsc_reset_state``
     - 3,000 noise symbols, then frames of mode 5, from Verilator random initial state on seeds 1, 2 and 3
     - ``STATE``, ``FINE``, ``MODE`` and ``FREQ`` read 0 until acquisition, and ``MODE`` reads 0 or 5
       until lock, on every seed
   * - ``fsc_seg_check``
     - Lock at 10 dB and at 20 dB with ``FINE_EN`` 1 and the ``fsc_fine`` frame format, five frames of
       clean tracking, then 30 frames with one carrier event each: phase steps of 20 to 80 degrees,
       quarter-turn cycle slips and frequency steps of 0.00005 to 0.00025 turn per symbol, placed in
       every data run of the frame at offsets that advance by 53 symbols
     - Every closed entry (35 per case) equals the model's verdict on the derotated output items. With
       the demapper's segment rule applied, no locked data symbol whose carrier phase error passes 45
       degrees is left unerased: 0 of 3,818 to 4,789 such symbols in the event frames, of which 75% to
       84% are erased. In clean tracking 0 of 4,848 data symbols are erased at 10 and at 20 dB. The
       first frame started in lock follows the block that completed the fine stage, so its unique word
       gives no loop update and is judged only on presence and acceptance, and none of its data symbols is
       wrong by the carrier or erased
   * - ``fsc_seg_turn``
     - The ``fsc_seg_check`` stimulus at 20 dB with one event, a frequency step of exactly one turn per
       pilot period (1/416 turn per symbol) in the middle of the first pilot block of frame 8, held to
       the end
     - Fails, and is listed as a known issue. 953 data symbols wrong by the carrier are left unerased
       (first at position 513 of frame 8), because pilot blocks can pass while the data between them
       rotate. 95.6% of the locked data from frame 8 on are erased
   * - ``fsc_seg_off``
     - The ``fsc_seg_check`` stimulus at 20 dB with six event frames in two layouts for which the check is
       off: 4,352-symbol frames with a pilot period of 2,016 symbols (past the limit of both builds), and
       1,312-symbol frames with one-symbol pilot blocks
     - The model's rule gives the check off, ``SEG_OFF`` reads 1 at every frame start in lock, bounds are
       still measured and no segment entry ever waits, so no data symbol is held or erased by the check
   * - ``fsc_freq_step``
     - Lock at 10 dB with ``FINE_EN`` 1 and 1,312-symbol frames as in ``fsc_fine``, then a step of the
       carrier offset by 0.01 to 0.16 turn per symbol at a frame start under the old lock, four cases
     - No locked data symbol erased in frames 3 to 5 before the step, and every locked data symbol from
       the step on (3,636 per case) erased, so none is delivered wrong
   * - ``fsc_model``
     - 14 clean frames at 0.002 turn per symbol with two skips and two inserts, a reset under traffic
       and random lane counts after it, then 120 QPSK symbols in which the flywheel opens one more frame
     - Every locked item has the model's position, type and descriptor, and every item the model's
       erasure tag. The carrier is trusted in every sent frame. The frame opened in the QPSK tail is
       untrusted, so its data items are tagged and read the previous mode
   * - ``fsc_cordic``
     - The ``fsc_carrier`` stimulus with a correlator request forced onto the first clock of every
       carrier block request, so that every block waits a clock at the shared CORDIC
     - The ``fsc_carrier`` checks against the waveform truth and the rotator model all pass
   * - ``fsc_hold_burst``
     - Case ``cover``: 8 frames with ``REF_GUARD`` 4 at 128 front-end samples per symbol in the large
       build and 32 in the small, delivered as 16-symbol bursts every 512 clocks (10 Mbaud with four
       halfband stages in the large build)
     - The coverage of ``fsc_hold`` on every range after the hold has started
   * - ``fsc_hold_burst``
     - Case ``budget``: 16 smooth frames with ``REF_GUARD`` 60, whose ranges cover 59% of the frame
     - The held groups of each frame after the start reach, and never pass, half of the frame
   * - ``fsc_hold_burst``
     - Case ``commit``: 16 smooth frames whose items reach the unit 60 clocks after their samples, so
       the front end is inside the unique word and header when a FRAME commit in frame 8, applied at the
       start of frame 9, takes ``FRAME_LEN`` from 1,024 to 768 and ``PILOT_SPACING`` from 224 to 200
     - The range active at the commit held in one run across it, nothing held at the old pilot
       positions after it, and the coverage of ``fsc_hold`` on every range of the old layout before the
       commit and of the new one after the tracker has caught up
   * - ``fsc_drop``
     - Modes alternating QPSK and 32APSK, frame ends held back for 40 frame starts, which wraps the
       table twice
     - 25 frames dropped in the small build and 26 in the large, each with every item marked, one
       ``fsc_evt_frame_drop`` pulse and no descriptor pulse, none after the stall. Every pilot and data
       item of the kept frames (about 60,000) reads its own frame's decided mode
   * - ``fsc_slip_block``
     - 472-symbol frames with a 32-symbol unique word, ``HDR_REP`` 3 and pilot blocks of 8 every 100
       data symbols, the last one cut to 4 symbols by the frame end, at 40 dB. In lock, slips at the
       last position of the unique word, the header, the first pilot block and the cut block, one kind
       of slip per frame: an insert after the last symbol, a skip over it, two inserts after it, a skip
       onto it followed by an insert, an insert followed by a skip over the next symbol, and an insert
       before it. The six frames run twice at full rate and twice at random item counts
     - Every block of frames 4 to 17 closes once, with the sums of its own symbols and no inserted item,
       every item has its position and type, and the SNR estimate takes no inserted pilot. No data symbol
       is erased by the unit and each reads its frame's mode. Every segment entry closes on its 6 bounds
       with the failures the verdicts give, which are the two unique words of each run of six frames
       with a slip before the last symbol, missed by the correlator as its model gives
   * - ``fsc_backup``
     - 512-symbol frames with a 32-symbol unique word, ``HDR_REP`` 3, pilot blocks of 8 every 100 data
       symbols, ``FINE_EN`` 1 with ``FINE_UW`` 0, 30 dB, the items erased up to the end of frame 0's
       header, and copies of the unique word on a QPSK point in frame 0's data: one, two and four copies
       and one copy ending 36 symbols before frame 1's word at ``CONFIRM_N`` 2, one and the late copy at
       ``CONFIRM_N`` 1
     - Every copy rejected once, and by the pilot test before its unique-word check except the last
       of four copies, which is taken too late to sum 12 pilot pairs first. No tentative frame is
       given up. Lock declared in frame 3 (frame 2 at ``CONFIRM_N`` 1), the lock
       frame delivered first from its start as a tentative frame, every later item delivered, positions
       and types exact. The lock frame is clean at ``CONFIRM_N`` 2, the late copy included. At
       ``CONFIRM_N`` 1 the fine stage erases the lock frame and the next frame is clean. Before the
       backup candidates every case declared lock one frame later, and before the pilot test the late
       copy left the lock frame wholly erased
   * - ``fsc_fine_few``
     - Cases ``two`` and ``one``: 512-symbol frames with a 32-symbol unique word, ``HDR_REP`` 3 and pilot
       blocks of 8 symbols every 200 data symbols (two complete blocks a frame) or every 300 (one), the
       reset frame sync settings, 40 dB and 2.42 ADC samples per symbol. Lock from reset, then a
       2,000-symbol dropout that ends four symbols into the unique word of frame 8
     - Lock declared again in frame 11, two frames after the first clean unique word, the lock frame
       tentative from its start. After both acquisitions ``FINE`` falls at the last complete block of the
       frame before the lock frame, the lock frame and every later frame leave with no data symbol erased
       and no failed segment bound, and the loop frequency stays within 0.0003 turn per pilot period
   * - ``fsc_fine_few``
     - Cases ``acc_two`` and ``acc_one``: the same layouts, 6 and 12 acquisitions from reset at 10 dB at
       random carrier offsets within 0.005 turn per symbol, ``ACCEPT_FRAC`` 0x8000
     - Lock in frame 2 and ``FINE`` falling in frame 1 in all 36 runs of both builds, no data symbol of
       the lock frame erased by its header, loop frequency within 0.0097 turn per pilot period with two
       blocks a frame and 0.0198 with one (bound 1/16). The first pilot block of the lock frame is
       derotated with the completing block's applied centre phase and measured angle, advanced at the
       new frequency, to within 2e-5 turn (tolerance the step times one symbol plus 4 ``2^-16`` turn).
       Without the landing step it was 51 to 66 symbols of the step off in the large build and 14 to 18
       in the small. With two blocks a frame that block is within ``SEG_THRESH`` and the segment entry
       of the lock frame is clean in all 12 runs, where 4 failed without the landing step. With one
       block the verdicts are judged in ``fsc_fine_lock_one``
   * - ``fsc_fine_shd``
     - The layout of case ``two`` at 30 dB, with the lead and frame 0 erased up to the end of its header,
       a copy of the unique word ending at position 507 of frame 0, and pilot symbols at the copy's own
       pilot positions in frame 1, so that the copy passes the pilot test, is rejected at its unique word
       a frame later and hands over to the unique word of frame 1 after frame 2 has begun. The bench
       forces the ports of the backup's measurement. Six runs of the same stimulus at full rate: no
       answer, an answer with ``fsc_car_shd_ok`` 0 eight clocks after the coarse load of the switch, one
       with ``fsc_car_shd_ok`` 1 whose sums derotate frame 2 at the offset plus 1.5e-4 turn per symbol,
       the same answer sent 2 clocks after the first pilot block of frame 2 has left the CORDIC, an
       answer with ok 1 at the offset minus 1.5e-4 followed 3 clocks later by a forced second coarse
       load of a switch (same angle) and 5 clocks after that by the timely answer, and the timely
       answer again with ``FINE_UW`` 1
     - Without an answer and with ok 0 the first step comes from the header of the lock frame 3, which
       leaves wholly erased, and frame 4 is the first clean frame. The run with ok 0 equals the run
       without an answer item for item and event for event. With ok 1 the first step lands in frame 2
       and matches the step computed from the answer's sums (-604,261 against -607,697 in ``2^-32`` turn
       per symbol), the stage ends at the last complete block of frame 2, and frame 3 leaves clean. With
       the second load, 2 (large) or 3 (small) results of the first answer leave the CORDIC after that
       load and none reaches the fine stage, the first step is the one of the timely answer, and the
       run ends as the run with ok 1. With ``FINE_UW`` 1 the first step lands in frame 3 and matches the mean of the answer and the main
       path's frame 3 (-334,714 against -335,127), and frame 4 is the first clean frame. The late answer
       gives the same first step, at position 265 (small) or 308 (large) of frame 2, its word forms no
       pair, the stage ends at the last complete block of frame 3, which leaves wholly erased, and
       frame 4 is the first clean frame
   * - ``fsc_fine_skip``
     - The layout of case ``one`` at 40 dB and 0.01 turn per symbol, ``ACCEPT_FRAC`` 0x1000, the lead
       erased, four acquisitions from reset, each with one timing skip in frame 1, whose unique word
       completes the first step: over position 15 (the centre of the word is the midpoint item after
       it), over position 16, over position 14 (the centre item then carries the skip), and over the
       symbol before the centre of the pilot block. The model's correlator accepts each skipped word
     - Lock in frame 2 in all four. With position 15 or the block's symbol skipped, no unique-word pair
       forms in frame 1, the stage ends at the block of frame 2, which leaves wholly erased, and frame 3
       is clean. With positions 16 and 14 skipped, the pair is used, the stage ends in frame 1 and the
       lock frame is clean. From the first clean frame on no data symbol is erased, no segment bound
       fails, the landing step is right and the loop frequency is within 0.0005 turn per pilot period
       (bound 0.0015, where a centre half a symbol off gives 0.0046)
   * - ``fsc_fine_lock_one``, ``fsc_fine_lock_one_small``
     - The 12 acquisitions of case ``acc_one`` of ``fsc_fine_few``, large and small build
     - The lock frame's unique word saw both steps of the completing block, updates the loop and sets
       the phase, and the first pilot block of the lock frame is 8.5 (small) and 5.8 (large) degrees rms
       off (13.1 and 10.1 degrees while that word was skipped). No segment entry of a lock frame failed
       in the large build. In the small build run 9 is 17.4 degrees off and its entry fails, so
       ``fsc_fine_lock_one_small`` is a known issue: the word end of the unique-word pair is the sum of
       the word's +1 symbols, with about twice the noise of the pattern-weighted sum
   * - ``fsc_shadow``
     - The frame format of the late backup: 512-symbol frames with a 32-symbol unique word, ``HDR_REP``
       3 and pilot blocks of 4 every 140 data symbols (9 pilot pairs a frame), 40 dB at 0.003 turn per
       symbol, the items erased up to the end of frame 0's header, and copies of the unique word on a
       QPSK point that turns 0.02 turn per symbol faster than the carrier. Seven cases: a copy ending 32
       symbols before frame 1's word ends, alone, with three header symbols of frame 2 erased, with a
       symbol of frame 2's word erased, with a skip and an insert in frame 1's data, and with a skip in
       frame 2's header; a copy early in frame 0 and one ending 42 symbols before frame 1's word ends; a
       copy in frame 1's data after the word
     - Every coarse load of a switch answered once, after it. Each late switch to frame 1's word is
       answered with ``fsc_shd_ok`` 1 and the sums and centre phase of frame 2's word, its +1 symbols
       and header derotated at the backup's coarse angle, bit-exact to the model of ``pkd_fsc_shd_rot``, erased
       symbols left out and positions counted across the slips before the span. The angles of the five
       sums lie within 6 LSB (2^-16 turn) of those of an exact derotation. The coarse angle lies within
       4 LSB of the angle of the window's correlator sum and equals the angle the switch loads. A skip
       in the span gives ``fsc_shd_ok`` 0, and so does the erased word, whose check fails before the
       measurement completes. The early switch of the two-copy case is answered with ``fsc_shd_ok`` 0 in the clock
       after its load, and the measurement then serves the late switch to frame 1's word. The copy
       after the word is armed and dropped when the passed check empties the queue, with no answer
   * - ``fsc_late_switch``
     - The frame format of ``fsc_shadow`` at ``CONFIRM_N`` 2 and ``FINE_UW`` 0, with one QPSK point times
       the unique-word pattern in the data of frame 0, its window ending 32, 48, 84 or 96 symbols before
       the end of frame 1's word, at full rate, and ending 32 symbols before at a random rate. At 32 the
       false check window ends one symbol before frame 2 starts. ``fsc_late_switch_fll`` (small build)
       repeats the 32-symbol case with ``FINE_EN`` 0 and the false window sent 0.02 turn per symbol off
       the carrier
     - Lock declared in frame 3 after one rejection and one switch, which gets exactly one answer after
       its coarse load, taken when it is ok and ``FINE_EN`` is 1. The answer is ok at 32 and 48 symbols in both builds, and
       ok 0 at 96, where the large build's switch comes about 16 symbols before frame 2's word. The
       first fine step lands as frame 2 leaves, ``FINE`` has fallen when frame 3 leaves, and frame 3 and
       every later frame leave with no data symbol erased and no failed segment bound. In
       ``fsc_late_switch_fll`` the loop frequency must stay within 1/16 turn per pilot period from
       frame 3 on and frame 4 and every later frame must leave clean

The bound checker ``pkd_fsc_chk`` runs in every test. It checks the lane count and zeroed lanes, that
``fsc_frame_safe`` is high whenever the unit is not locked, that the flywheel stays inside the frame, that
a frame started in lock gets its descriptor pulse at loss of lock, single-count events, the spacing of
the blocks fed to the angle CORDIC, that every unique word, header and pilot block closes once, after the
items in sync have entered it and before they enter the next block of its kind (``a_uw_close_once``,
``a_header_close_once``, ``a_pilot_close_once``, ``a_block_closed_before_next``), that a unique-word
verdict never judges the entry that the verdict before it opened (``a_seg_uw_next_entry``), that a frame
takes only a free entry and is dropped only when its entry is busy, that a busy entry is written only for its own frame, that dropped items appear only in lock, that
a tentative frame is open only in confirm and its items never carry ``fsc_lock``, that the unit is in
confirm or lock only when ``str_lock`` was high in the clock before (``a_str_lock_kept``), that the first
correlator tags of a new epoch carry the positions the acquisition places (``a_epoch_placed``), that
backups are held only in confirm, packed oldest first and at least 4 symbols apart, and that a switch to
a backup comes only with a rejection and keeps the unit in confirm, that the correlator, a switch and a new
oldest backup never ask for the CORDIC in one clock and that the oldest backup's request names the
current oldest (``a_aux_single``, ``a_head_req_current``), that no coarse load falls in the clock that
places the flywheel, that every coarse load of a switch gets exactly one answer of the backup
measurement, in its clock or later and before the next coarse load, and none comes without one
(``a_shd_after_load``, ``a_shd_before_next_load``), that a switch to the measured backup loads the
angle the measurement used (``a_shd_same_angle``), that a failed pilot verdict rejects
only the candidate of its own epoch in confirm and then acts as a failed check does
(``a_pilot_reject_own``, ``a_pilot_reject_acts``, ``a_pilot_verdict_judged``), that an entry
written for an erased header keeps the previous mode, and that the fine stage holds no unique-word measurement in
the clock after its start, that the answer of a backup's measurement comes once per switch and only after
its coarse load (``a_shd_once_per_switch``), that no main-path header enters the first step while the stage
waits for it or takes it, and that its results move neither the loop nor a segment entry
(``a_fine_wait_no_main``, ``a_shd_out_of_loop``, ``a_shd_out_of_segments``), that the last complete pilot
block of a frame reaches the fine stage only when the first step and the pair references are in place
(``a_fine_last_block_settled``), that the count of the landing step of the second step fits its 10 bits
(``a_fine_land_count``), that the half-word pull-in takes only a unique word that closed after the last
coarse load (``a_pull_in_after_load``), and that the unit is in search and takes no acquisition in the clock after it
saw ``str_input_idle``. At the output stage it checks that the data items of one entry that carry
``fsc_lock`` or ``fsc_tentative`` all have the same erased mark, in one clock and from clock to clock
(``a_erase_uniform``, ``a_erase_kept``), that they have it when the entry was written for an erased
header or at a loss of lock (``a_undecided_erased``), and that a frame taking its entry in the clock of a
loss of lock gets its descriptor pulse two clocks later (``a_desc_at_unlock_start``). The bound checker
``pkd_fsc_corr_chk`` runs in the same tests and compares, in every clock, each running energy sum of the correlator that is marked whole with the sum of
its window taken entry by entry from the history.

``fsc_seqdrop`` runs the sequencer alone on frames 5 to 10 with frames 7 and 9 marked dropped, a skip on
the last symbol of frame 6 (carried by the first item of dropped frame 7) and one on the last symbol of
frame 7 (carried by the first item of frame 8). The output must equal the NumPy reference, with frames
5, 6, 8 and 10 and the three expected placeholders. ``fsc_desc`` checks the demapper side of the descriptor rules and is described with the demapper.

``fsc_seq_lock`` runs the unit in front of the sequencer, the engine and post-processing (the sequencer
bench with its frame sync option), from reset on 512-symbol frames with ``HDR_REP`` 3, pilot blocks of 8
every 100 data symbols, a header mode that numbers the frames, QPSK data at 30 dB and the reset frame sync
settings. The input stops 200 symbols into the last frame and the input-idle flag completes it. The
harness stands in for the demapper's frame ends, and the register block's commit stage
(``pkd_regs_commit``) counts the frames in flight per page from the descriptor pulses, the frame ends and
the reports of frames not taken. In six scenarios, with 32-symbol and 128-symbol unique words at 0.9 T/2
items per clock (144 Mbaud), with the unique word of the frame in which lock would be declared removed at
0.9 and 0.3 items per clock, and with timing slips on and next to the first symbol of the lock frame and of
later frames (a skip of position 0 of the lock frame, an insert that repeats it, a skip of a frame's last
symbol, skips of the symbols before and after a frame start, a skip and an insert on the two items after a
frame start), it checks that the first frame out is the frame in which lock is declared (frame 2 of the
acquisition, or frame 2 of the second acquisition after the removed word), that every frame out is whole,
of its own sent frame and in order, with no erased data symbol outside the windows of a slip repair, that
a given-up tentative frame is reported as not taken once and never reaches the output, that no
descriptor entry is held at the end, and that both page counts are 0 at the end, so that two FRAME commits
requested then, the second after the page flip of the first, both apply.

``fsc_false_cand`` and ``fsc_epoch_pos`` use the frame format of ``fsc_seq_lock`` (pilot blocks every
200 data symbols with the 128-symbol unique word, so that a false run fits between two blocks), and
``fsc_insert_last`` 512-symbol frames with 32- and 64-symbol unique words and 8 pilot symbols every 100
data symbols. All three run at 40 dB, with ``CONFIRM_N`` and ``UW_LEN`` loaded anew at the reset before each segment and
the items packed at the rate of 2.18 to 2.72 ADC samples per symbol. The harness also stands in for the
sequencer here and reports a given-up tentative frame as not taken 4 clocks after ``fsc_tentative``
falls.

* ``fsc_false_cand`` locks, then erases 2,000 symbols up to 4 symbols, half a word or a whole word into
  a unique word, and sends one or two false candidates in the data of that frame: a unique word's length
  of one QPSK point times the pattern. Its cases ``uw32``, ``uw64`` and ``uw128`` each run ``CONFIRM_N``
  1, 2 and 3. The generator checks with the model's correlator rule that every clean unique word and
  every false run is accepted with a margin of 25%, and that no other window in search or confirm comes
  within 10% of the threshold, and draws the data again otherwise. The check requires lock at the unique
  word of frame ``CONFIRM_N`` after the first clean unique word, the frame tentative from its start
  (at ``CONFIRM_N`` 1 not tentative when it starts less than 16 clocks after the check window of the
  last false run rejected at its check, as the frame sync interface states), one
  ``fsc_evt_unconfirmed`` per false run within 40 clocks of the arrival of the last symbol of one of
  the pilot blocks that its flywheel places or of its expected window one frame later, and
  exact positions and types from the acquisition on.
* ``fsc_epoch_pos`` applies the same checks, the rejections first, to a false run at data symbols 10 to 41
  of a frame whose unique word has its first 16 symbols erased, with ``CONFIRM_N`` 1 to 3. The flywheel
  that the run places starts its frames 23 symbols after the end of every later unique word, so the
  acquisition on the next clean word meets that frame end while it confirms.
* ``fsc_insert_last`` puts one slip in each of 12 frames in lock, an insert after or a skip over the last
  position of the unique word, of the header or of a pilot block, in QPSK, 8PSK and 16APSK frames, in
  three segments (32-symbol unique word at 2.72 and 2.18 samples per symbol, 64-symbol at 2.42). It
  requires one carrier verdict per unique word and pilot block in frame order with none failed, one
  closed segment entry per frame with every bound judged and passed, no data item tagged by the unit,
  each data item reading its own frame's mode, and exact positions, types and slip codes, an inserted
  item taking the type of the position it repeats. Each segment ends with one frame more than the test
  checks, so that the reset before the next segment comes after the verdict of the last checked pilot
  block.

The same ``fsc_fine`` stimulus was also run once by hand on the large build with ``FINE_EN`` 0, outside
``make test``. There 18 of the 24 runs at 10 dB exceeded the 30-degree bound, with loop frequency errors up
to 0.49 turn per pilot period, which is the failure the fine stage removes.
