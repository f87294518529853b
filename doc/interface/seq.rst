Inference sequencer (``seq``, block ``0x0C00``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The window geometry and fallback settings are in the SEQ group and take effect only while the sequencer is
idle. The primary bank and the fallback enable are control bits, because a bank swap must be possible in
service. Both banks' networks must have ``K1`` inputs and ``STEP`` outputs in their first and last layers.
Bits that are not listed read as zero.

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
     - 3:0
     - ``QSHIFT``
     - 8
     - RW
     - SEQ
     - Right shift from the 16-bit T/2 sample to INT8, round half to even, saturating.
   * - ``0x000``
     - 7:4
     - ``SLIP_ERASE``
     - 2
     - RW
     - SEQ
     - Symbols erased on each side of a repaired slip.
   * - ``0x000``
     - 12:8
     - ``BATCH``
     - 0
     - RW
     - SEQ
     - Windows per batch, 1 to ``COLS``, 0 for ``COLS``.
   * - ``0x000``
     - 23:16
     - ``ERASE_REACH``
     - 255
     - RW
     - SEQ
     - An output symbol is erased when a tagged input of its window lies within this many T/2 samples
       of the symbol's on-time sample. 128 and above erase every symbol of a window with a tagged input.
   * - ``0x000``
     - 31:24
     - ``DIST_LAG``
     - 48
     - RW
     - SEQ
     - Windows between a window and the window whose distance report its fallback decision uses. It must
       be larger than the batch size (SEQ code 8).
   * - ``0x004``
     - 6:0
     - ``K1``
     - 48
     - RW
     - SEQ
     - T/2 inputs per window, a multiple of 4, 4 to 64.
   * - ``0x004``
     - 13:8
     - ``LEAD``
     - 8
     - RW
     - SEQ
     - T/2 samples of a window before its first output symbol, a multiple of 4.
   * - ``0x004``
     - 21:16
     - ``STEP``
     - 16
     - RW
     - SEQ
     - Window step in symbols, even, 2 to 32. It must equal the last layer's output count of both banks.
   * - ``0x008``
     - 15:0
     - ``PWR_LO``
     - ``0x0100``
     - RW
     - SEQ
     - Lower end of the trained input power range, per input sample (I squared plus Q squared, INT8).
   * - ``0x008``
     - 31:16
     - ``PWR_HI``
     - ``0x4000``
     - RW
     - SEQ
     - Upper end of the input power range.
   * - ``0x00C``
     - 7:0
     - ``HYST_ENTER``
     - 4
     - RW
     - SEQ
     - Windows out of range in a row that enter fallback, at least 1 (SEQ code 7).
   * - ``0x00C``
     - 15:8
     - ``HYST_EXIT``
     - 4
     - RW
     - SEQ
     - Windows in range in a row that return from fallback, at least 1 (SEQ code 7).
   * - ``0x00C``
     - 31:16
     - ``FILL_MARK``
     - 768
     - RW
     - SEQ
     - Window-store fill in T/2 samples (as in ``FILL``) above which a mixed batch runs on the fallback
       bank alone.
   * - ``0x010``
     - 15:0
     - ``DIST_LO0``
     - 0
     - RW
     - SEQ
     - Lower end of the decision-distance range for windows of bank 0, per symbol, in the demapper's
       distance units.
   * - ``0x010``
     - 31:16
     - ``DIST_HI0``
     - ``0xFFFF``
     - RW
     - SEQ
     - Upper end for bank 0.
   * - ``0x014``
     - 15:0
     - ``DIST_LO1``
     - 0
     - RW
     - SEQ
     - Lower end for bank 1.
   * - ``0x014``
     - 31:16
     - ``DIST_HI1``
     - ``0xFFFF``
     - RW
     - SEQ
     - Upper end for bank 1.
   * - ``0x100``
     - 0
     - ``PRIMARY``
     - 0
     - RW
     - direct
     - Primary bank. A write that names another bank than ``PRIMARY_NOW`` is a swap request, see `Primary
       swap`_. The field reads back the last value written.
   * - ``0x100``
     - 1
     - ``FB_EN``
     - 1
     - RW
     - direct
     - Allow fallback to the other bank. While 0, every window is assigned in state NEURAL.
   * - ``0x180``
     - 0
     - ``IDLE``
     - 1
     - RO
     - 
     - The sequencer is idle (not locked, no window in flight). A window is in flight until its last
       beat has left the output buffer for the demapper. It reads 1 after reset.
   * - ``0x180``
     - 1
     - ``FALLBACK``
     - 0
     - RO
     - 
     - The hysteresis state is FALLBACK, as left by the last window assigned.
   * - ``0x180``
     - 3:2
     - ``LOAD_HOLD``
     - 0
     - RO
     - 
     - Banks that receive no new window because a load is requested.
   * - ``0x180``
     - 4
     - ``PRIMARY_NOW``
     - 0
     - RO
     - 
     - The primary bank in use, which the next window to be assigned takes as its primary.
   * - ``0x180``
     - 31:16
     - ``FILL``
     - 0
     - RO
     - 
     - Window-store fill in T/2 samples, counted in whole segments from the oldest segment a waiting
       window still reads. The lead of the first windows of a lock episode reaches before its first
       segment, and those places hold no samples and are not counted, so ``FILL`` reads 0 while the
       sequencer is idle. Dropped segments of waiting windows are counted too, so under overflow
       ``FILL`` can read above the store size.
   * - ``0x184``
     - 31:0
     - ``WINDOWS``
     - 0
     - RO
     - 
     - Windows issued in first-layer jobs, modulo 2 to the 32.

Lock episodes and frames
~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer takes the stream in lock episodes. While it is idle, it waits for a frame start that
arrives with ``fsc_lock`` high, or with ``fsc_tentative`` high (the frame in which frame sync can declare
lock, see Frame lock and the first frame in the frame sync section), and the episode starts there. From
then on it keeps every frame until lock falls, completes the frame in progress with erased symbols, and
becomes idle again once every window has left. Items with slip code 3 are discarded in every state.

A frame start is the first on-time item of a frame on the T/2 stream. The frame unit moves its position
by a step of 1 for each on-time item, 2 for a skip and 0 for an insert, so the first item of a frame is
the one whose position lies below its step. The sequencer finds every frame start by this rule, whatever
slips fall on or next to it and in whichever lane of a clock it arrives.

.. list-table::
   :header-rows: 1

   * - Slip code of the on-time item
     - Step
     - Frame start at
   * - 0 (none)
     - 1
     - position 0
   * - 1 (skip)
     - 2
     - position 0 or 1
   * - 2 (insert)
     - 0
     - never, an inserted item repeats the position of the item before it
   * - 3 (dropped frame)
     - unknown
     - never, the item is discarded

A skip at position 1 means that the frame's own position 0 was skipped. An episode that starts there
begins with an erased placeholder at position 0 and then takes the symbol at position 1. A skip at
position 0 means that the last symbol of the frame before was skipped, and an episode that starts there
takes the symbol at position 0 with no placeholder. Two frame starts are a whole frame apart. Inside an
episode the sequencer counts the frame positions itself and repairs the slips as the design section
gives, so a frame that starts with a slip keeps exactly ``FRAME_LEN`` symbols.

An episode that starts on a tentative frame is itself tentative until ``fsc_tentative`` falls. The
sequencer repairs, quantizes and stores the frame's symbols as usual, but it assigns no window to a batch,
so no window runs, no counter or fallback state changes and nothing reaches the LLR port.

* When ``fsc_lock`` rises as ``fsc_tentative`` falls, lock has been declared in the frame, and the
  episode goes on as one that started in lock. The windows that waited are assigned from the fourth clock after
  ``fsc_lock`` rises on the T/2 stream, at most one per clock, so while lock is not yet declared the
  chain latency of window assignment does not hold for them.
* When both are low, the frame has been given up. The sequencer abandons the episode whole, with no
  placeholder and no LLR beat, reports the frame as not taken four clocks after ``fsc_tentative`` falls
  on the T/2 stream, and is idle again (``seq_idle``) from the third clock after the report, or later
  when the last beats of the episode before are still leaving the output buffer.

A frame that starts in lock or tentatively while the sequencer is not waiting in this way is not taken,
and none of its symbols reaches the LLR port. This happens to frames that start while an episode drains
after a loss of lock, around a SEQ commit (`SEQ commit and frame starts`_) and while a memory-sourced run
is active. Inside an episode a frame is not taken, and is dropped whole, when the record queues have no
room for it (`Window rate and overflow`_). The sequencer reports every frame that it does not take, except
a dropped frame (slip code 3), four clocks after the frame start arrives on the T/2 stream, and except a
frame abandoned at a SEQ commit, which is reported as the table below gives. The report
(``seq_frame_untaken`` with the descriptor index ``seq_untaken_desc``) is made whatever the lock state of
the item, and the frame unit frees the entry only when the named frame holds it, as the frame unit section
states.

A frame can also end before its first symbol forms. When ``fsc_lock`` (or ``fsc_tentative`` of a
tentative frame) falls while the frame's first on-time item still waits for its midpoint (the input
stopped just after the frame start, for example), the frame ends with the lock. The sequencer reports it as
not taken four clocks after the fall,
and that item is no longer a frame start. Neither a midpoint that arrives later nor an inserted item that
repeats its position reports the frame again or starts an episode with it.

SEQ commit and frame starts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A SEQ commit and the start of a lock episode never both take effect. The register block applies a
commit in the clock after one in which ``seq_idle`` is set, and ``seq_idle`` falls only in the second clock
after an episode starts, so a commit can meet an episode that has just started. Count from clock ``c``,
the first clock in which the sequencer sees the new SEQ values (``reg_cmt_seq`` high). A frame is placed by
the clock in which the item that completes its first symbol, normally the midpoint item, is on the T/2
stream. Every frame placed from ``c - 5`` to ``c + 1`` is not taken, and nothing of it reaches the LLR
port.

.. list-table::
   :header-rows: 1

   * - First symbol of the frame completed in
     - Outcome
   * - ``c - 6`` or earlier
     - An episode that the frame starts holds ``seq_idle`` low, so the commit waits for its end.
   * - ``c - 5`` or ``c - 4``
     - The frame has started an episode. The sequencer abandons it whole, as a tentative episode that ends
       without lock, with no placeholder and no LLR beat. It reports the frame as not taken in clock
       ``c + 1`` and is idle again from the third clock after the report.
   * - ``c - 3`` to ``c + 1``
     - The frame finds the sequencer not waiting and is reported four clocks after its frame start
       arrives.
   * - ``c + 2`` or later
     - The frame can start an episode, with the new values.

This holds for a frame that starts in lock and for one that starts tentatively. A frame start that is
not taken in this way is not repeated, so the episode starts at the next frame start.

Loss of lock
~~~~~~~~~~~~

The fall of ``fsc_lock`` ends the episode by itself, whether or not items still arrive, so it works in the
same way when frame sync declares loss of lock after an input-idle timeout and no item follows. From the
fall on, the sequencer takes no further item of the episode. A tentative episode is not completed in this
way but abandoned whole, as stated above.

* Windows that are not yet in an issued first-layer job are discarded. Their symbols leave as erased
  placeholders, in order. This includes the windows of the batch that is still open at the fall, so
  their symbols leave erased even when every sample of those windows had arrived. A window whose first
  symbol had already been queued for post-processing when the fall reached the sequencer is not
  discarded and leaves as computed, so a window never leaves partly erased.
* Issued jobs finish, and their windows leave as computed.
* The rest of the open frame is filled with erased placeholders of the types of the frame layout, so the
  frame carries exactly ``FRAME_LEN`` symbols (exactly the LLR count of its mode at the LLR port) and its
  last symbol carries ``flast``. Its descriptor entry and page are released when that last beat leaves
  the LLR port, as for every frame.
* A frame whose first on-time item has arrived but has formed no symbol is reported as not taken, as
  stated above.

The sequencer is idle (``IDLE``) once every window has left the output buffer for the demapper, which
can take long while the LLR port is held back, and the next episode starts at the next
frame start in lock or tentatively. An input stop that frame sync does not declare as a loss of lock
changes nothing. The sequencer holds its state, the open frame stays open, and it continues when items return.

Bank choice and fallback
~~~~~~~~~~~~~~~~~~~~~~~~

Every window is assigned one bank when it joins a batch, and it keeps that bank until its last symbol has
left. The only exception is the fill-mark rule of `Batches and banks`_, which is applied when the batch
closes, before any job of it runs. Windows are numbered from 0 in assignment order after every flush (the
restart between two lock episodes) and every SEQ commit. One window is assigned at a time and at most one
per clock, so the assignment keeps up with the full input rate of both builds at every ``STEP``. The
engine can still fall behind, see `Window rate and overflow`_.

The decision for window ``w`` uses three facts about it.

.. list-table::
   :header-rows: 1

   * - Fact
     - Rule
   * - Held
     - The window is held when any of its ``K1`` input samples is tagged or any segment of its span was
       dropped on overflow. A sample is tagged when its ``fsc_t2_tag`` bit is set, when it belongs to a
       slip placeholder or to a symbol erased around a repaired slip (``SLIP_ERASE``), or when it lies
       before the first symbol or after the last symbol of the lock episode. A window can be held while
       none of its symbols is erased, when ``ERASE_REACH`` is below 128.
   * - Power
     - ``S`` is the sum over the window's ``K1`` INT8 inputs, as the first layer reads them, of
       ``I*I + Q*Q``. The power is in range when ``PWR_LO * K1 <= S <= PWR_HI * K1``.
   * - Distance
     - For ``w >= DIST_LAG`` the sequencer uses the demapper's report (``D``, ``n``, bank ``b``) of window
       ``w - DIST_LAG``. For ``w < DIST_LAG``, and for a report with ``n = 0``, the distance is "none".
       Otherwise it is in range when ``DIST_LOb * n <= D <= DIST_HIb * n``, with the range of the bank
       that the reported window ran on.

The demapper reports every window it finishes, in window order, including placeholders and windows of
pilots only, so window ``w - DIST_LAG`` always has a report. If that report has not yet arrived when
window ``w`` is next, the sequencer waits with the assignment of ``w``, unless a segment of ``w``'s span
was dropped. Such a window is held, so its decision reads no distance, and it is assigned without the
wait. Because the report comes from a
fixed earlier window, the decision never depends on timing. With the reset value the reference schedule
still runs at 224 cycles per two batches (``make test``, ``seq_sched``, whose bench reports each window as
it leaves the output buffer).

A window is then in one of three classes.

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
   * - held
     - The window is held.
   * - out
     - Not held, and the power is out of range or the distance is out of range.
   * - in
     - Neither of the above. A distance of "none" is neither in nor out of range, so the power alone
       decides.

The hysteresis has two states and one run count. The run count starts at 0 in NEURAL after reset and after
a SEQ commit.

.. list-table::
   :header-rows: 1

   * - State
     - Window class
     - Result
   * - NEURAL
     - out
     - The run count grows by 1. When it reaches ``HYST_ENTER`` the state becomes FALLBACK, the run count
       returns to 0, and this window already takes the fallback bank. ``FB_ENTRY`` counts and the
       ``FALLBACK`` interrupt is raised.
   * - NEURAL
     - in
     - The run count returns to 0.
   * - FALLBACK
     - in
     - The run count grows by 1. When it reaches ``HYST_EXIT`` the state becomes NEURAL, the run count
       returns to 0, and this window already takes the primary bank.
   * - FALLBACK
     - out
     - The run count returns to 0.
   * - either
     - held
     - State and run count stay as they are. The window takes the bank of the current state.

With ``HYST_ENTER`` and ``HYST_EXIT`` of 1, fallback and return happen in consecutive windows. While
``FB_EN`` is 0, each window is assigned in NEURAL and the run count is held at 0, from the first window
assigned after the write. The state and the run count are kept across loss of lock, because a flush only
restarts the window numbering and the distance history.

Banks
~~~~~

The primary bank is ``PRIMARY_NOW`` and the fallback bank is the other one. A bank is usable when its
``BANK_VALID`` bit is set and no load of it is requested or running (its ``LOAD_HOLD`` bit is clear). The
desired bank of a window is the fallback bank in FALLBACK and the primary bank in NEURAL.

.. list-table::
   :header-rows: 1

   * - Desired bank
     - Other bank
     - Window
   * - usable
     - any
     - Takes the desired bank.
   * - not usable
     - usable
     - Takes the other bank and is counted in ``FB_REDIRECT``.
   * - not usable
     - not usable
     - Has no bank. It bypasses the engine as an erased placeholder (every output symbol erased, in
       order) and is counted in ``NO_BANK``. Its symbols carry the desired bank as their bank tag.

No job ever reads a bank that is invalid, or one whose load is requested or running, on behalf of a
window assigned after the request. A load starts only once no batch uses the bank, as stated in the
scratchpad section.

From the clock of the request no window takes the requested bank, and the bank is free (``seq_bank_free``)
once each batch slot has closed four batches, so at most nine batches run jobs during the wait: four in
each slot and a fifth in the slot that closes its fourth first. With ``S`` the steps of one batch, the sum
of ``K`` over the layers of the network (of both networks when both banks are valid at the request, since
a batch can then be mixed), the engine takes at most ``9 * S`` steps during a wait.

In clocks, a layer also costs the time that its batch slot waits after the layer's last step before the
slot can step again. That wait ``R`` is 13 clocks for a hidden layer, because the next layer reads the
hidden buffer 14 clocks after the last step, or ``N`` clocks when ``N`` is larger, because the engine
spaces the last steps of two jobs by the rows of the first. For the last layer of a network it is
``N + 16`` clocks, the write of the last row and the start of the slot's next batch. With a backlog the
two slots alternate job by job, so during one slot's wait the other slot runs its own job of the same
layer, and two batches spend ``K + max(K, R)`` clocks on the layer. Each layer therefore counts as

.. code-block:: text

   E = K + ceil(max(0, R - K) / 2)

clock steps, and with ``S_E`` the sum of ``E`` over the same layers as ``S``, the wait ends within

.. code-block:: text

   W = 9 * S_E + N_L + 14 clocks

when there is no output stall and windows arrive as fast as the batches are taken. ``N_L`` is the largest
row count of the last layers, and 14 clocks cover the drain, the write of the last row and the registered
free flag. In the reference network every layer has ``K >= R`` (``R`` is 32, 32 and 32 against ``K`` of
48, 32 and 32, and 32 against 48 for the one-layer fallback), so ``S_E`` equals ``S``. ``W`` is then 1,038
clocks for the reference network alone (``S`` 112, ``N_L`` 16), and 1,470 clocks for the reference pair
with the one-layer fallback (``S`` 160). A network of 4 inputs, one hidden output and 2 outputs has
``E`` of 9 and 10 for its two layers, so with it in both banks ``S_E`` is 38 (``S`` is 10) and ``W`` is
358 clocks. Each
clock of a wait in which the engine takes no step, because it waits for windows or for a free
output-buffer slot, lengthens the wait by one clock.

Primary swap
~~~~~~~~~~~~

A write of the control word whose ``PRIMARY`` differs from ``PRIMARY_NOW`` is a swap request. It is
accepted when the named bank is usable in the clock of the write, and ``PRIMARY_NOW`` then changes, so the
next window to be assigned takes the new primary. It is refused when the named bank is invalid or under
load. ``PRIMARY_NOW`` then stays as it was, ``SWAP_REFUSED`` counts and the ``SWAP_REFUSED`` interrupt is
raised. A write
whose ``PRIMARY`` equals ``PRIMARY_NOW`` is no swap and is never refused. ``FB_EN`` takes the written value
in either case, and the control word reads back what was written.

Windows that were assigned before the swap keep their banks, also when their batch is stalled by LLR
backpressure, because a window's bank is fixed at assignment. A SEQ commit does not change
``PRIMARY_NOW``.

For a swap write that issues in clock ``t``, every window assigned in clock ``t + 4`` or later takes the
new primary, and every window assigned up to clock ``t + 3`` the old one. The swap therefore follows the
assignment, not the arrival of a window's samples. A window is assigned once it is ready (see the chain
latency section), and while the engine keeps up that follows the ADC sample of the last midpoint item of
segment ``w + b`` (``b`` segments after its own) by the latency that the chain latency table gives. Windows
whose samples all reached the ADC before the write can still take the new bank, and over an input pause
or an engine backlog the windows that have not been assigned take the bank in force when they are.

Batches and banks
~~~~~~~~~~~~~~~~~

A batch closes when it holds ``BATCH`` windows (``COLS`` when ``BATCH`` is 0), or with the windows that
are left at the end of a lock episode. It is issued at its close. The windows of a batch that have a bank
decide which networks run.

.. list-table::
   :header-rows: 1

   * - Banks of the batch's windows
     - Jobs
   * - one bank
     - That bank's network.
   * - both banks
     - Mixed batch. Both networks run, and each window's output symbols come from the network of its own
       bank. Windows keep their order and no window is split.
   * - none (every window without a bank)
     - No job. The windows leave in order as erased placeholders.

A mixed batch costs both networks in the engine. With the reference pair (three layers of 48, 32 and 32
steps in one bank, one layer of 48 steps in the other) that is 112 + 48 cycles per batch, against 112 for
a batch on the neural bank alone. When a mixed batch is issued while ``FILL`` is above ``FILL_MARK``, every
window of it that has a bank takes the fallback bank, that is the bank other than ``PRIMARY_NOW`` at the
assignment of the batch's last window, and the batch runs that network alone. Its symbols carry that bank
as their tag, and the batch is counted in ``MIXED_FB``.

Window rate and overflow
~~~~~~~~~~~~~~~~~~~~~~~~

Every window geometry that the commit rules accept is accepted, also one whose windows arrive faster than
the schedule can serve them. You can tell in advance whether a geometry overflows by comparing two rates
in windows per clock.

The input asks for ``D = R / (2 * STEP)`` windows per clock, where ``R`` is the T/2 sample rate in samples
per clock (twice the symbol rate divided by 320 MHz, at most ``LANES``).

The alternating schedule of the two batch slots gives ``C = min(COLS / Te, 2 * COLS / To)`` windows per
clock, with the sums taken over the layers ``l`` of the batch's network (of both networks for a mixed
batch), ``K1`` the inputs of the first layer and ``L`` the last layer.

.. code-block:: text

   Te = max( sum over l of max(K_l, N_(l-1)),  K1 + COLS / 4 )
   To = K_L + N_L + 15 + COLS * STEP / LANES

``Te`` is the engine time of one batch (each job of ``K`` steps, and no shorter than the drain of the
layer before it) or the tile fetch of its first layer, whichever is longer. ``To`` is the time an output
buffer slot is held by one batch, from its last-layer job to the last symbol read, and two slots alternate.
With the reference network ``Te`` is 112 clocks and ``To`` 127 in the large build, so ``C`` is 0.143
windows (2.29 symbols) per clock against a ``D`` of 0.117 at 600 Mbaud. The distance rule adds a third
limit. Window ``w`` is assigned only once the report of window ``w - DIST_LAG`` has arrived, so at most
``DIST_LAG`` windows lie between the assignment and the demapper's report. At ``STEP`` 2 in the large
build with the reset ``DIST_LAG`` of 48 this holds a one-layer network of 8 inputs to one batch per 24
clocks, 0.67 windows per clock, where ``C`` gives 0.97 (``make test``, ``seq_stream`` step2 and
``seq_step2``).

When ``D`` exceeds the rate that the schedule gives, the backlog grows until the window store is full.
The store then drops input at segment granularity, as on output backpressure. Every window whose span
touches a dropped segment leaves as erased placeholders, ``OVERFLOW_SEG`` counts every dropped segment, and
every frame keeps its symbol count and its order. Such a window runs no engine job and takes no bank (it
is not counted in ``NO_BANK``), so the engine serves only windows with stored input, and the store
drains at the output rate through the windows that it erases. At ``STEP`` 2 and the full input rate this
happens in both builds with a one-layer network of 8 or 24 inputs (``D`` of 1 and 0.25 windows per clock
against 0.67 and 0.24 in the large and small builds).

The same holds for an output stall of any length. The windows that wait are kept in two record queues
(the tag queue and the metric queue of the bank choice), each of 1,024 entries in the large build and 256
in the small one, and one entry holds a run of equal window records. A frame takes entries where the
symbol types of its windows change, and a window with tagged samples can take one more. The sequencer
keeps both queues from overflowing, for every frame layout and stall, with three rules.

* A frame is taken at its first symbol only when fewer than 16 frames are in flight (taken and not yet
  past post-processing) and its budget ``B`` fits. It fits when the entries in the tag queue, the entries
  still reserved for the frames taken before it and ``B`` together are at most the queue size less 8.
  ``B`` is then reserved until the frame's last window is recorded.
* Otherwise the frame is dropped whole. It is reported as not taken, as in `Lock episodes and frames`_,
  four clocks after its first on-time item, and counted in ``FRAME_DROP``, and ``OVERFLOW`` is raised.
  Its items are discarded up to the next frame start on the stream, where the rule is
  applied again. The frames before and after it are whole, and the episode goes on.
* While the tag queue's entries and reservations together, or the metric queue's entries, are at the
  queue size less 8 or more, every recorded window is folded into a void run. It runs no job, takes no
  bank and leaves with every symbol erased, as a window of a dropped segment does.

The budget of a frame bounds its entries from the frame layout that is active at its start:

.. code-block:: text

   B   = min(4 * Pb + 7, FRAME_LEN >> floor(log2(STEP)))
   Pb  = min((FRAME_LEN + PILOT_LEN) >> floor(log2(PILOT_SPACING + PILOT_LEN)), 6 * COLS)

with ``Pb`` = 0 when ``PILOT_LEN`` is 0. A frame of ``P`` pilot blocks takes at most ``4 * P + 7``
entries for the type changes of its windows and never more than one entry per window, and the commit
rules keep ``P`` at or below ``6 * COLS`` (96 large, 24 small, FRAME code 8). With the reset frame layout
at ``STEP`` 16, ``B`` is 23 and a frame takes at most 19 entries, so the large build keeps the 16 frames
that the frame unit holds in flight for a stall of any length. The small build keeps at least 10 of them
(202 entries after two budgets, at 19 a frame) and drops the later ones whole. With the densest pilots
that the commit rules allow in the small build (``PILOT_SPACING`` 10, ``PILOT_LEN`` 1 and ``FRAME_LEN``
256 at ``STEP`` 16), ``B`` is 16, one entry per window (``make test``, ``seq_dense``). Window numbering
also bounds the frame length at ``1,900 * STEP`` (FRAME and SEQ code 5).

Fallback counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Counter or interrupt
     - Counted or raised
   * - ``FB_WINDOW`` counter
     - Once per window that runs on a bank other than the ``PRIMARY_NOW`` of its assignment, including
       windows forced by the fill-mark rule, when its batch is issued. Windows without a bank are not
       counted.
   * - ``FB_ENTRY`` counter, ``FALLBACK`` interrupt
     - Once per change from NEURAL to FALLBACK.
   * - ``FB_REDIRECT`` counter
     - Once per window that takes the other bank because its desired bank is not usable.
   * - ``NO_BANK`` counter
     - Once per window assigned with no usable bank.
   * - ``MIXED_FB`` counter
     - Once per mixed batch that runs on the fallback bank alone.
   * - ``SWAP_REFUSED`` counter and interrupt
     - Once per refused swap request.
