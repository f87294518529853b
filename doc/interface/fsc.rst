Frame sync and carrier (``fsc``, block ``0x0A00``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The frame sync unit is configured in the FRAME group, so a change of the frame layout, the unique word or
the carrier loop takes effect at a frame start, or at once while frame sync is not locked. A FRAME commit
that changes the frame layout (``UW_PAT0`` to ``UW_PAT3``, ``UW_LEN``, ``HDR_REP``, ``FRAME_LEN``,
``PILOT_LEN`` or ``PILOT_SPACING``) while the unit is searching or confirming also restarts the search,
because a candidate found under the old layout means nothing under the new one. Other FRAME commits, for
example of a new demapper page, leave a candidate in place. The frame's modulation comes from the mode table in
the frame-level page of the ``dmap`` block. Bits that are not listed read as zero.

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
     - 31:0
     - ``UW_PAT0``
     - ``0xF3C2A64B``
     - RW
     - FRAME
     - Unique-word pattern bits 31 to 0. Bit ``k`` of the 128-bit pattern is symbol ``k``, 1 sent as -1.
   * - ``0x004``
     - 31:0
     - ``UW_PAT1``
     - ``0x1EE69D58``
     - RW
     - FRAME
     - Pattern bits 63 to 32.
   * - ``0x008``
     - 31:0
     - ``UW_PAT2``
     - 0
     - RW
     - FRAME
     - Pattern bits 95 to 64.
   * - ``0x00C``
     - 31:0
     - ``UW_PAT3``
     - 0
     - RW
     - FRAME
     - Pattern bits 127 to 96.
   * - ``0x010``
     - 7:0
     - ``UW_LEN``
     - 64
     - RW
     - FRAME
     - Unique-word length in symbols, 32 to 128.
   * - ``0x010``
     - 11:8
     - ``HDR_REP``
     - 3
     - RW
     - FRAME
     - Repeats of each mode bit in the header, odd, 1 to 15.
   * - ``0x010``
     - 15:12
     - ``CONFIRM_N``
     - 2
     - RW
     - FRAME
     - Frames after the first detection in which the unique word must be found again before lock, 1 to 15.
   * - ``0x010``
     - 19:16
     - ``MISS_N``
     - 3
     - RW
     - FRAME
     - Missed unique words in a row that declare loss of lock, 1 to 15.
   * - ``0x010``
     - 24
     - ``FREQ_EN``
     - 1
     - RW
     - FRAME
     - Load the coarse frequency estimate of the unique-word peak into the carrier loop at acquisition. When 0 the loop starts from zero frequency.
   * - ``0x010``
     - 25
     - ``FINE_EN``
     - 1
     - RW
     - FRAME
     - Run the fine frequency stage between acquisition and tracking. When 0 the half-word pull-in and the pilot loop start at acquisition, and the pull-in skips a unique word with a symbol derotated before the last coarse load (the word after a late switch).
   * - ``0x010``
     - 27:26
     - ``FINE_UW``
     - 0
     - RW
     - FRAME
     - Frames averaged in the first fine step, 2 to the ``FINE_UW``.
   * - ``0x010``
     - 29:28
     - ``FINE_PILOT``
     - 1
     - RW
     - FRAME
     - Pilot block pairs averaged in the second fine step, 2 to the ``FINE_PILOT``. A frame with fewer
       complete pilot blocks completes the step with the pairs it has (Fine frequency, below).
   * - ``0x010``
     - 30
     - ``REF_HOLD``
     - 0
     - RW
     - FRAME
     - Hold the front end's DC and IQ loops over the reference symbols in lock (front-end loop hold, below).
   * - ``0x014``
     - 15:0
     - ``FRAME_LEN``
     - 2048
     - RW
     - FRAME
     - Frame length in symbols, at least 256, a multiple of the window step.
   * - ``0x014``
     - 23:16
     - ``PILOT_LEN``
     - 16
     - RW
     - FRAME
     - Pilot symbols per block, 0 for none.
   * - ``0x014``
     - 31:24
     - ``REF_GUARD``
     - 8
     - RW
     - FRAME
     - Symbols held on either side of the unique word and header and of every pilot block.
   * - ``0x018``
     - 15:0
     - ``PILOT_SPACING``
     - 512
     - RW
     - FRAME
     - Data symbols between pilot blocks. The unit needs at least 8 when ``PILOT_LEN`` is not 0.
   * - ``0x01C``
     - 15:0
     - ``ACCEPT_FRAC``
     - ``0x4000``
     - RW
     - FRAME
     - Peak acceptance fraction, unsigned with 16 fraction bits, of the squared window energy.
   * - ``0x01C``
     - 19:16
     - ``CORR_SHIFT``
     - 7
     - RW
     - FRAME
     - Right shift from the 16-bit T/2 sample to the 8-bit correlator symbol.
   * - ``0x01C``
     - 31:20
     - ``REF_LEAD``
     - 0
     - RW
     - FRAME
     - Not used. The loop hold is timed from the symbol stream (front-end loop hold, below).
   * - ``0x020``
     - 15:0
     - ``CAR_KP``
     - ``0x6000``
     - RW
     - FRAME
     - Carrier loop phase gain per block, unsigned with 16 fraction bits.
   * - ``0x020``
     - 31:16
     - ``CAR_KI``
     - ``0x1000``
     - RW
     - FRAME
     - Carrier loop frequency gain per block, in 2 to the minus 24 turn per symbol per turn of phase error.
   * - ``0x024``
     - 15:0
     - ``SLIP_THRESH``
     - ``0x2000``
     - RW
     - FRAME
     - Block phase error, in units of 1/65536 turn, beyond which a cycle slip is reported in lock. The loop then takes the whole error as a phase step and leaves its frequency alone.
   * - ``0x024``
     - 19:16
     - ``SNR_AVG``
     - 6
     - RW
     - FRAME
     - Pilots and pilot pairs per signal and noise estimate, 2 to the ``SNR_AVG``. Values below 2 act as 2 and above 12 as 12.
   * - ``0x024``
     - 23:20
     - ``FLL_SHIFT``
     - 1
     - RW
     - FRAME
     - Frequency pull-in gain before lock, 2 to the minus ``FLL_SHIFT``.
   * - ``0x024``
     - 27:24
     - ``NVAR_SHIFT``
     - 8
     - RW
     - FRAME
     - Right shift from the 16-bit T/2 sample to INT8 for the pilot power estimates. Program it equal to the sequencer's ``QSHIFT``.
   * - ``0x028``
     - 15:0
     - ``SEG_THRESH``
     - ``0x0C00``
     - RW
     - FRAME
     - Phase error of a pilot block or unique word, in units of 1/65536 turn, beyond which the data on both sides of it are erased (carrier check of the data segments, below).
   * - ``0x100``
     - 0
     - ``RELOCK``
     - 0
     - RW
     - direct
     - A write with this bit set drops lock and restarts the search.
   * - ``0x100``
     - 1
     - ``CAR_HOLD``
     - 0
     - RW
     - direct
     - Hold the carrier loop state. The rotator keeps turning at the held frequency.
   * - ``0x180``
     - 1:0
     - ``STATE``
     - 0
     - RO
     - 
     - Frame sync state: 0 search, 1 confirm, 2 lock.
   * - ``0x180``
     - 2
     - ``FINE``
     - 0
     - RO
     - 
     - The fine frequency stage is running.
   * - ``0x180``
     - 3
     - ``SEG_OFF``
     - 0
     - RO
     - 
     - The carrier check of the data segments is off for the committed pilot layout.
   * - ``0x180``
     - 7:4
     - ``MODE``
     - 0
     - RO
     - 
     - Mode of the last header decided.
   * - ``0x180``
     - 31:16
     - ``FRAME_NUM``
     - 0
     - RO
     - 
     - Number of the frame the flywheel is in, modulo 65536.
   * - ``0x184``
     - 31:0
     - ``FREQ``
     - 0
     - RO
     - 
     - Carrier frequency, two's complement, in turns per symbol times 2 to the 32.
   * - ``0x188``
     - 15:0
     - ``PHASE_ERR``
     - 0
     - RO
     - 
     - Phase error of the last block that updated the loop, two's complement, 1/65536 turn.
   * - ``0x18C``
     - 15:0
     - ``SIG_POW``
     - 0
     - RO
     - 
     - Pilot signal power of the last estimate, INT8 squared (see ``NVAR_SHIFT``).
   * - ``0x18C``
     - 31:16
     - ``NOISE_POW``
     - 0
     - RO
     - 
     - Pilot noise power per complex symbol of the last estimate, INT8 squared, saturating at 65535.

The status words are sampled as any status word is. ``SIG_POW`` is updated after every ``2^SNR_AVG``
pilots and ``NOISE_POW`` after every ``2^SNR_AVG`` pairs of consecutive pilots, and the pilot SNR is
``10 log10(SIG_POW / NOISE_POW)`` dB. Both come from the derotated on-time pilot samples quantized as the
sequencer quantizes them, so ``NOISE_POW`` is in the units of the demapper's noise variance when
``NVAR_SHIFT`` equals ``QSHIFT``.

Frame lock and the first frame
""""""""""""""""""""""""""""""

Lock needs the unique word found in search again at the same place in ``CONFIRM_N`` more frames (Lock
rules in the frame sync design). It is declared at the unique word of frame ``CONFIRM_N`` of the
acquisition, counting the frame of the acquisition as frame 0, and that frame already reaches the
demapper, because it is taken from its start as a tentative frame. While the unit confirms and one more
accepted unique word will declare lock, the frame that the flywheel starts next is tentative, provided that
its descriptor entry is free. It takes its descriptor entry and its entry of the segment check table at its
start, as a frame in lock does, and its items leave the unit marked tentative, with ``fsc_lock`` low, until
its unique word has been judged.

* When the word is accepted and lock is declared, the items that follow carry ``fsc_lock``, and the frame
  is in every respect a frame that started in lock. The sequencer keeps the lock episode that it began at
  the frame start, and the frame gets its descriptor pulse at its header decision.
* When the word is not accepted, when the unit returns to search before it is judged (``RELOCK``, the
  input-idle flag, a fall of ``str_lock`` or a FRAME commit that changes the layout), or when a FRAME
  commit has raised ``CONFIRM_N`` so that the word does not declare lock, the frame is given up. Its
  segment entry is closed, the sequencer discards everything that it took of the frame and reports the
  frame as not taken, and none of its symbols reaches the LLR port.

A frame whose descriptor entry is still held when it starts is not tentative, and neither is a frame
that starts in confirm before a FRAME commit lowers ``CONFIRM_N`` so that its unique word declares lock.
Such a frame does not reach the demapper, and the first frame that starts in lock is the next one.

While the unit confirms a candidate, it keeps searching. Accepted windows at other positions with none of
their symbols erased, each at least 4 symbols past the last accepted window, are held as backup
candidates, up to four, and a passed check, lock or a return to search discards them. When the
candidate is rejected, ``fsc_evt_unconfirmed`` pulses and the oldest backup becomes the acquisition at
once, with its own frame as frame 0 (Backup candidates in the frame sync design). ``STATE`` stays at
confirm, and ``FRAME_NUM`` advances as at any acquisition, by 2 when the backup's next frame has already
begun. The unit returns to search only when no backup is held.

When a rejection meets another event in one clock, the outcome is as follows.

* ``RELOCK``, the input-idle flag, a registered fall of ``str_lock`` or, in confirm, a FRAME commit
  that changes the layout: search wins. ``fsc_evt_unconfirmed`` does not pulse, no backup is taken, and
  the queue is emptied. A head request or a switch request for a later clock is not made, so the
  correlator's first request in search never meets one at the CORDIC.
* A passed check and a failed pilot verdict: the candidate is rejected, and the queue, which the passed
  check would have emptied, supplies the switch.
* A full queue and a window accepted in the rejection clock: the oldest backup is taken and the window
  joins the end of the queue.

A return to search in a clock after the switch cancels nothing already asked for. The carrier loop
still loads the backup's coarse estimate (``FREQ``) when its angle returns, about 10 clocks after the
switch, unless a new acquisition has come first.

A candidate is rejected when its unique word is not accepted a frame later, or earlier, as soon as its
pilot blocks fail the pilot test. Pilot symbols are all alike, so the differential product of two
neighbouring pilot symbols, ``d_n = s_n conj(s_(n-1))`` as the correlator forms it, has the same angle
in every block whatever the carrier phase and frequency, while the products of data symbols add at
random. The test uses the pilot pairs of the flywheel of the candidate: symbols that the flywheel types as
pilots, whose on-time predecessor is a pilot of the same block, neither of them erased nor carrying a
slip. Over the pairs since the flywheel was placed, at most the first 256, the unit sums ``D = sum of
d_n`` and ``E = sum of e_n`` (the correlator's energy of the later symbol). At the last symbol of each
pilot block, once 12 pairs or more are summed, the candidate passes when ``5 |D|^2 >= 2 E^2``, that is
``|D|`` at least 0.63 ``E``, and is rejected otherwise. The verdict comes 8 clocks after the block's
last symbol reached the unit, and it is taken only while the unit confirms that same candidate. A
rejection by the pilot test is seen at the ports exactly as a rejection at the unique word, apart from
its time: the same event, the same switch to a backup or return to search, and a tentative frame of the
candidate given up. The test needs ``PILOT_LEN`` of 2 or more, and a layout with fewer than 12 pilot
pairs in a frame takes its first verdict in a later frame of the confirmation.

The estimates below are for Es/N0 of 10 dB and random QPSK data, from a NumPy simulation of the test
outside ``make test``. They hold at every carrier frequency, because the frequency only turns all pilot
products by one common angle, which the magnitude of their sum ignores.

.. list-table::
   :header-rows: 1

   * - Pairs summed
     - True candidate rejected
     - Candidate on random data passed
   * - 12
     - 2.5e-7
     - 6.5e-3
   * - 14 (``PILOT_LEN`` 8, second block)
     - 5e-8
     - 2.8e-3
   * - 15 (``PILOT_LEN`` 16, first block)
     - 5e-8
     - 1.1e-3
   * - 28 (``PILOT_LEN`` 8, fourth block)
     - below 5e-8
     - 2.5e-6 over the tests at 14, 21 and 28 pairs
   * - 30 (``PILOT_LEN`` 16, second block)
     - below 5e-8
     - 1.5e-6 over the tests at 15 and 30 pairs

Data that repeat the pilot symbol in the candidate's pilot blocks, or pilot blocks of the candidate that
overlap those of the frame or runs of equal header symbols, pass more often. A candidate whose blocks
hold half pilots and half random data still passes 28 pairs about three times in a hundred.

From clean input, the first frame delivered is therefore the frame in which lock is declared, frame
``CONFIRM_N`` of the acquisition of the first unique word that the correlator receives with none of its
symbols erased, whatever the data held before that word, as long as it held at most four false
candidates. It starts ``CONFIRM_N`` frame lengths after that word, so within ``CONFIRM_N + 1`` frame
lengths of the first clean symbol when that word is the first one to begin after it. A false candidate
that the pilot test rejects in its own frame hands over to the word a whole frame ahead of the word's
next frame. A false candidate rejected only at its unique word a frame later (it passed its pilot tests,
or the layout gives it fewer than 12 pilot pairs in that frame) hands over late when the word's next
frame starts less than about 27 clocks after the last symbol of the false candidate's check window
reached the unit. The word's window then ends fewer than about ``UW_LEN + 53`` symbols after the false
one at 2 symbols per clock, and ``UW_LEN + 12`` at 0.5, and the carrier loop derotates that frame's
unique word at the false candidate's frequency. A rejection at a pilot block hands over late only when
that block is the last of the false candidate's frame. The unit measures the next unique word and header
of its oldest backup at the backup's own coarse frequency (Backup measurement in the frame sync design),
and the fine frequency stage takes its first step from that measurement, so a late switch costs no
frame. A false candidate still costs a frame in these cases:

* A fifth false candidate before the word leaves no room for it, and the word is found again a frame
  later.
* Two false candidates before the word are both rejected late, the first handing over late to the
  second and the second to the word. The measurement serves the switch to the second candidate and
  cannot follow the word in time, so the fine stage gets no unique word from the word's next frame.
* A skip or insert carried by any symbol from the first symbol of the word's next unique word to the
  first data symbol after its header makes the measurement unusable. This includes a skip over the last
  position of the frame before, which the word's first symbol carries, and a skip over the first data
  symbol. So does a FRAME commit that changes ``FREQ_EN`` between the time the measurement starts
  following the word, once the word is the oldest backup and its coarse angle is known, and the coarse
  load of the switch, about 10 clocks after the switch.
* A late switch with a usable measurement, in a layout whose last complete pilot block ends less than
  about 46 symbols after the header at 2 symbols a clock. The first step from the measurement is in
  place after that block's result, so the second step waits for the next frame, and at ``CONFIRM_N`` 2
  the lock frame leaves wholly erased. With a first pilot block that ends less than about 24 symbols
  after the header, the measured word also forms no unique-word pair.

In the second and third cases, with ``FINE_EN`` set, the fine stage ends only in the lock frame at ``CONFIRM_N``
2, whose header is not decided, so that frame leaves wholly erased and the first clean frame is the next one.
When the word's next frame starts less than 16 clocks after the false candidate's check window
(``UW_LEN + 31`` and ``UW_LEN + 7`` symbols, or about 10 clocks after a failed pilot block), it has begun
when the word is taken and is not tentative, so at ``CONFIRM_N`` 1 the first frame delivered is the one
after the lock frame, with or without the measurement.

With the reset ``ACCEPT_FRAC`` of 0x4000 about one frame of search in ten holds a false candidate with a
32-symbol word, and about one recovery in 50 has one in the ``UW_LEN + 53`` symbols before the word. Two
false candidates in the two such spans before the word come in about one recovery in 2,500 in a layout
in which the pilot test decides nothing before the checks, and far more rarely with pilot blocks of 8 or
16 symbols, which leave about one false candidate in 4 x 10^5 to its check. With 48 symbols or more
false candidates are rarer by a factor of 40 or more. A slip in the measured span costs the frame at the
rate of timing slips over ``UW_LEN + 4*HDR_REP`` symbols, times the one recovery in 50 with a late switch.
These are estimates for random QPSK data at high Es/N0, which no test of ``make test`` measures.

Loss of lock when the input stops
"""""""""""""""""""""""""""""""""

The unit takes the input-idle flag from timing recovery (``str_input_idle``), which passes it on behind
the items of the samples that arrived before the stop (input-idle timeout in the front-end section). When
it rises, the unit returns to search in the second clock after the rise, whatever its state, and from lock
this is a loss of lock, reported on ``fsc_evt_unlock`` in that clock. ``fsc_lock`` on the item stream falls
20 clocks after the rise in both builds, whether or not items arrive, so every item that timing recovery
sent before the flag leaves with the lock it had. While the flag stays high the unit stays in search and
takes no acquisition. The descriptor of a frame whose header was not decided is written as at any loss of
lock.

The unit sends nothing more for the flush. The sequencer completes the open frame from its own count of
the frame's symbols, and items that arrive after the input resumes carry ``fsc_lock`` low until the unit
locks again, those of the tentative frame of the new acquisition marked tentative (Frame lock and the
first frame, above). A pause of the item stream with ``str_input_idle`` low changes nothing in the unit,
so the flywheel continues at the next item as if the pause had not been.

Loss of lock when timing lock falls
"""""""""""""""""""""""""""""""""""

Timing recovery marks no slip while ``str_lock`` is low, and a ``RESTART`` starts its new run at any
symbol offset from the old one, so the flywheel cannot count symbols across a fall of ``str_lock``. The
unit therefore returns to search in the second clock after every fall of ``str_lock`` (as registered at
its input), whatever its state, and from lock this is a loss of lock, reported on ``fsc_evt_unlock`` and
counted in ``FRAME_LOST`` as any loss of lock is. The items that timing recovery sends in the clock of the
fall and every later item leave with ``fsc_lock`` and ``fsc_tentative`` low, and the sequencer completes
the open frame with erased symbols as at any loss of lock. The search resumes once ``str_lock`` is high again.

Front-end loop hold
"""""""""""""""""""

The unique word, the header and the pilots are real-valued symbols. Without a carrier offset they keep a
nonzero mean and unequal I and Q power at the front end, and its blind DC and IQ loops would remove that
as an impairment (about 24% of the symbols of a frame with pilot blocks of 16 every 128 data symbols).
With ``REF_HOLD`` set, the unit therefore tells the front end which of its samples belong to these
symbols, and the DC and IQ loops take no update from them. The AGC keeps running, because the
reference symbols have the mean power of the data and so do not bias it.

The hold is timed from the symbol stream, not from a latency, so you program no lead for it. The front
end counts the samples that pass its loop stage from reset, and every unit in between keeps to that
count: decimation reports which front-end sample each of its output samples is centred on, the matched
filter keeps one output per input, and timing recovery reports the filter sample and fractional
interval of the first on-time item of each clock. From these the unit knows the front-end sample on
which each symbol is centred. It measures the number of symbols per front-end sample from the symbol
count at successive multiples of 4,096 front-end samples, and from the latest symbol it works out the
frame position ``q`` of the front-end samples that are about to reach the loop stage. It decides for
each group of ``LANES`` samples, by its group number, and the front end applies the decision when that
group arrives. Filter and timing latencies, bursts of the filter output at decimated rates and pauses of
the input therefore do not move the hold.

Let ``q`` be the position of the symbol nearest to the first sample of a group, ``G`` be ``REF_GUARD``
and ``H = UW_LEN + 4*HDR_REP``. The group is held when the unit is locked, timing recovery reports lock
(``str_lock``), because the symbol positions cannot follow unmarked slips without it, ``REF_HOLD`` is 1,
and ``q`` lies in one of these ranges:

* ``q < H + G``, the unique word and header with the guard after them;
* ``q >= FRAME_LEN - G - W``, the guard before the next unique word;
* ``s - G - W <= q < s + PILOT_LEN + G`` for the start ``s`` of a pilot block of the frame, when
  ``PILOT_LEN`` is not 0.

``W`` is ``LANES/2`` (2 in the large build and 0 in the small), so that a group whose later samples
already belong to the range is held too. A front-end sample belongs to the symbol whose centre is
nearest to it. Every front-end sample whose symbol lies within ``G`` symbols of a unique-word, header or
pilot symbol is therefore held, at every ``DEC_STAGES`` setting and every rate, and a hold starts at
most ``W`` symbols and one group early and ends at most one group late. The symbol positions follow
timing recovery, and the tests allow them an error of a quarter of a symbol at either end of a hold.
The guard must cover the pulse-shaping span, which carries part of each reference symbol into its
neighbours.

The unit needs five multiples of 4,096 front-end samples after lock to measure the rate, and holds
nothing until then. The hold is limited in clocks. A wrap of ``q`` is a fall of more than
``FRAME_LEN / 2``, and the held clocks between two wraps may not exceed half of the clocks between the
two wraps before. Beyond that nothing more is held until ``q`` wraps again, so a large guard or dense
pilots can never stop the loops for more than half of the time. The count starts at lock, and nothing
is held until ``q`` has wrapped twice in lock. Nothing is held while the unit searches or confirms, so
the loops run blind until lock, and a loss of lock or of ``str_lock`` ends the hold within two clocks
of decisions. The rate is measured again after each lock and after each change of ``DEC_STAGES``. The
front-end samples may run at most three frames ahead of the symbol the unit has last seen, which holds
for every frame of 256 symbols or more, and no group is held beyond that.

A FRAME commit that changes the layout (``FRAME_LEN``, ``UW_LEN``, ``HDR_REP``, ``PILOT_LEN`` or
``PILOT_SPACING``) or ``REF_GUARD`` in lock applies at a flywheel frame start. Decisions made before it,
for the front-end samples between the loop stage and the unit, keep the old layout, so the first samples
of the new frame, about the symbols in flight plus 16 groups, were decided by the old layout. Until a
symbol of the new frame has passed the decision pipeline, each decision repeats the one before, because
the positions of the old frame would be reduced by the new frame length. That is the first on-time item 2
clocks or more after the new fields reach the unit, then 6 clocks, so at most one symbol and 8 clocks.
After that every decision is made with the new layout, for the position that its group takes in the new
frame numbering. A hold that is active at the commit therefore goes on without a break when its group
also lies in a range of the new layout, as the unique word and header of the new frame do when the commit
changes only frame length or pilots, and ends after that time otherwise. A range of the new layout that
the decisions enter in its middle is held from there to its end. The pilot block tracker is placed again
after that time, which takes up to one clock per pilot block of the frame, and no pilot block is held
while it catches up. The clock budget and the rate measurement go on, because the commit is neither a
wrap of ``q`` nor a change of the symbol rate.

The unit test ``fsc_hold`` checks the coverage and the hold across a stretch without timing lock on a
smooth stream, ``fsc_hold_burst`` on a stream delivered in bursts, past the budget and across a FRAME
commit of a new frame length and pilot spacing during a hold, and ``top_hold`` measures it through the
whole chain at every ``DEC_STAGES`` setting in both builds.

Fine frequency
""""""""""""""

The coarse estimate of the unique-word peak comes from lag-1 differential products, so its error is too
large for a loop that sees the carrier only once per pilot period (``PILOT_SPACING + PILOT_LEN`` symbols).
An error of a whole turn per pilot period leaves every pilot block in phase while the data between the
blocks rotates. The fine stage therefore measures the frequency at increasing lags before tracking starts.
It starts at every acquisition, from reset, after ``RELOCK`` or after a loss of lock, when the coarse
estimate is loaded, and ``FINE`` is set while it runs. Its sums, counts and unique-word measurements start
from zero at that load, so nothing measured under the previous lock or the previous loop frequency is used.

1. Over ``2^FINE_UW`` frames whose unique word the correlator accepted at the expected position, the unit
   measures the angle between the unique-word sum and the header sum, the header taken with the signs of its
   decided mode bits. A frame counts only when every symbol of its unique word was derotated at the loaded
   frequency, so the frame in which the coarse estimate is loaded never counts. The lag is
   ``L_h = floor(UW_LEN/2) + 2*HDR_REP`` symbols. The angle between the two half-word sums of the same unique word
   (lag ``H``, see the carrier loop in the design document) resolves the whole turns of that angle. The mean
   angle divided by ``L_h`` is added to the frequency.
2. The second step adds up the angles of pairs of references. A block pair is two consecutive pilot
   blocks of one frame, both complete, without an erased symbol and measured after the first step took
   effect, and its angle is the angle between the two block sums (lag ``PILOT_SPACING + PILOT_LEN``).
   The unique-word pair takes the unique word whose header completed the first step, a word that counted
   for that step, and the first pilot block of its frame, complete and without an erased symbol, with
   the lag from the centre of the word to the centre of the block. The word end of the pair is the sum
   of the word's +1 symbols, because a DC offset left by the front end then enters both ends as it
   enters a pilot block, and cancels in the pair angle. A word without a usable +1 symbol forms no pair. Its angle is taken with the phases that the unit
   applied at the two centres, so the frequency step and the phase step of the word that lie between
   them do not bias it. The step completes at the block that brings the block pairs to
   ``2^FINE_PILOT``. Otherwise it completes at the last pilot block that fits whole in the frame, where
   the unique-word pair joins the block pairs of the frame, as long as at least one pair is usable. The
   sum of the pair angles divided by the sum of their lags is added to the frequency. A frame without a
   usable pair leaves the step to the next frame, whose unique word then forms the unique-word pair, and
   four frames after the first step the stage ends without the second step. With ``PILOT_LEN`` 0, or when
   the first pilot block does not fit whole in the frame, this step is skipped.
3. Tracking starts. The pilot block that completes the second step sets the phase to its own, so that the
   phase does not drift at the error of the first step until the next unique word. When the frequency of
   the second step takes effect, the phase is also moved by the step times the symbols from the centre
   of that block to the last symbol derotated at the old frequency, so that from then on the phase is
   that of the block, advanced at the new frequency from its centre. The symbols are counted on the
   flywheel, a skip as two and an insert as none, so the rule holds at every symbol rate. Both phase
   steps of that block are held over a unique word and header as any step is. When both had been
   applied before the hold of the next unique word began (the flywheel at position ``FRAME_LEN - 4`` of
   the frame before), that word was derotated with them. It is then judged by the carrier check of the
   data segments as any unique word, and it updates the loop as a unique word in tracking does, except
   that it sets the phase to its own in place of the ``CAR_KP`` step. When a step of the block was still
   held or had not yet come, the word was derotated without it, so the word leaves the loop alone and
   its phase error is not judged. When the stage ends without the second step, the first block that
   updates the loop afterwards sets the phase to its own and leaves the frequency alone.

While the stage runs, pilot blocks do not update the loop, every accepted unique word sets the phase to
its own without touching the frequency, no cycle slip is reported and the half-word pull-in is off. The
divisions use a normalizing shift and a 64-entry reciprocal table, whose error is below 1% of each
correction.

The unique word of the frame in which the search acquires has passed the carrier loop before the
acquisition, so the first header that counts is that of the next frame. The stage therefore ends within
the ``(2^FINE_UW + 1)``-th frame of the acquisition in every layout in which a pilot block fits whole in
the frame, unless erasures leave that frame without a usable pair. Lock is declared at the unique word of
frame ``CONFIRM_N`` of the acquisition, and that frame already reaches the demapper, so choose
``CONFIRM_N`` of at least ``2^FINE_UW + 1`` to have the stage end before it. The reset values
(``CONFIRM_N`` 2, ``FINE_UW`` 0) meet this.

At Es/N0 of 10 dB with a 32-symbol unique word, ``HDR_REP`` 5 and pilot blocks of 16 symbols every 400 data
symbols, the variance of the estimates puts the error after the first step at about 0.17 turn per pilot
period rms with ``FINE_UW`` 0 and 0.12 with ``FINE_UW`` 1, and after the second step at about 0.01 turn
per pilot period rms. The second step resolves the first-step error only within half a turn per pilot
period, which is 2.9 standard deviations away with ``FINE_UW`` 0 (about 3 acquisitions in 1,000 at this
Es/N0 then settle a whole turn per pilot period off) and 4.2 with ``FINE_UW`` 1. Verification requires the
loop frequency to stay below 1/16 turn per pilot period from the frame in which lock is declared on.

A layout with fewer than ``2^FINE_PILOT + 1`` complete pilot blocks a frame completes the second step with
the unique-word pair, whose error comes from the word sum and the block sum at the two ends of its lag. The
estimates below are for 512-symbol frames with a 32-symbol unique word, ``HDR_REP`` 3, pilot blocks of 8
symbols, ``FINE_UW`` 0 and ``FINE_PILOT`` 1 at Es/N0 of 10 dB. They come from a NumPy simulation of the two
steps outside ``make test``, over 10^6 acquisitions per layout at carrier offsets up to 0.005 turn per symbol,
with the coarse estimate taken from the unique word and the angles and divisions in floating point. The rms
figures leave out the acquisitions that settle a whole turn over the pair lag off, and the last column
counts every acquisition beyond the bound. The simulation took the pattern-weighted word sum as the word
end of the pair. The sum of the +1 symbols holds about half the word's symbols, which raises the
variance of the pair's angle noise by about a fifth in these layouts (16 symbols at the word end and 8
in the block, against 32 and 8), so expect the second-step figures to be about 10% higher.

.. list-table::
   :header-rows: 1

   * - ``PILOT_SPACING``
     - Pairs of the second step
     - After the first step, rms
     - After the second step, rms
     - Beyond 1/16 turn per pilot period
   * - 300 (one complete block, pilot period 308)
     - unique-word pair, lag 332 symbols
     - 0.17 turn per pilot period
     - 0.013 turn per pilot period
     - 5.6e-3
   * - 200 (two complete blocks, pilot period 208)
     - unique-word pair, lag 232 symbols, and one block pair
     - 0.11 turn per pilot period
     - 0.0074 turn per pilot period
     - 6e-5

The unique-word pair resolves the first-step error only within half a turn over its lag. With one block a
frame it is the only pair and its lag is longer than the pilot period, so about one acquisition in 180 at
this Es/N0 settles a whole turn over that lag off. With two blocks a frame the noise of the first block
cancels between the two pairs, so the step measures the angle from the word to the second block.

A phase step found by a unique word takes effect only after the header, at a data symbol that depends on the
rate (up to about position 110 of the frame at 600 Mbaud in the large build), because steps are held while
the unique word and header pass and the measurement takes some 30 clocks. The data of the frame in which
lock is declared are derotated up to that point with the phase set by the last pilot block of the fine stage,
advanced at the final frequency from the centre of that block (step 3). Its error is the measurement error
of that block plus the error of the final frequency times the symbols since that centre. When that block
is the last one before the unique word, as it is when the unique-word pair completes the step in a frame
whose last block is not cut by the frame end, the unique word of the frame in which lock is declared sets
the phase to its own when both phase steps of the block came before its hold (step 3). The first pilot
block of that frame then sees the error of that word and of the final frequency over the lag from the word
to the block. When a step came later, the word leaves the loop alone, so the phase of the completing
block reaches that pilot block and enters its phase error, and at low Es/N0 that block can fail the
carrier check of the data segments, which erases the data on both sides of it. In ``fsc_fine_few`` at 10
dB with pilot blocks of 8 symbols (the layouts of the table above, ``make test``), the phase error of that
block was 2.3 (small build) and 7.1 (large) degrees rms over 6 acquisitions with two blocks a
frame, and 8.5 and 5.8 degrees rms over 12 acquisitions with one block (``fsc_fine_lock_one`` and
``fsc_fine_lock_one_small``). With two blocks no segment entry of a lock frame closed with a failed
bound. With one block the first pilot block of one lock frame of the small build was 17.4 degrees off,
above ``SEG_THRESH``, and its segment entry failed, so part of that frame was erased. The header of the
lock frame was decided in all of them. At 40 dB no bound failed. When the stage ended without its second step, the phase at those symbols can be a large part of a turn off. The unique word or the first
pilot block of that frame then fails the carrier check of the data segments below, which erases them.

Frame descriptors
"""""""""""""""""

The unit keeps 16 frame descriptors, which the sequencer, capture and the demapper read. Entry ``d`` holds
the frame whose number is ``d`` modulo 16.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Frame number
   * - 19:16
     - Mode
   * - 21:20
     - Modulation, from the mode table of the page
   * - 22
     - Page
   * - 23
     - Pending, set while the frame's header is not decided

A frame that starts in lock takes its entry at its start, with its frame number and the pending bit set,
and so does a tentative frame. The header decision writes mode, modulation and page and clears the pending
bit. A header in which every symbol of at least one mode bit carried an erasure tag (a dropout or clipping
burst over the header, for example) is not decided. A header cut short by the acquisition itself does not count as erased.

The header of the frame in which the search acquires is not decided at all, because that frame's unique word passed before the flywheel
was placed and gives no phase reference for the vote. It writes no entry and leaves ``MODE`` as it was,
so from reset ``MODE`` reads 0 until the first header that is decided after the fine stage of the first
acquisition ends. The entry of a header that is not decided takes the
mode of the previous decided header, and the frame's data symbols leave the unit with their erasure tag
set (the rule follows below), so the demapper erases them. The FEC is then told the previous frame's mode for a frame with every symbol
erased. ``MODE`` in the status keeps the previous decided mode. When lock is lost before that decision, the
entry is written with the mode of the previous header at the loss of lock, and the header counts as not
decided, so the frame's data symbols that leave with ``fsc_lock`` carry the erasure tag too. A frame that
starts in lock in the clock of a loss of lock, whose first symbols can still leave with ``fsc_lock``, has its
entry written in the same way one clock later. Any other frame of the confirm state writes its entry at its
header decision only when no frame in flight holds it.

The erasure tag of a frame whose header is not decided changes with the lock flag of each item. Every data
symbol of the frame that leaves with ``fsc_lock`` or ``fsc_tentative`` carries it, also those that were
tagged before a loss of lock and leave after it. The tag ends with the flags, at the first item that
leaves with both flags low after a loss of lock or a given-up tentative frame.

A header is also not decided when the carrier estimate of its frame cannot be trusted, because its
symbols and the frame's data were then derotated wrongly. The carrier is trusted when both of the following
hold for the derotated unique word of the same frame:

* the two half-word sums (``A1`` and ``A2``, see the carrier loop in the design document) are within an
  eighth of a turn of each other, ``Re(A2 conj(A1)) > 0`` and ``|Im(A2 conj(A1))| <= Re(A2 conj(A1))``, and
* the magnitude of the unique-word sum is at least a quarter of the sum of ``|I| + |Q|`` over the same
  symbols.

Both tests are taken on bits 23 to 8 of the 24-bit block sums, and a unique word whose symbols were all
erased gives no test and is trusted. The tests are taken whether or not the correlator accepted the word,
so a frame in lock whose unique-word positions hold other symbols is erased. Every header decided while ``FINE`` is set is also untrusted. The
first test detects a frequency error between about ``1/(8H)`` and ``7/(8H)`` turn per symbol, and the
second one an error above about ``0.7/UW_LEN`` turn per symbol, so a frame whose unique word sees an
abrupt change of the carrier frequency under lock is erased whole. A change inside a frame is caught by
the carrier check of the data segments below. A whole-turn error per pilot period is too small for both
tests and for the segment check, because every pilot block is then in phase, and is left to the fine
stage.

An entry is held from the start of its frame until the demapper sends the frame's last beat
(``tlast`` accepted on the LLR port). The unit then frees that entry and every entry of an older frame,
because frames leave the demapper in order. The demapper reads the mode of a frame at its first data
symbol, so it holds any input beat with a data or pilot symbol while the entry of its frame is pending.

A frame that starts in lock while its entry is still held is dropped whole. It is counted in
``FRAME_DROP`` and raises the ``OVERFLOW`` interrupt, and it writes no descriptor. Its items carry slip code
3 in place of their slip code (those tagged after a loss of lock are not marked, because the sequencer
takes nothing then), the sequencer discards them without windows or placeholders, and none of
its symbols reaches the LLR port. When the frame before it lacks its last symbol because of a timing skip,
the sequencer completes that frame with one erased placeholder. Frames that keep their entries keep their
own modes, and only dropped frames lose data. At 600 Mbaud with 1,024-symbol frames the 16 entries cover
about 8,700 clocks of input, so a stall of the LLR stream far beyond the tolerated run (20,000 clocks, for
example) drops frames rather than demapping them with another frame's mode.

A frame that starts in lock or tentatively either reaches the demapper or is reported by the sequencer as
not taken (for example one that starts while the sequencer drains after a loss of lock, or a tentative
frame that is given up). The report names the frame's entry. The entry is freed in the clock after the report when it is held and its frame number is
less than 16 frames behind the current frame. Otherwise the report changes nothing, because the entry is
free or is held by an older frame that shares the index (after a drop, for example). When the frame's
header is not yet decided, its descriptor pulse is cancelled, so the frame is never in flight for its
page. When the header is already decided, the frame leaves the count of its page in the clock after the
report, as if its last beat had been sent. Without the report, a long drain or memory-sourced run with
16 or more frames in lock would leave every entry held by a frame that is never sent.

Carrier check of the data segments
""""""""""""""""""""""""""""""""""

The carrier is measured only at the unique word and the pilot blocks, so a phase step, a cycle slip or a
frequency step between two of them shows first in the phase error of the next one. The data symbols up to
that point have already left the unit. The unit therefore judges every such bound and the demapper holds
each data symbol until the bounds on both sides of it are judged, then erases it when either one failed.

The bounds of a frame are numbered from its unique word (bound 0) through its pilot blocks (bound
``k + 1`` for block ``k``) to the next frame's unique word, which is the last bound. Segment ``s`` is the
data between bound ``s`` and bound ``s + 1``: segment 0 runs from the header to the first pilot block,
and the last segment from the last pilot block to the frame end. A bound fails when:

* the magnitude of its phase error, the angle of its derotated sum in 1/65536 turn (the value that
  ``PHASE_ERR`` reports), is above ``SEG_THRESH``, except at a unique word that was derotated without a
  phase step of the pilot block that completed the fine stage (step 3 of Fine frequency),
* it has no usable item (every symbol erased), or
* it is a unique word that the correlator did not accept at the expected position.

The phase error is the measured phase against the loop's prediction, because the symbols were derotated
by the loop's extrapolated phase. Both neighbours of a failed bound are erased, because a correction
lands only after the block's measurement and the first symbols after the block are still derotated with
the old phase. A failed unique word erases the last segment of the frame before it and segment 0 of its
own frame.

The check covers every frame that starts in lock or tentatively, and every failed bound of such a frame
is counted in ``SEG_ERASE``, a unique word that ends one frame and starts the next once. The table
``fsc_seg_tab`` holds one entry per descriptor entry.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 12:0
     - ``CNT``, bounds judged so far
   * - 25:13
     - ``LO``, first failed bound
   * - 38:26
     - ``HI``, last failed bound, 8191 when the frame closed on a failed bound
   * - 39
     - ``BAD``, a bound of the frame failed
   * - 40
     - ``WAIT``, bounds of the frame are still to come

The entry is cleared with ``WAIT`` set when its frame takes its descriptor entry. The frame's unique word
opens it (bound 0), each pilot block of the frame adds a bound, and the next frame's unique word judges
the last bound and clears ``WAIT``. A loss of lock clears ``WAIT`` in every entry that still waits and
marks the bounds not judged as failed, so the segments whose last bound was not judged are erased. The
entry of a frame that starts in the clock of the loss of lock is closed in the same clock with every bound
failed. The end of a tentative frame that is given up does the same, and the entry then belongs to no frame
that reaches the demapper.

The demapper counts the segments of each frame from the symbol types it receives. A data symbol of
segment ``s`` is held while ``WAIT`` is set and ``CNT`` is at most ``s + 1``, and it leaves with the
erasure flag when ``BAD`` is set, ``LO <= s + 1`` and ``s <= HI``. Between two failed bounds of one frame
every segment is erased, which costs segments only when the carrier has failed twice in one frame.

The hold delays each data symbol until the next pilot block has been measured, about 30 clocks after
that block leaves the unit, so the first data symbols of a segment wait up to a pilot period
(``PILOT_SPACING + PILOT_LEN`` symbols) at the demapper. They wait in the demapper's own segment delay
buffer, never in the window store, so the check adds no fill to the store and does not change the
sustained rate. The buffer holds 1,024 beats in the small build and 512 beats of 4 symbols in the large
build.

The check is on only when ``PILOT_LEN`` is at least 2 and ``PILOT_SPACING + PILOT_LEN`` is at most the
limit of the build in the table below. The limit keeps 256 symbols of the buffer for the next unique
word, the judging delay and beats with fewer than ``LANES`` symbols. The unit compares its registered
layout with the limit in the second clock after a FRAME commit and shows the result in ``SEG_OFF``. A
frame takes the state of the check at its frame start. While the check is off, every frame's entry stays at
zero, so data symbols pass with no hold and no segment erasure, and ``SEG_ERASE`` does not count.

.. list-table::
   :header-rows: 1

   * - Build
     - Segment delay buffer
     - Limit on ``PILOT_SPACING + PILOT_LEN``
   * - Small
     - 1,024 beats of 1 symbol, 28,672 bits
     - 768 symbols
   * - Large
     - 512 beats of 4 symbols, 47,616 bits
     - 1,792 symbols

A data symbol that still waits when the buffer is full leaves erased rather than stall the chain. With
the check on this happens only when the windows end in beats of fewer than ``LANES`` symbols (an output
count per window that is not a multiple of ``LANES``) and the pilot period is close to the limit.

With ``SEG_THRESH`` of 0x8000 or above only missing bounds fail, and the hold still applies.

Program ``SEG_THRESH`` with a margin below half the angle between neighbouring points of the densest
ring in use, because the phase error of the data between two bounds that pass can come close to the
threshold. That half angle is 45 degrees for QPSK, 22.5 for 8PSK, 15 for the outer ring of 16APSK and
11.25 for the outer ring of 32APSK, so 0x0600 (8.4 degrees) suits 32APSK. The reset value of 0x0C00
(16.9 degrees) suits QPSK and 8PSK. The pilot block phase error must stay well below the threshold in
clean tracking, or the check erases segments at random.

Timing slips
""""""""""""

Timing recovery marks a skipped symbol on the item after it and an inserted symbol on the extra item. The
flywheel counts a skip as two symbols and an insert as none, so an item with a skip takes the position
after the missing one, and an inserted item repeats the position, type and descriptor of the on-time item
before it. An insert on the first item of a frame therefore belongs to the frame before.

An inserted item is an extra symbol, which the sequencer drops, and the unit leaves it out of every
carrier measurement as well. It adds nothing to the unique-word, header or pilot block sums, to the header
vote, to the carrier check of the data segments or to ``SIG_POW`` and ``NOISE_POW``, and the pilots on
either side of it make a pair. Every unique word, header and pilot block is measured and judged exactly
once, whatever slips land on or next to its last symbol. An insert after the last symbol does not open the
block again, and a skip over the last symbol closes the block at the next symbol. A slip on the last
symbol of a block, or next to the end of a header or pilot block, therefore costs the frame's data nothing
beyond the sequencer's erasure around the slip (``SLIP_ERASE``).

The correlator takes every on-time symbol, inserted ones too, and the window that decides a unique word
ends at the first symbol at or past position ``UW_LEN - 1``. A skip or an insert inside the unique word
shifts the symbols before it against the pattern in that window. The word is still accepted when the
slip lies early in the word or on its last symbol, and with the reset ``ACCEPT_FRAC`` it is missed when
the slip lies in its later part, for example an insert after position ``UW_LEN - 2`` or a skip over it.
A missed word fails
its bound of the carrier check of the data segments, which erases the last segment of the frame before it
and segment 0 of its own frame, and gives no loop update.

A timing skip over a one-symbol pilot block leaves the unit without that block while the sequencer
inserts a placeholder for it, so the two counts then differ by one until the frame ends. Use
``PILOT_LEN`` of at least 2.

