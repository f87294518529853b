Verification
============

Simulation tests
----------------

``make test`` runs ``dv/run_tests.py``, which builds and runs every test in ``dv/tb/`` in both builds on
fixed seeds. ``python3 dv/run_tests.py NAME ...`` runs the named tests, ``--builds small`` (or ``large``,
or both) limits the builds, ``-j N`` sets the number of runs at a time (one per core by default), and
``PKD_BUILD_DIR`` moves the build folder. A test folder holds a ``test.cfg`` with these keys.

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``top``, ``tb``
     - Top module and bench files, relative to the test folder
   * - ``rtl``, ``filelist``, ``checkers``
     - Design files, a ``.f`` file list and the bound checkers
   * - ``builds``
     - Builds the test runs in (``small``, ``large``)
   * - ``seed``, ``plusargs``, ``defines``
     - Simulator seed, run-time plusargs and compile-time defines
   * - ``cases``
     - Names of independent parts, each run as a run of its own with ``--case NAME``
   * - ``case_seeds``
     - Simulator seed of each case, in the order of ``cases``, in place of ``seed``
   * - ``cxx_opt``
     - C++ optimization of the model (``-O0`` unless set)
   * - ``post``, ``script``
     - Python check after the simulation, or a Python check that replaces it
   * - ``timeout``
     - Limit in seconds of each step of a run
   * - ``known_issue``
     - Reason why the test is expected to fail
   * - ``known_failure``
     - One message of the expected failure, as ``STEP: REGEX`` or ``STEP BUILD: REGEX``, one line per
       message (see `Known issues`_)

Every simulation starts from random initial state (Verilator's ``+verilator+rand+reset+2``) drawn
from the run's seed, which the generator and the post step also get. ``top_e2e_seeds`` runs the
end-to-end test on seeds 2, 3 and 11, ``top_freq`` runs on seeds 1, 6 and 13, ``top_restart`` on
seeds 1 to 4, one case each, and ``top_restart_offset`` on seed 106. The five cases of
``top_recovery_uw`` run on seeds 1 to 5, the six cases of ``top_recovery_lock`` on seeds 1 to 6, the 17
cases of ``top_recovery_false_uw`` on seeds 1 to 17, the six cases of ``top_recovery_pilots`` on seeds 1
to 6, the cases of ``top_recovery_late_backup``, ``top_recovery_late_backup_few`` and
``top_recovery_late_backup_far`` on seeds 1 to 13, 1 to 4 and 1 to 6, the six cases of
``top_freq_pilots`` on seeds 1 and 3 to 7 and the case of ``top_freq_pilots_one8b`` on seed 2, the
seven cases of ``top_restart_states`` on seeds 1 to 7, the cases of ``top_freq_late_backup``,
``top_freq_late_backup_p0`` and ``top_freq_late_backup_one`` on seeds 1 and 2, 3 and 4, and the three cases of ``top_relock_word`` on
seeds 8 to 10.

A run passes when its simulation exits 0 and prints ``TEST PASSED``, no ``TEST FAILED`` and no simulator
error line (``%Error``, ``%Fatal`` or ``Assertion failed``, which a run given an error limit can print and
go on), and its post step (if any) exits 0 and prints ``TEST PASSED`` and no ``TEST FAILED``. An optional ``gen.py`` writes the stimulus first. A step that runs past the
time-out is stopped with all its child processes and fails the run. The runner prints one line per run
with its step times, then ``N passed, N failed``, and writes the wall and CPU seconds of every step to
``test/times.tsv`` in the build folder.

Runs share a compiled model when their bench, sources, defines, C++ optimization and build are the same.
Seeds, plusargs and cases are given at run time, so the two script dialects of ``tb_cap_player``
(player scripts that write a trace for a post step, and chain scripts with ``+chain`` that check results
in the bench) run on one model per build. A test folder that holds a source file of its own that is not
listed in ``tb`` gets a model of its own. Every model also links the Verilator runtime objects, which
ccache (Verilator's ``OBJCACHE``) compiles once per run and reuses in the other models. The cache lives in the
run's build folder, so every run of ``make test`` starts from an empty cache.

A model without ``cxx_opt`` is compiled as one C++ file, which takes the least CPU time because the
headers are parsed once. A model with ``cxx_opt`` is split into files that two jobs compile. A run
builds its model while its generator runs.

The runs start longest time-out first. A run whose model another run is still building waits in the
queue and not on a worker, and it starts as soon as the model is built. ``.ci/run`` runs ``make lint
elab`` beside ``make test``, because each of the four lint and elaboration steps runs on one core while
the first models compile.

One run of ``bash .ci/run`` on a clean clone with an empty ``HOME``, on the 8-core machine with one synthesis
run beside it, took 8 min 16 s, of which ``make test`` took 493 s for 143 runs on 104 compiled models (46 runs
share 9 of them). The CPU time of ``make test`` was spent as follows.

.. list-table::
   :header-rows: 1

   * - Step
     - CPU time
   * - Model builds
     - 1,710 s
   * - Simulations
     - 973 s
   * - Generators
     - 585 s
   * - Post steps
     - 136 s
   * - Script checks
     - 44 s

The optimized player model of the large build is the longest build, and 16 other runs wait for it. The
longest generator is that of ``fsc_fine`` in the small build.

Known issues
~~~~~~~~~~~~

A test that fails for a known reason stays in the suite with a ``known_issue`` line, which gives the
reason, and ``known_failure`` lines, which name the failure. Each ``known_failure`` line gives the step
(``gen``, ``sim``, ``post`` or ``script``), optionally the build it applies to, and a Python regular
expression that must match one line of that step's output, for example

.. code-block:: text

   known_failure = post small: ^TEST FAILED: range_30: 104 unflagged wrong decisions at 30 dB$

A run of the test is KNOWN only when all of the following hold. Otherwise it is a FAIL.

* The run fails in the named step, and the step ends with exit code 0 or 1.
* Every pattern that applies to the build matches a line of the step's output.
* The output holds at least one failure line, and every failure line matches one of the patterns. A
  failure line holds ``TEST FAILED``, ``ERROR``, ``%Error``, ``%Fatal``, ``Assertion failed``,
  ``Traceback``, ``Segmentation fault`` or ``core dumped``. The ``Verilog $stop`` line that follows a
  failed assertion is not counted.

Another assertion, another check message, a crash, a time-out, another exit code, a step that ends with no
failure line or a failure in another step therefore fails the run. The patterns give the messages with their
counts, so a change in the known failure also fails the run, and the entry and any line of the README that
quotes it are then brought up to date. A hang is never a known failure, because the time-out fails the run,
so a test of a hang needs a bench watchdog that ends the simulation with a message. A known-issue run that
passes is a FAIL with the reason ``known issue now passes: remove its known_issue line``, and the runner
lists these runs again after the run lines. The runner prints ``N known issues failed as listed`` before the
tally, and a KNOWN run counts neither as passed nor as failed. The coverage report and the mutant runner
take the same rule from ``dv/run_tests.py``.

End of a vector file
~~~~~~~~~~~~~~~~~~~~

Every top-level bench stops the ADC at the end of its vector file and then drains the output, so every
run ends with an input-idle timeout at the reset ``IDLE_TIMEOUT``. The bench reads ``FRAME_LOST``,
``INPUT_IDLE`` and the ``INPUT_IDLE`` interrupt within 768 clocks of the last sample and again once the
sequencer is idle after the drain. The run fails when ``INPUT_IDLE`` or its interrupt rose while the file
played, or when ``INPUT_IDLE`` did not rise by exactly one after the stop, or ``FRAME_LOST`` by exactly
one when frame sync was locked at the stop (by none otherwise). A script that pauses the input itself,
as ``top_idle`` does, checks the idle events during the file on its own.

The frame that was open at the stop is completed by the flush. Its beats must carry the full symbol
count with ``tlast`` and end in a run of erased slots. The bench checks its unerased decisions and counts
its erasures before that run with the others, and a post check drops the frame and rejects any erasure
before that run. The post checks of the script tests (``dv/tb/top_common``) then compare every unerased
hard decision of the dropped frame with the sent frame that follows the frame before it on the stream,
and fail when more bits are wrong than four standard deviations above the run's own error rate on its
other frames (none at a rate of zero). They also check where the erased run starts. Only windows of
issued first-layer jobs leave computed, a batch is issued only with ``BATCH`` windows, and a window joins
one only once its whole span has arrived. The run must therefore start at a batch boundary of the lock
episode, counted from the episode's first frame. The latest allowed boundary is the last one whose
windows the played samples complete. The earliest is the last one they complete when a partial filter
block of 128 samples is held back and the last four complete windows wait unassigned, because a window
is assigned a few windows after its samples arrive. Every other check of erasures, bit errors, counters
and model comparison applies to the frames before it as before. The counters that a check reads after
the drain lose the two rises of the stop, and a post check's ``FRAME_OUT`` and ``ERASED_SYM`` also lose
the dropped frame.

Long output stall
~~~~~~~~~~~~~~~~~

``top_stall_long`` holds ``tready`` low for longer than the sequencer's window records last. At the top
rate of each build (150 Mbaud small, 600 Mbaud large) one window of 16 symbols arrives every 34.13
clocks in the small build and every 8.53 in the large one, so the 256 and 1,024 records fill in 8,738
clocks in both. The
test stalls for 2.25 times that, 19,661 clocks, from the start of the seventh sent frame, with frames of
the reset length of 2,048 symbols, 32APSK at 30 dB and 10% random backpressure around the stall (runs up
to 128 clocks small and 512 large). After the drain it waits at most 200,000 clocks for the sequencer
``IDLE`` bit, and the bench's cycle watchdog bounds every step. The post check requires every frame on the
stream to carry its full LLR count and beat count, to match its sent frame and mode with at most 1e-3 of
its unerased bits wrong, and to arrive in order. Erasures and missing frames are allowed only in the
frames whose input overlaps the stall (from 4,000 clocks before it), and every missing frame must be
counted in ``FRAME_DROP``. ``OVERFLOW_SEG`` must count at least one segment, ``FRAME_LOST`` and
``NO_BANK`` none, and every frame from the fourth after the one in which the stall ends must be
delivered whole with no erasure. ``FRAME_OUT`` and ``ERASED_SYM`` must agree with the stream.

Slips on window boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slip part of ``top_corner`` plans 36 skips and 36 inserts on one sample phase over two windows of
frame positions. From one injection to the next, the repair lands up to a symbol (skips) or two
(inserts) away from where the plan puts it, so the first run alone cannot make a hit on a window start
certain. The post check therefore takes the landing offset of every repair, its frame position less the
planned one, and runs the slip section a second time on the same model. In that run every injection
that the sample phase allows inside the data block is planned so that it lands on a window start at one
of the offsets seen, the most frequent first, and the window starts of the block are taken in turn. Both
runs get the full set of checks of the slip part, and the test fails when a kind lands on no window
start in either run.

.. list-table::
   :header-rows: 1

   * - Build
     - First run, repairs on window starts
     - Aimed run, injections aimed
     - Aimed run, repairs on window starts
   * - small, 80 Mbaud
     - 3 skips, 1 insert
     - 36 of each kind
     - 36 skips, 22 inserts
   * - large, 300 Mbaud
     - 4 skips, 2 inserts
     - 14 of each kind
     - 7 skips, 7 inserts

Slips at block ends
~~~~~~~~~~~~~~~~~~~

``top_slip_block_end`` injects ``STEP_SKIP`` and ``STEP_INSERT`` in frame lock so that the mark falls on
the on-time item that follows the last position of the unique word, of the header or of a pilot block.
An insert there repeats that position, and a skip takes the position after the next one. The run is at
2.72 ADC samples per symbol, roll-off 0.25 and 40 dB, with 512-symbol frames, a 32-symbol unique word,
``HDR_REP`` 3 and 8 pilots every 100 data symbols, QPSK, 8PSK and 16APSK, and bank 0 alone loaded. A
probe bound to the frame unit logs every item that the unit sends. The first run writes three steps a
frame inside data blocks, on write clocks that step through the sample phases, and the post check
takes the frame position of every mark from the probe. The mark can move by a clock from one write to
the next, so the second run aims every write at the clock whose sample phase marked the target most
often in the first run. When it misses a block end that it aimed at, a third run is aimed from the
landings of both, with those at the same block end counting more, because the symbols around a block
end move the mark as well. Pilot block ends are aimed in every frame, the end of the unique word in the
second frame of every three and the end of the header in the third.

The timing erasure of a slip at these places tags symbols of the unique word or the header, and the
expected erasures follow from the rules that this sets off. A unique word with a tagged symbol is not
accepted by the correlator, so it fails its bound in the carrier check of the data segments and the
segments on both sides of it are erased. Two such words in a row would erase the whole frame between
them, and three would lose lock, so they are kept three frames apart. A header whose mode bit has
every symbol tagged is not decided, so every data symbol of its frame is erased and the frame carries
the mode of the previous decided header. The bench's sink stops at a mode that it does not expect, so
the modes change only every third frame and neither block end is aimed in a frame that changes it.
Every run fails when:

* an item is tagged further than 8 symbols from every mark, except the data of a frame whose header is
  undecided as above,
* the erased data symbols of a frame differ from those of the model's slip repair and window erasure
  on the logged items together with the segments next to every failed bound (a unique word with a
  tagged or missing symbol, a pilot block with every symbol tagged),
* an unerased symbol is decided wrong, a frame from the lock frame to the end of the file is missing,
  or the slip counters differ from the writes.

The aimed runs are given an error limit, so they report every failed assertion of the bound checkers by
name and count. The test also fails when either kind never lands after the end of the unique word,
never after the end of the header or never after the end of a pilot block in the aimed runs.

Symbol placement
~~~~~~~~~~~~~~~~

``top_restart`` and ``top_recovery_uw`` place every frame of the LLR port in the sent stream. The
data symbols of all sent frames are read as one stream, so a frame that is one symbol late starts
with the last data symbol of the frame before it. Each frame is matched against every sent frame at
offsets of -2 to +2 symbols and takes the sent frame of its best match. A frame with too few correct
symbols for that takes its index from a frame of the same lock episode, from the frame before it when
it is wholly erased, or else from the ADC clock of its first beat. The post check then fails when:

* a frame carries other than D data symbols, or other than ceil(D / ``LANES``) beats, or a frame
  start or ``tlast`` lies elsewhere than on the first and last beat of a frame,
* a frame matches its own sent frame best at an offset other than 0, a block of 16 unerased symbols
  matches a position one or two symbols away at least 12 times and its own position fewer than 8
  times, or the first data symbol of a frame is the last one of the frame before it,
* the frames arrive out of order, or a frame is missing while frame lock stayed high,
* more than 1e-3 of the unerased decisions of the run are wrong, leaving out the first frame of each
  lock episode as the other script tests do, or more than 1e-2 of those of any other frame,
* ``FRAME_OUT`` or ``ERASED_SYM`` disagrees with the stream, or the frame that the idle flush
  completes fails its checks (`End of a vector file`_).

Restart in frame lock
~~~~~~~~~~~~~~~~~~~~~

``top_restart`` writes 1 to ``RESTART`` of timing recovery while frame sync is locked and the input
runs on. It sends 26 frames of 512 symbols with a 32-symbol unique word, ``HDR_REP`` 3 and 8 pilots
after every 100 data symbols (D = 436), alternately QPSK and 32APSK at 40 dB Es/N0 and roll-off 0.2,
with one bank loaded and ``SEG_THRESH`` at the 0x0600 that the frame unit's section gives for 32APSK.
The small build runs at 2.6 ADC samples per symbol. Each of the four cases (seeds 1 to 4) draws a
symbol-clock offset of 200 to 450 ppm, a timing phase, the large build's rate in 2.5 to 3.2 samples
per symbol, and the point between one and two frames after frame lock at which the bench writes
``RESTART``, so the write lands at a different place in the frame in each case.

Beyond the placement checks above, the run fails when timing lock does not fall and return, when
fewer than three frames follow its return, or when a frame has erased symbols, or is missing, before
the frame of the restart or after the first clean frame that starts after timing lock has returned.
Frame sync leaves lock at the fall of timing lock, so the run also fails on any wrong unerased
decision from the symbols at timing recovery when the write lands (the ADC clock of the write less 427
clocks in the large build and 836 in the small one) to the STATUS poll that sees timing lock again, in
the first frame of a lock episode as in every other frame.

Restart at a large clock offset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_restart_offset`` runs the stimulus and script of ``top_restart`` at one fixed run per build,
2.13 samples per symbol at +416.7 ppm in the small build and 3.05 at +421.2 ppm in the large build, each
with its own timing phase, restart point and waveform seed, and with the ``KI_SHIFT`` of 21 that the
top-level tests program. It lists every unerased data symbol whose hard decision differs from the sent
symbol, with its frame in the lock episode (0 for the frame in which lock is declared), its data symbol
and its LLRs, and it fails on every such decision whose wrong bits do not all carry an LLR of 0.

The test is a known issue. The small build decides 4 symbols wrong with nonzero LLRs, all in frame 1 of
the episode after the restart, besides 2 exact ties, and the large build decides 2 wrong, also in frame 1.
Compared with the chain model at exact strobe times, the T/2 samples of these frames carry a timing error
of 0.04 to 0.075 symbol, which decays over about 7 frames. The loop integrator holds only part of the clock
offset at the lock decision, and the proportional path holds the rest (Clock offset range in the timing
recovery design). The phase monitor follows such a slow error, so the timing erasure never flags it.

Restart in other states
~~~~~~~~~~~~~~~~~~~~~~~

``top_restart_states`` writes ``RESTART`` where ``top_restart`` does not: before timing lock, in the
tentative frame of an acquisition, twice, while the LLR port is held and during an input stop. Each case
uses 40 dB Es/N0, roll-off 0.2, one bank and ``SEG_THRESH`` 0x0600, and draws its timing phase and a
symbol-clock offset of 70% to 100% of the figure below from its seed. Unless the table says otherwise,
frames are those of ``top_restart`` and alternate between QPSK and 32APSK.

.. list-table::
   :header-rows: 1

   * - Case
     - Samples per symbol, small and large
     - Offset, ppm
     - Restart
   * - ``timing``
     - 2.6, 3.0
     - +300
     - 1,000 symbols into the file, before timing lock
   * - ``tentative``
     - 2.6, 3.2
     - -150
     - In the tentative frame before its unique word is judged, with ``CONFIRM_N`` 1 and a 128-symbol
       unique word
   * - ``twice``
     - 2.6, 2.8
     - +400
     - Two writes about 10 clocks apart, 1.1 to 1.5 frames after frame lock
   * - ``reacquire``
     - 2.13, 3.0
     - -400
     - 1.4 to 1.8 frames after frame lock and again 1,000 symbols later, with all four modulations
   * - ``hold``
     - 2.13, 2.5
     - +350
     - 1,500 (small) or 1,000 (large) clocks into a ``tready`` hold of 3,000 or 2,000 clocks that
       starts 1.2 to 1.6 frames after frame lock
   * - ``idle``
     - 2.4, 2.6
     - -330
     - 1,500 clocks into an input stop of 2,048 clocks, past ``IDLE_TIMEOUT``, that starts 1.3 to 1.7
       frames after frame lock
   * - ``layout``
     - 4.0, 3.2
     - -380
     - 1.3 to 1.7 frames after frame lock, in frames of 1,024 symbols with a 64-symbol unique word,
       ``HDR_REP`` 1 and 16 pilots every 200 data symbols, with all four modulations

Frames that no placement identifies are numbered by the lock episodes. Up to the frame that is open at
the restart they follow the frame before them, and after it they count back from the next identified
frame. Beyond the placement checks of ``top_restart``, a run fails when:

* a beat fills its slots other than from slot 0, or a frame with unerased symbols carries another
  mode than the one sent,
* the restart does not meet the state of its case, or timing lock does not return within the 4,096
  symbols of the timing recovery section, allowing one poll period and one lock span,
* the frame open at the restart is missing, a frame that started before a restart out of frame lock is
  delivered, or frames are missing anywhere but across the restart,
* the erasures of the episode that the restart ends are not one run to its end, or that run begins on
  neither a window boundary (a multiple of ``STEP``) nor the start of a data segment,
* an unerased decision is wrong from 64 symbols before the restart at timing recovery to the poll that
  sees timing lock again,
* the first frame without erasure starts more than ``CONFIRM_N + 1`` frames (one of them for a false
  candidate) after the first unique word that follows the return of timing lock or the 4,096-symbol
  bound, whichever is earlier, or a later frame has an erased symbol,
* ``FRAME_LOCK`` and ``FRAME_LOST`` differ from the entries into and losses of frame lock that the case
  gives, ``FRAME_DROP`` is not 0, or ``OVERFLOW_SEG`` is not 0 in a case without a hold.

Recovery at the reset frame-sync settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_recovery_uw`` measures the recovery figure of the requirements at the reset frame-sync settings
(``CONFIRM_N`` 2, ``MISS_N`` 3, ``ACCEPT_FRAC`` 0x4000, ``FINE_UW`` 0) with unique words of 32, 64
and 128 symbols. Frames have 512 symbols, ``HDR_REP`` 3 and 8 pilots after every 100 data symbols,
which leaves 436, 404 and 348 data symbols, and the 128-symbol word takes pattern bits 127 to 64 of
0xA8BFF983B5B66456 in ``UW_PAT3`` and ``UW_PAT2``. The input is at 30 dB Es/N0, 20 ppm off ``STEP``,
with one bank loaded.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Samples per symbol, small and large build
     - Unique word
     - Modulations
     - Event
   * - ``drop32``
     - 1
     - 2.2, 6.4
     - 32
     - QPSK to 32APSK
     - Zero input for 2,000 symbols, ending 35 ADC samples (16 symbols at 2.2 samples per symbol)
       before the start of sent frame 14
   * - ``drop64``
     - 2
     - 2.2, 3.2
     - 64
     - QPSK to 32APSK
     - The same
   * - ``drop128``
     - 3
     - 2.2, 2.2
     - 128
     - QPSK to 32APSK
     - The same
   * - ``idle222``
     - 4
     - 2.22, 2.22
     - 32
     - QPSK, 8PSK
     - Four stops of ``adc_valid`` of 2,048 clocks, twice the reset ``IDLE_TIMEOUT``, in sent frames
       9, 17, 25 and 33 at positions drawn from the seed
   * - ``idle271``
     - 5
     - 2.71, 2.71
     - 32
     - QPSK, 8PSK
     - The same

The first clean ADC sample is the first sample after the dropout or after a stop. The first clean
frame is the first frame delivered after it with no erased symbol, at its own position and with at
most 1e-3 of its bits wrong, and its start is the centre of its first unique-word symbol at the ADC.
The check prints the distance between the two in frame lengths for every event, and the run fails
when it is above 4. It also fails when a delivered symbol whose matched-filter span (64 samples on
each side) reaches into the dropout is not erased, when a delivered symbol of the frame open at a
stop whose span reaches past the stop is not erased, when a frame has erased symbols or is missing
away from the events and their recovery, or when ``FRAME_LOST`` differs from the number of events,
``FRAME_LOCK`` from one more, or ``INPUT_IDLE`` from the number of stops. The placement checks
apply to every frame.

Lock frame after dropouts, clipping bursts and input stops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_recovery_lock`` checks that the frame in which lock is declared reaches the LLR port, away from
the reset settings and the event timing of ``top_recovery_uw``. Each case sends three events, a
2,000-symbol dropout, a 2,000-symbol clipping burst at 16 times full scale and a stop of ``adc_valid``
longer than ``IDLE_TIMEOUT``, each ending a given number of symbols before or after the start of a sent
frame. Frames have 512 symbols, ``HDR_REP`` 3 and 8 pilots after every 100 data symbols, and cycle
through QPSK, 8PSK, 16APSK and 32APSK at 35 dB Es/N0, 20 ppm off ``STEP``, with one bank loaded and
random ``tready`` backpressure of 10%.

.. list-table::
   :header-rows: 1

   * - Case
     - Samples per symbol, small and large build
     - Unique word
     - Settings
     - Events, first clean sample from the frame start in symbols
   * - ``u32_hold``
     - 2.14, 2.5
     - 32
     - reset, ``tready`` held low for 300 (small) or 400 (large) clocks 1, 200 and 500 clocks after the
       STATUS poll that sees each lock
     - dropout -16, clipping burst +10, stop -12
   * - ``u96_t8``
     - 3.4, 3.0
     - 96
     - ``IDLE_TIMEOUT`` 8
     - clipping burst -40, dropout +3, stop +240
   * - ``u128_t64``
     - 2.6, 3.2
     - 128
     - ``IDLE_TIMEOUT`` 64, holds of 400 or 500 clocks 100, 1 and 300 clocks after each lock
     - clipping burst -30, dropout +5, stop +100
   * - ``confirm1``
     - 2.5, 2.7
     - 48
     - ``CONFIRM_N`` 1
     - dropout -16, clipping burst +4, stop -10
   * - ``confirm3``
     - 2.2, 2.6
     - 64
     - ``CONFIRM_N`` 3
     - dropout -16, clipping burst +4, stop +150
   * - ``dec1``
     - 10, 12
     - 32
     - ``DEC_STAGES`` 1
     - clipping burst -20, dropout +2, stop -5

The bench polls the frame unit's ``STATE`` and ``FRAME_NUM`` every 64 clocks. The post check measures
the clocks from a frame start at the ADC to the change of ``FRAME_NUM``, and from it places every entry
into confirm and every declaration of lock in a sent frame. Lock is declared in frame ``CONFIRM_N`` of
the acquisition (Frame lock and the first frame in the frame sync interface), so the check takes the
lock frame less ``CONFIRM_N`` as the acquisition, whether the unit took it in search or as a backup
after a rejection at a check or at a pilot block. The check prints ``STATE`` and ``FRAME_NUM`` from
the first entry into confirm to the lock, and uses ``FRAME_NUM`` for nothing else.

The first unique word that the unit can receive clean after an event is found from the stimulus.
After a dropout or a clipping burst it is the first word whose symbols the event's tags and the filter
(64 samples on each side) no longer reach. A stop loses no sample, but the unit searches only from the
input-idle flag, which follows the items of every sample before the stop except those held in the
decimation and filter buffers, so there it is the first word that ends in the held samples or after
them.

For the first lock of the run and for the lock after every event, the run fails when the acquisition
comes before that word, when the lock frame is not delivered whole (D data symbols in ceil(D /
``LANES``) beats, at its own position, with its own mode, no erased symbol and no wrong decision), or
when a frame from the first entry into confirm after the event up to the lock frame is delivered with a
symbol that is not erased. At ``CONFIRM_N`` 1 the fine frequency stage still runs in the lock frame, so
that frame may leave wholly erased, and the next one must then be clean. When ``UW_UNCONFIRMED`` at the
end of the run equals the number of returns from confirm to search that the polls show, every rejection
returned to search and no backup was taken. The run then also fails when an acquisition is not the last
entry into confirm before its lock, or when a recovery without a rejection acquires a word after the
first one whose symbols the event's tags and the filter no longer reach. It fails at ``CONFIRM_N`` 2 or
less when the first clean frame starts more than 4 frame lengths after the first clean ADC sample, and
when ``UW_UNCONFIRMED`` at the end of the run is below the number of returns to search. At
``CONFIRM_N`` 3 the figure is printed only, because the frame sync section's own bound of ``CONFIRM_N +
1`` frame lengths from the first clean symbol can pass 4. A bit counts as wrong only when its LLR is not
zero and has the wrong sign, and every unerased symbol of every frame is checked. The checks of
erasures, gaps, counters and the flushed frame are those of ``top_recovery_uw``.

False unique-word candidates after a dropout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_recovery_false_uw`` measures the recovery figure when the data near a dropout hold windows that
the correlator accepts. Every case runs at the reset frame-sync settings with the frame layout of
``top_recovery_uw``, QPSK frames (entries 0, 4, 8 and 12 of the reset mode table) at 40 dB Es/N0, 20 ppm
off ``STEP`` and with one bank loaded. One 2,000-symbol dropout ends in or just before the unique word of
sent frame 14, so that its erasure reaches that word. A planted window is a run of data symbols on one
QPSK point and its negation in the sign pattern of the unique word, so that its differential products
follow the pattern. The known symbols inside a window keep their values.

.. list-table::
   :header-rows: 1

   * - Cases (samples per symbol)
     - Unique word
     - End of the dropout
     - Planted windows
     - False candidates before the unique word of frame 15
   * - ``late_218``, ``late_230``, ``late_242``
     - 32
     - 10 ADC samples before the start of frame 14
     - data symbols 100 to 131 of frame 14
     - 1
   * - ``early_218``, ``early_226``, ``early_234``, ``early_242``
     - 32
     - 16 symbols into the unique word of frame 14
     - data symbols 10 to 41 of frame 14
     - 1
   * - ``two32_222``, ``two32_238``
     - 32
     - as in the late cases
     - data symbols 100 to 131 and 300 to 331 of frame 14
     - 3 (``two32_222``, with a window of the random data at position 245), 2 (``two32_238``)
   * - ``two64_230``, ``two64_218``
     - 64
     - as in the late cases
     - data symbols 100 to 163 and 300 to 363 of frame 14
     - 2
   * - ``two128_238``, ``two128_226``
     - 128
     - as in the late cases
     - 128 positions from data symbols 0 and 200 of frame 14, each window over a pilot block
     - 2
   * - ``after_226``, ``after_242``
     - 32
     - as in the late cases
     - positions 32 to 63 (header and data symbols 0 to 19) of frames 15 and 16
     - 0
   * - ``before_234``, ``before_218``
     - 32
     - as in the late cases
     - positions 480 to 511 of frames 15 and 16
     - 0

The generator runs the chain model over the whole waveform and applies to its on-time items both the
correlator test of the frame sync design (8-bit reduction, differential products, normalizing shift and
peak test) and the model's own test. An item counts as erased when the tag window of the matched filter
around one of its interpolator taps holds a front-end tag. The generator fails when a planted window is
erased or rejected by either test, when the erasure does not reach the unique word of frame 14, when the
unique word of frame 15 is not accepted, or when a window of the random data is accepted between the
erasure and the first planted window (the unique word of frame 15 in the ``after`` and ``before``
cases). It prints every other window of the data that is accepted.

The generator then counts the false candidates before the unique word of frame 15 by the rules of
Backup candidates in the frame sync design. Every accepted window from the end of the erasure on is a
candidate when it ends at least 4 symbols past the accepted window before it, so each planted window
and its neighbours count once. When the word leads its own group, at most four false candidates come
before it and no window at the check of a false candidate (``FRAME_LEN`` or ``FRAME_LEN + 1`` symbols
later) is accepted, the frame sync interface (Frame lock and the first frame) fixes the outcome: every
false candidate is taken and rejected once, at a pilot block or at its check, and the word of frame 15
is the acquisition. The count is then exact, as it is in every case of the table.

The post check is that of ``top_recovery_lock``. The bench reads the counters at the start of the
dropout and at the end of the run. The check prints the first clean frame in frame lengths, the frames
of the acquisition and of the lock and the rise of ``UW_UNCONFIRMED`` over the recovery. With an exact
count, it fails when the acquisition is not the unique word of frame 15, that is when lock is not
declared in frame 17, or when the rise differs from the number of false candidates. Otherwise it fails
when the rise is below the number of planted windows before the word, and the checks of
``top_recovery_lock`` bound the acquisition from below. The windows of the ``after`` and ``before``
cases lie in the confirm frames of the acquisition in frame 15, whose checks pass and so discard them
as backups, so no candidate is rejected there. In the other cases the word of frame 15 is taken once
the false candidates are rejected, from search or as a backup.

Recovery with one or two pilot blocks a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_recovery_pilots`` measures the recovery figure with frames that hold only one or two complete
pilot blocks. Every case runs at the reset frame-sync settings (``FINE_UW`` 0, ``FINE_PILOT`` 1) with
512-symbol frames, a 32-symbol unique word and ``HDR_REP`` 3, QPSK frames (entries 0, 4, 8 and 12 of the
reset mode table) at 40 dB Es/N0 with no carrier offset, 20 ppm off ``STEP``, ``DEC_STAGES`` 0 and one
bank loaded. Both builds run at the samples per symbol of the case. One 2,000-symbol dropout ends 10 ADC
samples before the start of sent frame 16, so that its tags reach that frame's unique word and the first
unique word received clean is that of frame 17.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Samples per symbol
     - ``PILOT_LEN``, ``PILOT_SPACING``
     - Pilot blocks (first position and length)
   * - ``two8``
     - 1
     - 2.26
     - 8, 200
     - 244 (8), 452 (8)
   * - ``one8``
     - 2
     - 2.42
     - 8, 300
     - 344 (8)
   * - ``two2``
     - 3
     - 2.14
     - 2, 200
     - 244 (2), 446 (2)
   * - ``one16``
     - 4
     - 2.62
     - 16, 300
     - 344 (16)
   * - ``cut16``
     - 5
     - 2.34
     - 16, 220
     - 264 (16), 500 (12, cut at the frame end)
   * - ``cut8``
     - 6
     - 2.78
     - 8, 150
     - 194 (8), 352 (8), 510 (2, cut at the frame end)

The post check is that of ``top_recovery_lock``, applied to the acquisition from reset and to the
recovery after the dropout. It fails when the lock frame of either is not delivered whole and right,
when the first clean frame after the dropout starts more than 4 frame lengths after the first clean ADC
sample, when a delivered symbol that the dropout reaches is not erased, and on the erasure, gap, order,
counter and flushed-frame checks of that test. The bench also reads ``FREQ`` at every poll. From the
poll that first reads lock to the first affected symbol of the dropout, and from the lock after the
dropout to the end of the file, the check fails when ``FREQ`` differs from the carrier offset by more
than 1/16 turn per pilot period (``PILOT_SPACING + PILOT_LEN`` symbols), and it prints the last frame in
which ``FINE`` was seen.

Loop frequency with one or two pilot blocks a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_freq_pilots`` checks the frequency bound of the fine frequency stage (1/16 turn per pilot period
from the frame in which lock is declared on) with the layouts of ``top_recovery_pilots`` that have blocks
of 8 or 16 symbols, at 10 dB Es/N0. Frames, modes, symbol clock and settings are those of that test.
Every run makes 16 acquisitions, the first from reset and each later one after a ``RELOCK``, on carrier
offsets spread evenly over -0.005 to +0.005 turn per symbol and jittered within their own share of that
range by the seed. Each later offset starts at a frame start, with the carrier phase continuous, and the
``RELOCK`` is written half a frame later at the ADC. Because of the chain latency it reaches the frame
unit 20 to 155 clocks before the unit judges the unique word of the frame in which the offset starts, so
the search takes that word. The first acquisition has 12 frames, the others 8 each and the last 4 more.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Samples per symbol
     - ``PILOT_LEN``, ``PILOT_SPACING``
     - Complete pilot blocks
   * - ``one8a``
     - 1
     - 2.42
     - 8, 300
     - 1
   * - ``one8b``
     - 2
     - 2.18
     - 8, 300
     - 1
   * - ``two8a``
     - 3
     - 2.26
     - 8, 200
     - 2
   * - ``two8b``
     - 4
     - 2.70
     - 8, 200
     - 2
   * - ``one16``
     - 5
     - 2.62
     - 16, 300
     - 1
   * - ``cut16``
     - 6
     - 2.34
     - 16, 220
     - 1 and a 12-symbol block cut at the frame end
   * - ``cut8``
     - 7
     - 2.78
     - 8, 150
     - 2 and a 2-symbol block cut at the frame end

Case ``one8b`` runs as ``top_freq_pilots_one8b`` with the generator and check of this test, because it
fails and the other cases pass.

The bench polls ``STATUS``, ``OVERFLOW_SEG``, the frame unit's ``STAT`` and ``FREQ`` and the counters
``CYCLE_SLIP`` and ``SEG_ERASE`` every 64 clocks. The polls stop 256 clocks before each ``RELOCK`` and
resume after it, so that no poll in progress delays the write past the clock that the script gives. For
each acquisition the check takes every poll from the first one after the ``RELOCK`` that reads ``STATE``
lock to the last one before the next offset reaches the ADC. It fails when ``STATE`` leaves lock in that
span, when ``FREQ`` differs from the offset by more than 1/16 turn per pilot period at any of these
polls, or when no poll from the ``RELOCK`` (from reset for the first acquisition) to the lock reads
``FINE``, because the fine stage starts at every acquisition. It prints each acquisition's largest error,
the frames after the lock in which ``FINE`` was seen and the rise of ``CYCLE_SLIP`` and ``SEG_ERASE``
over its polls.

The check also judges the data that every acquisition delivers, and each acquisition owns the sent frames
from its offset change to the next one. Frames are matched to sent frames as in ``top_recovery_lock``. A
frame with too few unerased symbols to place takes its index from a placed frame of its own lock
episode, and otherwise from the ADC clock of its first beat with the median delay of the placed frames,
helped by the mode that a frame with a decided header carries, because the modes repeat every 4 frames.
In the large build the LLR port's holds spread that delay by about a frame, so such an index can be a
frame off, which moves a wholly erased frame only within its acquisition. A frame with unerased symbols
takes the sent frame within two of that index that its decisions match best by a clear margin. A bit is
wrong when its LLR is nonzero and of the wrong sign. The check prints the erased symbols and wrong
unerased bits of every frame, and for each acquisition the frames erased whole and its bit error rate.
It fails when more than 1e-2 of an acquisition's unerased bits, and more than 4 of them, are wrong, or
when a frame with unerased symbols matches no sent frame. Gray-labelled QPSK has a bit error rate of
Q(sqrt(Es/N0)), 7.8e-4 at 10 dB, and the chain gave 0.7e-3 to 1.5e-3 over whole runs, so the bound
leaves a factor of about 7 for the phase errors that the carrier check of the data segments lets
through (a phase error of ``SEG_THRESH``, 16.9 degrees, over a whole segment gives 8.8e-3). A loop a
whole turn per pilot period off leaves about half of the bits between two references wrong. The floor
of 4 bits keeps an acquisition with few unerased bits from failing by chance, which it does less than
4e-4 of the time with up to 400 unerased bits at 1.5e-3.

The counters, the overflow rule and the flushed frame are checked as in the other script tests. The
generator also runs the fine stage of the frame sync model 400 times on the layout at 10 dB and prints
the error after each step. The 2-symbol blocks of ``two2`` are left out, because on that layout the
model's second step alone leaves about 2% of acquisitions beyond the bound at 10 dB (2,000 trials in
NumPy, outside ``make test``), so a fixed draw of 16 acquisitions would pass or fail by chance.
``top_freq_pilots_one8b`` is a known issue.

RELOCK at the unique word
~~~~~~~~~~~~~~~~~~~~~~~~~

``top_relock_word`` writes ``RELOCK`` in each clock around the one in which the frame unit judges the
unique word of a frame in lock. The ordering tables of the interface list no such meeting, so the write
must act as in any other clock: lock drops, and the acquisition that follows loads the coarse estimate
and runs the fine frequency stage. The runs are those of ``top_freq_pilots`` with 31 acquisitions on
the layouts below, except that the ``RELOCK`` of each later acquisition comes a set number of clocks
after the clock in which the on-time item of the last unique-word symbol of the frame of its offset change
leaves timing recovery (chain latency table). The 30 numbers run from 6 to 15 clocks three times over.
The clock in which the word is judged moves by a clock or two with the word's place against the clock,
so each number is used three times. Case ``turn8`` alternates between two offsets a whole turn per pilot
period apart (+0.0024 and -0.0024 turn per symbol), so that an acquisition that keeps the previous
frequency sees its pilot blocks nearly in phase.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Samples per symbol
     - ``PILOT_LEN``, ``PILOT_SPACING``
     - Offsets
   * - ``two8``
     - 8
     - 2.26
     - 8, 200
     - spread as in ``top_freq_pilots``
   * - ``cut8``
     - 9
     - 2.78
     - 8, 150
     - spread as in ``top_freq_pilots``
   * - ``turn8``
     - 10
     - 2.42
     - 8, 200
     - alternating

The check is that of ``top_freq_pilots``, with its ``FINE`` and data checks. The test is a known issue.

False candidates just before the unique word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_recovery_late_backup`` measures the recovery figure when the last false candidate before the first
clean unique word gets no pilot verdict, so that it is rejected only at its check a frame later, shortly
before the word's next frame starts (Frame lock and the first frame in the frame sync interface). Every
case runs at the reset frame-sync settings unless the table gives another, with 512-symbol frames, a
32-symbol unique word and ``HDR_REP`` 3, QPSK frames at 40 dB Es/N0, 20 ppm off ``STEP``, no carrier
offset unless the table gives one, and one bank loaded. One 2,000-symbol dropout ends 10 ADC samples
before the start of sent frame 14, so that its erasure reaches that frame's unique word and the first word received clean is that of frame 15. The
windows are planted as in ``top_recovery_false_uw``, and a window with a rotation has its points turned by
a quarter turn per symbol, so that its differential products, and with them its coarse frequency, are a
quarter turn off those of the word.

The pilot layouts give fewer than 12 pilot pairs a frame, so the pilot test never judges a candidate
before its check. A distance is counted from the last symbol of a window to the last symbol of the
unique word of frame 15. A window at a distance below 32 ends inside that word and keeps its word
symbols.

.. list-table::
   :header-rows: 1

   * - Case
     - Samples per symbol
     - Pilots (length, spacing, blocks a frame)
     - Planted windows (distance, rotation)
     - Other settings
   * - ``p4s140_adj``
     - 2.30
     - 4, 140, 3
     - 32
     - 
   * - ``p0_adj``
     - 2.42
     - none
     - 32
     - 
   * - ``p0_d28_freq``
     - 2.18
     - none
     - 28
     - carrier offset 0.002 turn per symbol
   * - ``p2b3_d24``
     - 2.26
     - 2, 150, 3
     - 24
     - 
   * - ``p2b3_d36``
     - 2.58
     - 2, 150, 3
     - 36
     - 
   * - ``p4s140_d40``
     - 2.70
     - 4, 140, 3
     - 40
     - 
   * - ``p4s140_rot``
     - 2.34
     - 4, 140, 3
     - 32 rotated
     - 
   * - ``p4s140_freq``
     - 2.22
     - 4, 140, 3
     - 32
     - carrier offset 0.002 turn per symbol
   * - ``p4s140_four``
     - 2.38
     - 4, 140, 3
     - 400, 300 rotated, 180, 32
     - 
   * - ``p2b3_three_rot``
     - 2.54
     - 2, 150, 3
     - 350, 200, 32 rotated
     - 
   * - ``p0_two_d40``
     - 2.66
     - none
     - 250 rotated, 40
     - 
   * - ``p4b2_d40_fp0``
     - 2.18
     - 4, 200, 2
     - 40
     - ``FINE_PILOT`` 0
   * - ``p2b2_d36_rot_freq_fp0``
     - 2.46
     - 2, 200, 2
     - 36 rotated
     - ``FINE_PILOT`` 0, carrier offset 0.002 turn per symbol

The two layouts of two pilot blocks a frame take ``FINE_PILOT`` 0, because the fine frequency stage
takes its pairs of blocks from one frame and ends before the lock frame only when every frame holds
``2^FINE_PILOT + 1`` complete blocks. ``top_recovery_late_backup_few`` runs such layouts at the reset
``FINE_PILOT`` of 1 in four more cases: ``p2b1_adj`` (2.50 samples per symbol, pilots 2 every 300, one
block, distance 32), ``p4b1_d36`` (2.74, 4 every 300, one block, 36), ``p4b2_d40`` (2.18, 4 every 200, two
blocks, 40) and ``p2b2_d36_rot_freq`` (2.46, 2 every 200, two blocks, 36 rotated, 0.002 turn per symbol).

``top_recovery_late_backup_far`` runs the large build alone with the word farther from the false
candidate, at distances for which the word's next frame starts less than 27 clocks after the last symbol
of the candidate's check window only at the large build's symbol rates: ``p4s140_d48`` (2.74 samples per
symbol, 48), ``p0_d56`` (2.50, no pilots, 56), ``p2b3_d60_two`` (2.42, windows at 300 and 60),
``p4s140_d64_rot`` (2.30, 64 rotated), ``p4s140_d68`` (2.26, 68) and ``p2b3_d72_freq`` (2.18, 72, 0.002 turn
per symbol). At the small build's rates these distances leave more than 27 clocks.

The generator judges every window with the correlator rule as the generator of
``top_recovery_false_uw`` does, counts the false candidates before the word by the same rules, and fails
when a planted window is erased or not accepted, when the erasure does not reach the unique word of frame
14, when the word of frame 15 is not accepted, when the layout gives 12 pilot pairs a frame or more, or
when the count is not exact. A window of the random data that is accepted before the word would count
as a false candidate, and none is in these cases. Those accepted after the word, in frame 15, are backups
of the word, which its passed check discards. The post check is that of
``top_recovery_false_uw``: it fails when lock is not declared in frame 17 from the acquisition of the
word of frame 15, when that lock frame is not delivered whole and clean, when the first clean frame starts
more than 4 frame lengths after the first clean ADC sample, when the rise of ``UW_UNCONFIRMED`` over the
recovery differs from the number of false candidates, or on any check of ``top_recovery_lock``.

Loop frequency after a late switch to a backup
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_freq_late_backup`` checks the frequency bound of the fine frequency stage (1/16 turn per pilot period
from the frame in which lock is declared on) when every acquisition is taken from a backup just after a
false candidate that is rejected only at its check, shortly before the backup's next frame starts (Frame
lock and the first frame in the frame sync interface). Every case runs at the reset frame-sync settings
with 512-symbol frames, a 32-symbol unique word and ``HDR_REP`` 3, QPSK frames (entries 0, 4, 8 and 12 of
the reset mode table) at 10 dB Es/N0, 20 ppm off ``STEP``, ``DEC_STAGES`` 0 and one bank loaded. Both builds
run at the samples per symbol of the case.

Every run makes 16 acquisitions, one every 8 frames after 8 frames in which timing and frame sync lock
from reset. Each acquisition starts with a 256-symbol dropout and a ``RELOCK`` that lands in its erasure,
and the erasure ends at most 16 symbols before a planted window, so that this window is the first candidate
of the search and no window of the random data comes before it. The window ends 24 to 40 symbols before
the end of the unique word of the next frame, at 16 of these distances in an order drawn by the seed, and
it is planted as in ``top_recovery_false_uw``. Half of the windows are turned by a quarter turn per symbol
as in ``top_recovery_late_backup``. The carrier offset changes at the start of every dropout, to offsets
spread evenly over -0.005 to +0.005 turn per symbol and jittered within their own share of that range by
the seed. At these distances and rates the word's next frame starts at most 23 clocks after the last
symbol of the candidate's check window reaches the unit, and before it at distances below 31. A last
``RELOCK`` and a dropout to the end of the file leave no frame open at the input stop.

.. list-table::
   :header-rows: 1

   * - Test and case
     - Seed
     - Samples per symbol
     - ``PILOT_LEN``, ``PILOT_SPACING``
     - Pilot blocks a frame (pairs)
   * - ``top_freq_late_backup``, ``p4s140a``
     - 1
     - 2.30
     - 4, 140
     - 3 (9)
   * - ``top_freq_late_backup``, ``p4s140b``
     - 2
     - 2.46
     - 4, 140
     - 3 (9)
   * - ``top_freq_late_backup_p0``, ``p0``
     - 3
     - 2.42
     - 0
     - none
   * - ``top_freq_late_backup_one``, ``p8s300``
     - 4
     - 2.18
     - 8, 300
     - 1 (7)

The generator runs the chain model over the whole waveform and judges every planted window and the word
after it with the correlator rule, as the generator of ``top_recovery_late_backup`` does. It fails when
a planted window is erased or not accepted, when the word is not accepted, when the false candidates
before the word, counted by the rules of Backup candidates in the frame sync design, are not exactly the
planted one, when the erasure ends more than 16 symbols before the window, when the word's next frame
starts 27 clocks or more after the candidate's check window, or when the layout gives 12 pilot pairs a
frame or more. It also runs the fine stage of the frame sync model as the generator of ``top_freq_pilots``
does and prints its errors.

The bench polls ``STATUS``, ``OVERFLOW_SEG``, the frame unit's ``STAT`` and ``FREQ``, and
``UW_UNCONFIRMED``, ``CYCLE_SLIP`` and ``SEG_ERASE`` every 64 clocks. For each acquisition the check
takes the polls from the ``RELOCK`` to the last one before the next dropout reaches the ADC, and it fails
when:

* timing lock is low at the poll before the ``RELOCK``,
* ``UW_UNCONFIRMED`` does not rise by exactly one from the poll before the ``RELOCK`` to the first poll
  that reads lock again, or a poll between them sees a return to search,
* lock is declared in another frame than frame 2 of the acquisition of the word, found from the
  measured latency as in ``top_recovery_lock``,
* ``STATE`` leaves lock before the next dropout, or
* ``FREQ`` differs from the offset by more than 1/16 turn per pilot period at any poll from the one that
  first reads lock.

With three complete pilot blocks a frame or none, a fine stage that takes its first step in frame 1 of
the acquisition ends before the lock frame (Fine frequency in the frame sync interface), so the check also
fails when the lock frame is not delivered or carries a mode other than its own. A frame whose header is
not decided takes the mode of the last decided header, here that of one of the three frames before it,
whose modes differ from its own. The check allows segments erased by the carrier check of the data
segments, which with 4-symbol pilot blocks at 10 dB erases some, and fails when the unerased part of the
lock frame is misplaced or has more than 2% of its bits wrong. With
``PILOT_LEN`` 0 the frame sync interface gives no frequency bound, so ``FREQ`` is printed in turns per
symbol and not judged, and the data of the lock frame are not judged either. With one complete block a
frame the lock frame of ``top_freq_late_backup_one`` is not judged.
The check also judges the data of the lock from reset and of every acquisition, each owning the sent
frames from the unique word that it acquires to that of the next acquisition, as the check of
``top_freq_pilots`` does and on the same bit error bound. Without pilots that bound fails, because the
loop keeps the error of the first fine step and the carrier check of the data segments is off. The
counters, the overflow rule and the flushed frame are checked as in the other script tests.

Input stop at the shortest idle timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_idle_flush_short`` sends 14 clean frames (unique word 64, layout as above) at 2.14 (small) and
2.5 (large) samples per symbol, in two cases with ``IDLE_TIMEOUT`` 1 (``t1``) and 4 (``t4``), and checks
the frame that the input-idle flush completes at the end of the file (`End of a vector file`_). At
``IDLE_TIMEOUT`` 1 in both builds and at 4 in the small build, the flag rises (64 and 256 clocks into the
stop) while the filter and timing recovery still hold items of the samples before the stop. Besides the bench's flushed-frame check, the post step computes the
first erased data symbol exactly by the flush rule of the chain latency section: ``U`` from the ADC
samples played, the symbols of the lock episode whose midpoint strobe instant (from the waveform's
symbol period and timing offset) lies before it, the windows ready, the batches of 4 (small) or 16
(large) windows, and the segment start of the carrier check. It accepts either result when a midpoint
lies within half a sample of ``U``. Every run gives one position, 384 in the small build and 256 in the
large build, and the frame leaves erased from there.

Loop hold measurement
~~~~~~~~~~~~~~~~~~~~~

``top_hold`` measures the front-end loop hold through the whole chain. The checker ``pkd_fe_ref_chk``,
bound to ``pkd_fe``, reads the hold that the loop stage applies (``u_loop.fe_ref_hold_r``) by
hierarchical reference and, with ``+holdlog=<file>``, writes every run of held groups after each reset.
It also asserts that every decision reaches the front end 1 to 16 groups ahead of the group it is for.
The post step maps loop-stage sample ``n`` to ADC sample ``n - GUARD_PRE`` and takes the centre of sent
symbol ``k`` at ADC sample ``k`` times the samples per symbol, as the waveform generator places it. A
front-end sample belongs to its nearest symbol centre. Every held range of unique word and header,
and of each pilot block, widened by ``REF_GUARD`` on both sides and merged where ranges meet, must lie
in one held run. The run must hold every sample whose position lies more than a quarter symbol inside
the range, and may reach at most ``LANES/2`` symbols, a quarter symbol and one group beyond its start
and a quarter symbol and one group beyond its end. Nothing may be held outside the ranges. The unit
tests ``fsc_hold`` and ``fsc_hold_burst`` apply the same rule to the decisions of the frame unit. The ranges from the first held run to the last are measured, at least 8 of
them. The five cases run ``DEC_STAGES`` 0 to 4: 600, 150, 60, 30 and 10 Mbaud in the large build, and
150, 30 and 10 Mbaud in the small build with 10 Mbaud also at 3 and 4 stages (4 and 2 samples per
symbol at the filter), with 512-symbol frames, pilot blocks of 16 every 128 data symbols and
``REF_GUARD`` 8. The runs near 2 samples per symbol send 40 frames, because the rate measurement after
lock takes about 10,000 symbols there, and the others 20.

Capture rings, write errors and early write data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Six top-level tests capture windows into the ring through the AXI4 memory model, most of them in
memory-sourced runs. The ring reader of ``tb_cap_player`` advances ``CAP_RD`` past every record that
``CAP_PTR`` publishes, finds each record where the ring rule of the scratchpad section places it, and
reports a ``CAP_PTR`` that the rule never reaches. Every record of a memory-sourced run must equal,
byte for byte, the record that the model builds from the network output of its window, and no beat may
reach the LLR port in such a run. A run's end is awaited for a fixed number of clocks, after which the
script reads the state it was left in, so the post check reports ``SRC_BUSY``, the counters and
``SPAD_STAT`` of a run that hangs.

``top_capture_ring`` runs six windows on one loaded bank into rings too small for two records:
``STEP`` 16 (records of 64 bytes) with ``CAP_SIZE`` 64 (case ``step16_ring64``) and ``STEP`` 32 (records
of 128 bytes) with ``CAP_SIZE`` 192 (case ``step32_ring192``). The run must end within 50,000 clocks,
many times the 500 to 700 clocks that the same windows take on a ring of eight records, with
``SRC_RESULT`` 1 and the ``SRC_DONE`` interrupt, and ``CAP_WRITTEN`` and ``CAP_DROP`` must together count
all six windows. Both rings are shorter than two records, so the commit and ``SRC_START`` must take
them, and the run must write no record and drop all six. A SEQ commit to a ring of eight
records must then apply and clear ``CAP_PTR``, ``CAP_SEQ`` and ``CAP_STOPPED``, and a second run of the
same windows must write all six. The case ``live_ring192`` captures the
output of 12 live frames at ``STEP`` 32 (``K1`` 64, ``LEAD`` 0, a one-layer network fitted by least
squares) into the 192-byte ring. Its LLR stream must decode with at most 1e-3 of its bits wrong,
``CAP_SEQ`` must count 16 windows for every frame that reached the port or the idle flush, every window
must be dropped and counted with no record written, and the SEQ commit after the run must apply.

``top_capture_werr`` runs 24 windows at ``STEP`` 16 into a ring of 32 records, so every record has an
address of its own, and the memory model answers the write burst of one record with an error: SLVERR on
record 3 (case ``slverr``) and DECERR on record 5 (``decerr``), early in the run, and SLVERR on record 22
while the last records are in flight (``slverr_late``). The run must end with ``SRC_RESULT`` 1,
``CAP_STOPPED`` set, the ``SRC_DONE``, ``CAP_ERR`` and ``CAP_DROP`` interrupts raised, the records before
the failed one published and read, ``CAP_ERR`` 1, every later window counted in ``CAP_DROP`` and
``CAP_PTR`` at the start of the failed record. No beat may reach the LLR port during the run or in the
2,000 clocks after it, which also keeps ``a_frame_start`` of the port checker quiet. A SEQ commit once
``CAP_BUSY`` is low then clears the stop, and the same windows run again with every record written.

``top_capture_early`` lets the memory model take write data before the address of its burst. ``awready``
is high on 40% of clocks and ``wready`` on every clock while the model's data buffer of 32 beats has room,
and each write response comes 1 to 60 clocks after both the address and the last beat are in. A run of
40 windows at ``STEP`` 16, a SEQ commit to ``STEP`` 32 once ``CAP_BUSY`` is low, and a run of 24 windows
must write every record of 64 and then 128 bytes. The memory model pairs data with addresses in order
and stops the run on a ``wlast`` that does not close its burst. The four cases run the same stimulus on
simulator seeds 1 to 4, which draw the bus timing, and each case fails unless the data of some burst was
complete before its address was taken.

``top_capture_after_live`` plays 14 live frames (20 in the large build) with output capture on, holds
``tready`` low over the last 3 frames (8 in the large build) and the input stop, and then keeps it low on
95% of clocks, so the demapper's segment buffer is full while the last live beats wait in the output
queue and the scratchpad's slice. The script polls ``IDLE`` back to back (``wait_bit_fast`` of the
player) and writes ``SRC_START`` as soon as it reads 1, for a run of 24 windows. Every beat on the LLR
port must belong to a closed frame with the data symbols of the layout, at most 1e-3 of the hard-decision
bits may be wrong, the start must be accepted, and the 24 records numbered from the ``CAP_SEQ`` read
before the start must be the run's own, byte for byte as the model builds them.

``top_capture_rerun`` starts runs on rings that are full, stopped or barely large enough. Each
memory-sourced run must end with ``SRC_RESULT`` 1 and the sequencer idle, ``CAP_WRITTEN``,
``CAP_DROP`` and ``CAP_ERR`` must account for every window, the write bursts must be those of the
records placed one after the other from the ``CAP_PTR`` at the start, and every record read must equal
the model's. Every poll also reads ``SPAD_STAT`` and the three counters, and from the first poll that
reads ``SRC_BUSY`` low the counters must hold their final values with ``CAP_BUSY`` low. ``tready`` is
low on 20% of clocks in runs of up to 64, and no beat may reach the LLR port. The write channels take
one of seven profiles per run, from back-to-back bursts with responses 0 to 1 clocks late to
``awready`` on 1% of clocks with the data taken first.

.. list-table::
   :header-rows: 1

   * - Case
     - Runs
   * - ``ring_sizes``
     - Every ``CAP_SIZE`` from 64 bytes to two records and 128 bytes more, at ``STEP`` 24 (records of
       64 bytes) and ``STEP`` 26 (128 bytes, every other ring 64 bytes below a 4 KB boundary), with
       the reader polling every 16, 64 or 700 clocks or held for the first 6,000 clocks
   * - ``full_start``
     - Runs started without a commit on a ring that the run before left full or one record short of
       full, at ``STEP`` 16 in a ring of 256 bytes and at ``STEP`` 32 in a ring of 832 bytes across
       4 KB. While the reader holds ``CAP_RD``, ``CAP_PTR`` and ``CAP_WRITTEN`` must show exactly the
       records that fit by the ring rule.
   * - ``split_errors``
     - 12 windows at ``STEP`` 32 with SLVERR or DECERR on the first, the second or both bursts of a
       record that crosses 4 KB (record 0, 5 or 11), also in a ring of two records with a slow reader.
       A record with two error responses counts twice in ``CAP_ERR``. After every other error run a
       run without a commit must drop all its records, and after each a run that follows a SEQ commit
       must write all of them.
   * - ``live_stop``
     - Four plays of 10 live frames at ``K1`` 64, ``LEAD`` 0 and ``STEP`` 32, each after a SEQ commit:
       input capture (records of 192 bytes) into 320 bytes and into 384 bytes across 4 KB, output
       capture with DECERR on one ring offset from frame 5 on, then a memory-sourced run without a
       commit, which must drop its six records, and output capture with the reader held into 640
       bytes, then a memory-sourced run that must wait for the reader, continue ``CAP_SEQ`` and write
       its six records as the model gives them.

In ``live_stop`` every LLR beat must belong to a frame that starts with the frame-start flag and holds
D data symbols, at most 5e-3 of the hard-decision bits may be wrong, and every window offered must be
written, dropped or failed. In output mode ``CAP_SEQ`` must count 16 windows for every frame on the
port, and in input mode the last frame may lack the windows that still waited for the store at the
restart. The sign of every nonzero LLR of a data symbol of a record read must agree with the record's
symbol, or in input mode with the model's output of the record's samples, demapped by the model.

Tile arming at the smallest window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_capture_src_k1_4`` makes a memory-sourced run of 12 windows at ``K1`` 4, ``LEAD`` 0, ``STEP`` 2
and ``BATCH`` 1, with a one-layer network of 4 inputs and 2 outputs in each bank (ReLU in bank 0, linear
in bank 1). Every pass is one tile, so the tile fetch can arm the next pass before the first one
issues, and ``pkd_seq_arm_chk`` checks the armed passes against the tiles fetched ahead of the engine.
The new samples of each window lie inside or outside the power range, so the windows take both banks.
The post check compares every record bit for bit with the model's outputs of the bank that the model's
bank choice gives, checks the record sequence and ring offsets, ``CAP_WRITTEN``, ``CAP_DROP``,
``SRC_ERR``, ``FB_ENTRY``, ``FB_WINDOW``, ``SRC_RESULT`` and the ``SRC_DONE`` interrupt, and fails when
every window took the same bank.

Geometry corners of memory-sourced runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_capture_src_sweep`` makes ten memory-sourced runs of 12 to 79 windows, one at each corner of the
SEQ geometry: ``K1`` 4, 8, 60 and 64, ``STEP`` 2, 16, 30 and 32, ``BATCH`` from 0 to ``COLS`` and
``LEAD`` from 0 to 60, which a run does not use. Before each run the frame length is committed to a
multiple of the new ``STEP``, the SEQ group is committed and both banks are loaded again, the bank that
is not primary first. Each bank holds a random network of one layer or of two to four layers with hidden
widths of 1 to 32. The windows take their banks from the power metric, with fallback on or off, and some
runs are repeated after a switch of the primary bank with no commit between them. The rings hold 2 to 16
records, the memory takes write addresses and data on 10% to 100% of clocks and answers 1 to 120 clocks
late, and the LLR port is held low at random. Every record must equal the model's output of the bank
that the model's bank choice gives, and ``CAP_WRITTEN``, ``CAP_DROP``, ``CAP_ERR``, ``SRC_ERR``,
``CAP_SEQ``, ``FB_ENTRY``, ``FB_WINDOW``, ``NO_BANK``, ``FB_REDIRECT``, ``MIXED_FB``, ``OVERFLOW_SEG``,
``SRC_RESULT`` and the ``SRC_DONE`` interrupt of every run must be as the model gives them.

Bank load wait with a narrow hidden layer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_load_wait_narrow`` requests a load of bank 1, valid and not primary, 300 clocks into a
memory-sourced run of 120 windows at ``K1`` 4, ``STEP`` 2 and ``BATCH`` 1. Both banks hold a network of
4 inputs, a hidden layer of one output and 2 outputs, and the windows take both banks. Both layers are
shorter than the wait of their batch slot after them, so the engine idles between them and the wait bound
of the interface specification is 9 x 38 + 2 + 14 = 358 clocks. ``a_load_wait_clocks`` checks it, and the
wait lasts 132 clocks in the small build and 127 in the large build, with 33 and 32 engine steps against
the step bound of 90. Every record is bit-exact to the network of the bank it names, and the load ends
with ``LOAD_RESULT`` 1.

Write data ahead of its address
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

AXI4 lets the manager complete a write burst's data before its address is taken. ``pkd_spad_cap_chk``
and ``pkd_axi4_chk`` therefore queue the addresses that wait for their data and the data bursts that
completed before their address, pair the two channels in order whichever comes first, and assert a bound
on both queues.
``spad_cap_data_first`` runs the capture writer against a memory model that takes data without waiting
for an address (scratchpad section of the design document, Verification). In its runs 3 of 233 bursts
(small build) and 12 of 500 (large build) completed before their addresses. ``top_capture_early`` runs
the same case at the top level.

Lint and elaboration
--------------------

``make lint`` runs Verilator ``-Wall`` and slang on the file list of each build with ``pkd_top`` as the top.
``make elab`` reads the same lists into Yosys with ``read_slang`` (``syn/elab.tcl``). It flattens the design and
fails on any latch, on a combinational loop and on a net that is undriven or has more than one driver. It then
elaborates ``pkd_top`` again with every unit and the reset synchronizer as a black box, and fails unless the
top holds exactly one instance of each and no other cell, so any gate or flip-flop between two units fails
the check. The reason is given in the Timing section of the synthesis guide. Each build prints one line for
each of the two checks when it passes.

Coverage
--------

``make coverage`` runs the tests of ``make test`` as a coverage build. The runner is called with
``--coverage``, so every model is compiled with ``--coverage-line`` and ``--coverage-user`` and gets the
cover modules of ``dv/coverage`` for the units it holds (``pkd_<unit>_cov.sv`` is bound to ``pkd_<unit>``).
The tests, seeds, plusargs, cases and assertions are those of ``make test``, and the runner prints the
same pass and fail tally, so one run of ``make coverage`` gives both verdicts and can take the place of
``make test`` in CI. The instrumented models run slower, so every step of a run gets twice the time-out
of its ``test.cfg``. ``PKD_COVERAGE_TESTS`` limits the build to the named tests, and ``PKD_COVERAGE_JOBS``
sets the number of runs at a time. ``make coverage-report`` checks the data of the last build again.

Every simulation leaves ``coverage.dat`` in its run folder (and ``coverage_post.dat`` when its post step
runs the model again). The runner copies them to ``build/coverage/data`` and lists every run with the
file it must have left in ``build/coverage/runs.tsv``. ``dv/coverage/report.py`` then merges them with
``verilator_coverage --write``, writes the line counts with ``verilator_coverage --write-info`` and the
annotated sources with ``verilator_coverage --annotate``, and sums the figures of each unit. A unit is a
folder of ``rtl/``, so ``rtl/common`` and ``rtl/top`` are units of their own. The figures are summed over
both builds, every instance and every run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted from
     - Checked
   * - Lines
     - The ``DA`` lines of the lcov file of ``--write-info``. A line is hit when a point on it was hit.
     - At least 90% in every unit
   * - Branches
     - Every arm of an ``if``, ``else`` or ``case`` statement, that is the points of type ``branch`` with
       comment ``if`` or ``else`` and the points of type ``line`` with comment ``if``, ``else``,
       ``elsif`` or ``case``
     - At least 90% in every unit
   * - Ternary arms
     - The points of type ``branch`` with comment ``cond_then`` or ``cond_else``
     - Reported only
   * - Cover points
     - Points of type ``user`` (a ``cover property``, named by its label) and ``covergroup`` (a bin, named
       by group, coverpoint and bin) in ``dv/coverage``
     - Every point hit by some run

The lcov file and the annotated sources repeat a branch point on every line that its arm spans and keep
a copy for each instance, so branches are counted from the merged data file, where each point is summed
over instances and runs by file, line, column and comment. An ``else`` arm of three lines, for example,
appears once in the data file and three times in the lcov file.

The report fails when:

* a run listed in ``runs.tsv`` left no data file, unless the run is KNOWN and its known failure lies in
  the generator or the simulation, which stop before the data file is written. Such a run is named in the
  report and left out of the figures,
* a line of a data file, of the lcov file, of the exclusions or of the known misses cannot be read,
* ``verilator_coverage`` exits with an error, or a point of an unknown type or comment is found in the RTL,
* a unit is below 90% of its lines or branches and is not a known miss, or a known miss now reaches 90% or
  falls below its listed figure,
* a cover point of the plan is in no data, a cover point in the data is not in the plan, or a cover point
  is hit by no run and is not a known miss, or a listed cover point is now hit.

When the runs are a subset, an exclusion or a cover point of a file that no run of the subset built is
reported and does not fail the report. The 90% rule still applies to every unit that the subset built, so a
subset that leaves one of its units below 90% fails the report. To check that new tests hit a cover point,
you can run them alone as a subset and read the hit counts in the report, which also names the known miss
of that point as stale. A failing test fails ``make coverage`` as it fails ``make test``,
and the report still runs. The data of
a failed run that reached the end of its simulation is counted. The report is printed and written to
``build/coverage/report.txt``. It names the runs it comes from and
says whether they are the whole suite or a subset. Every line and branch point that no run hit is listed
in ``build/coverage/holes.txt``.

Exclusions and known misses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Exclusions are kept in ``dv/coverage/exclusions``, one a line, as
``rtl/<file>:<line> | <kind> | <text on that line> | <reason>``. The kind is ``line`` or a point comment
(``if``, ``else``, ``elsif``, ``case``, ``cond_then``, ``cond_else``). A range
``rtl/<file>:<first>-<last>`` with the kind ``all`` drops every point of those lines, and its text must
be on the first line. A point may be excluded only when no test can reach it: a branch on a parameter
that is constant in both builds, a default that the specification rules out, a reset arm, or a constant
function that runs only at elaboration. A hole that a test can reach needs a test. When the line no
longer holds its text, or holds no such point, the exclusion is stale and the report fails, so you must
look at an exclusion again whenever its line moves.

A unit below 90% that cannot be brought up yet is listed in ``dv/coverage/known_misses`` as
``<unit> | lines | <figure> | <reason>`` (or ``branches``), and a cover point that no run hits as
``cover | <name> | <reason>``, where a group or coverpoint name stands for all its bins. The threshold of
90% is fixed in the report script. Every known miss is also a line of the README's known issues.

Cover points
~~~~~~~~~~~~

The cover modules read only the ports of the unit they are bound to. The names below are the names that
the report prints. A covergroup name stands for all of its bins.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Hit when
   * - ``cg_dmap_frame.mode``
     - ``pkd_dmap``
     - A frame of mode-table entry 0 to 15 leaves the LLR port (bins ``entry[0]`` to ``entry[15]``, the
       mode of the frame's first beat)
   * - ``cg_dmap_frame.modulation``
     - ``pkd_dmap``
     - A frame of each modulation leaves the LLR port (bins ``qpsk``, ``psk8``, ``apsk16``, ``apsk32``,
       from the mode table of the page in ``dmap_frame_page`` when the frame is done)
   * - ``c_dmap_stall_longest``
     - ``pkd_dmap``
     - ``m_axis_llr_tready`` is held low for 512 clocks while ``m_axis_llr_tvalid`` is high
   * - ``c_dmap_bank_return``
     - ``pkd_dmap``
     - Three consecutive windows into the demapper ran on banks ``b``, not ``b`` and ``b``, which is a
       fallback entry and return (or a return and entry) in consecutive windows
   * - ``cg_seq_slip.code``
     - ``pkd_seq``
     - An on-time item at a window boundary (frame position a multiple of ``STEP``) carries a skip, an
       insert or a drop code (bins ``skip``, ``insert``, ``drop``)
   * - ``cg_seq_mixed.small_split``, ``cg_seq_mixed.large_split``
     - ``pkd_seq``
     - A mixed batch has ``n`` windows on bank 0, for ``n`` from 1 to ``COLS`` - 1 of the build, taken
       from the ``WMASK`` of its two last-layer jobs. Verilator numbers the bins of an array from 0, so
       bin ``windows[k]`` counts the batches with ``k`` + 1 windows on bank 0 (``windows[0]`` to
       ``windows[2]`` small, to ``windows[14]`` large).
   * - ``cg_seq_swap.cause``
     - ``pkd_seq``
     - A ``PRIMARY`` write is refused while the named bank is invalid or under load (bins
       ``invalid_bank0``, ``invalid_bank1``, ``loading_bank0``, ``loading_bank1``)
   * - ``c_seq_swap_stalled``
     - ``pkd_seq``
     - A ``PRIMARY`` write lands after LLR backpressure has held both output-buffer slots busy
       (``pp_obuf_busy`` 3) for 256 clocks, longer than a full batch takes to drain, so a batch is stalled
   * - ``c_seq_fb_entry``
     - ``pkd_seq``
     - The hysteresis state enters FALLBACK
   * - ``cg_spad_load_err.response``
     - ``pkd_spad``
     - A load ends in error after an SLVERR or a DECERR read response of ID 0, or with no error response
       (an invalid image) (bins ``slverr``, ``decerr``, ``image``)
   * - ``c_spad_load_refused``
     - ``pkd_spad``
     - A load request is refused
   * - ``cg_regs_counter.saturated``
     - ``pkd_regs``
     - A read of counter 0 to 28 returns the top value of the block's ``CNT_W`` (bins ``counter[0]`` to
       ``counter[28]``). That value is ``0xFFFFFFFF`` in the product and ``0x3FF`` in ``regs_saturate``,
       which builds the block with 10-bit counters.
   * - ``cg_regs_irq.cleared``
     - ``pkd_regs``
     - Interrupt status bit 0 to 17 is cleared by a write of 1 to ``IRQ_STATUS`` after its source raised it
       (bins ``irq[0]`` to ``irq[17]``)
   * - ``cg_dec_stages.stages``
     - ``pkd_dec``
     - Samples pass with 0 to 4 halfband stages enabled (bins ``stages[0]`` to ``stages[4]``)
   * - ``c_str_lock``, ``c_str_loss``, ``c_str_relock``
     - ``pkd_str``
     - Timing lock is reached, lost, and reached again after a loss
   * - ``c_fsc_lock``, ``c_fsc_loss``, ``c_fsc_relock``
     - ``pkd_fsc``
     - Frame lock is reached, lost, and reached again after a loss
   * - ``c_fsc_unconfirmed``
     - ``pkd_fsc``
     - A unique-word candidate is not confirmed
   * - ``c_fsc_seg_bad``
     - ``pkd_fsc``
     - A bound of a frame started in lock has failed the carrier check of the data segments while the
       frame's later bounds are still to come

Results
~~~~~~~

The figures below come from the ``make coverage`` step of one run of ``bash .ci/run`` on a clean clone,
over the whole suite, 572 runs on 203 compiled models in both builds, with the exclusions of
``dv/coverage/exclusions``. Every run passed but the 19 runs of the listed known issues. Every simulation of
the runs, those 19 included, wrote its data, and all 577 data files are counted. There are five more files
than runs,
because the post steps of ``fsc_reset_state``, ``top_corner``, ``top_eq_gain`` and ``top_slip_block_end``
simulate again in both builds and the three script tests simulate nothing. The top holds only wiring, so it has no
point of its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Ternary arms (not checked)
   * - ``common``
     - 100.0% (206 of 206)
     - 100.0% (132 of 132)
     - 100.0% (6 of 6)
   * - ``dec``
     - 100.0% (98 of 98)
     - 100.0% (19 of 19)
     - 100.0% (6 of 6)
   * - ``dmap``
     - 100.0% (679 of 679)
     - 100.0% (207 of 207)
     - 100.0% (82 of 82)
   * - ``fe``
     - 99.4% (492 of 495)
     - 98.3% (118 of 120)
     - 96.7% (29 of 30)
   * - ``fsc``
     - 99.9% (3,017 of 3,021)
     - 99.3% (760 of 765)
     - 97.9% (190 of 194)
   * - ``mf``
     - 98.4% (610 of 620)
     - 97.3% (214 of 220)
     - 100.0% (56 of 56)
   * - ``mxe``
     - 100.0% (127 of 127)
     - 100.0% (26 of 26)
     - 100.0% (14 of 14)
   * - ``pp``
     - 100.0% (145 of 145)
     - 100.0% (48 of 48)
     - 100.0% (6 of 6)
   * - ``regs``
     - 99.2% (356 of 359)
     - 100.0% (142 of 142)
     - 100.0% (44 of 44)
   * - ``seq``
     - 99.8% (1,964 of 1,968)
     - 99.6% (543 of 545)
     - 94.8% (163 of 172)
   * - ``spad``
     - 100.0% (557 of 557)
     - 100.0% (187 of 187)
     - 100.0% (122 of 122)
   * - ``str``
     - 100.0% (945 of 945)
     - 100.0% (215 of 215)
     - 98.1% (51 of 52)
   * - Total
     - 99.7% (9,196 of 9,220)
     - 99.4% (2,611 of 2,626)
     - 98.1% (769 of 784)

The exclusions drop 110 lines, 34 branch points and 2 ternary arms, all in constant functions that run
only at elaboration: those that choose the macro tiling of the two RAM macro wrappers, and ``octants`` of
``pkd_mf_rotc``. Without them ``common`` is at 67.8% of its lines and 79.5% of its branches, and ``mf`` at
96.3% of its lines. Every cover point of the plan was hit in that run, 113 points and bins in all,
among them the counter saturation bins and the interrupt clears that ``regs_saturate`` and
``regs_irq_clear`` reach, and entry 7 of the mode table, which the second page of ``top_rate`` sends.

The list of holes below was read on an earlier run and may have moved. The remaining holes are in units above 90% and are listed in ``build/coverage/holes.txt``. Of those read
at the source, the case arms of ``pkd_seq_geo`` for segment widths that no test programs need tests. The ``default`` arm of the constant table in ``pkd_mf_ccm`` may be an exclusion once its
callers are checked. The other holes
were not examined: a rotation arm of ``pkd_mf_ccm``, two case arms of ``pkd_mf_twid``, a line of
``pkd_mf_out``, an arm each in ``pkd_fsc_acc``, ``pkd_fsc_corr``, ``pkd_fsc_pos`` and ``pkd_fsc_sync``, two
arms of ``pkd_seq_tag``, one arm of ``pkd_spad``, and three lines of ``pkd_regs``.

The saturation arms of the AGC gain in ``pkd_fe_agc`` and of the kick, increment and integrator in
``pkd_str_loop`` are reached by ``fe_loop_sat`` and ``str_loop_sat``. They drive each loop to both
limits of its state, check the value held there, and check the return against the model (the settled
AGC gain within 2% and the output power within 1%, and every kick, ``FREQ`` and ``STEP_NOW`` value of
the timing loop exactly). For the AGC the lower limit is ``AGC_GAIN_MIN``. ``fe_loop_sat`` also checks
that the gain never goes below it, that a full-scale tone at ``AGC_SHIFT`` 0 reaches it, that the gain
leaves it within 24 clocks once the input is low, and the recovery bounds of the AGC gain limits in the
front-end interface section after a full-scale burst at ``AGC_SHIFT`` 0 and at the reset AGC fields. A coverage build of the timing tests without the lock tests left two arms of
``pkd_str_nco`` unhit, the label swap and the cap of seven waiting overrun skips, and ``str_model`` now
reaches the cap with a step of 1.375 strobes per sample. These arms were checked in coverage builds of
those tests alone, not in a run of the whole suite with coverage.

Run time
~~~~~~~~

In the clean-clone run of ``bash .ci/run`` above, the tests of ``make coverage`` took 1,760 s of wall time
on 8 cores, with a layout on 2 cores and two syntheses beside them, and the report took about one minute
more. Their CPU time was 5,050 s for the model builds, 4,813 s for the simulations, 1,061 s for the
generators, 365 s for the post steps and 38 s for the script checks. A direct comparison of ``top_smoke`` in the small build, with
the plain and the coverage build run side by side, took 39.3 s and 66.9 s of CPU time to build and 8.3 s
and 10.7 s to simulate. Because ``make coverage`` also gives the pass and fail tally of ``make test``, CI
runs it in place of ``make test`` and not beside it.

Formal proofs
-------------

The SymbiYosys proofs take the unit's RTL as it is and wrap it in a small harness
(``dv/formal/<name>/pkd_<unit>_fv.sv``) that drives the inputs under stated assumptions and checks the
properties as immediate assertions. Every harness also asserts the internal state relations that make its
proof inductive, so each proof below holds in every reachable state and not only near reset. Every
property is also written as concurrent SVA in a checker bound to the same module (see the proof plan
below), and the checkers run in the simulations of ``make test``.

You run every proof with ``make formal``, or one of them with ``make formal-<name>``. Each folder of
``dv/formal`` is one proof, run by ``sby`` on the ``.sby`` file of the same name. The logs are placed in
``build/formal`` (``BUILD_DIR/formal`` when you set ``BUILD_DIR``), and the target prints one line per
proof with its mode, depth and run time. A proof passes only when ``sby`` exits with 0, its status file
reads ``PASS`` and its log ends in ``DONE (PASS, rc=0)``. A proof that fails, stays undecided or runs past
its time-out of 5 minutes fails the target, and so does a missing ``.sby`` file, log or status. The run
times below come from one ``make formal`` run with one job, which took 74 s in all. Each proof runs its
base case and its induction step as two solver processes side by side.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Size
     - Engine
     - Depth or full
     - Result
     - Make target
   * - Every accepted job issues on the schedule of the engine design (first step at
       ``max(A + 2, L + 1, L + Np - K + 1)``, no stall, drain header of row ``r`` at ``L + 3 + r``),
       drains exactly once and in order, and its last row leaves by ``A + K + N + 4 + max(2, Kp + Np)``
     - ``pkd_mxe``
     - ``ROWS`` 32, ``COLS`` 2, ``K`` 1 to 64
     - smtbmc bitwuzla, k-induction
     - full (induction depth 6)
     - pass, 7 s
     - ``make formal-mxe``
   * - Each of the three products is at most 32,512 in magnitude, every partial sum of a job of up to 64
       steps equals the exact sum of its terms and stays below 2^22, and the shadow takes that sum
     - ``pkd_mxe_pe``
     - ``ACC_W`` 32, one element
     - smtbmc bitwuzla, k-induction
     - full (induction depth 4)
     - pass, 7 s
     - ``make formal-mxe_pe``
   * - The loader never owns, and so never writes, a bank that has a read at a port or in the first read
       stage, a bank it owns is invalid and has no window in flight, a load of the valid primary bank is
       refused, and a load starts in the clock after the bank is seen free
     - ``pkd_spad``
     - ``ROWS`` 2
     - smtbmc yices, k-induction
     - full (induction depth 4)
     - pass, 3 s
     - ``make formal-spad``
   * - Across skips, inserts, dropped frames, falls of lock and tentative frames every on-time item
       forms one symbol, with its midpoint or alone and erased when the next item is on-time too, every
       kept symbol leaves the repair stage exactly once and in order, with its samples, tags and frame
       flags, each skip places one erased placeholder before its symbol
       (none when its missing symbol ended a dropped frame), each insert drops its symbol and marks the
       next entry, an item of a dropped frame places nothing or the one placeholder that completes a short
       frame before it, and the symbol queue never overflows. Every frame holds 16 entries from its first
       to its last, the one that lock leaves open completed with erased entries. Every frame not taken is
       reported in the clock and with the descriptor that the sequencer design gives, and only at its
       frame start. A tentative episode holds the window assignment until lock and
       loses no symbol when lock is declared, and without lock it is abandoned whole and its frame is
       reported exactly once.
     - ``pkd_seq_in``, ``pkd_seq_pair``
     - ``LANES`` 1, 16-symbol frame
     - smtbmc bitwuzla, k-induction
     - full (induction depth 4)
     - pass, 7 s
     - ``make formal-seq_in``
   * - The same in the large build, whose repair stage pairs up to four items and places up to two
       symbols and two placeholders in a clock, and the symbol queue never holds more than 11 entries
     - ``pkd_seq_in``, ``pkd_seq_pair``
     - ``LANES`` 4, 16-symbol frame
     - smtbmc bitwuzla, k-induction
     - full (induction depth 4)
     - pass, 34 s
     - ``make formal-seq_in4``
   * - A batch slot keeps the banks of its windows while it is active, a window keeps its bank in the
       open batch or in the next one when it arrives as its batch closes, the open batch never exceeds its
       size, every job is for an active slot that has windows on the job's bank and shows that
       bank in use, a last-layer job writes only windows of its bank, and a batch without a bank closes
       only by a bypass that writes nothing, and a window is offered for assignment exactly when its
       segments were complete in the clock before, across the wrap of the window numbers
     - ``pkd_seq_batq``, ``pkd_seq_issue``
     - ``COLS`` 2, 16 segments, ``IDX_W`` 8, networks of 1 or 2 layers
     - smtbmc bitwuzla, k-induction
     - full (induction depth 6)
     - pass, 23 s
     - ``make formal-seq_bank``
   * - A window is assigned only a bank that is valid and not under load request in its assignment
       clock, a window waiting at the head holds only such banks, and the primary bank changes only to
       such a bank
     - ``pkd_seq_fb``
     - ``REC_DEPTH`` 4
     - smtbmc yices, k-induction
     - full (induction depth 3)
     - pass, 1 s
     - ``make formal-seq_fb``
   * - From the first clock of a load request, a bank that no window uses stays unused and a bank seen
       free stays free until the load ends, and the bank is free (``seq_bank_free`` high) once each batch
       slot has closed four batches since the request
     - ``pkd_seq_batq``, ``pkd_seq_issue``
     - ``COLS`` 2, 16 segments, networks of 1 or 2 layers
     - smtbmc yices, k-induction
     - full (induction depth 4)
     - pass, 2 s
     - ``make formal-seq_load``

Proof plan
~~~~~~~~~~

The proof paragraph of the requirements names four properties. The table maps each to its proofs and
states what is left unproved.

.. list-table::
   :header-rows: 1

   * - Required property
     - Proofs
     - Not proved
   * - The sequencer never loses, duplicates or reorders a symbol across slips at small window sizes
     - ``seq_in`` (small build) and ``seq_in4`` (large build), both full
     - The window store, the windows and batches, the tag queue, a frame dropped whole for lack of record
       queue room (the room is held high in the harness), and the use of the window hold and of the
       sequencer clear after an abandoned episode by the units behind ``pkd_seq_in``. The
       ``seq_stream``, ``seq_model``, ``seq_wrap``, ``seq_dense`` and ``seq_lock_idle`` tests cover them
       in simulation.
   * - Every issued job completes within a stated bound
     - ``mxe`` (last row by ``A + K + N + 4 + max(2, Kp + Np)``), and ``seq_load`` for the wait of a
       bank load, counted in batch closes
     - The drain through post-processing and the output buffer, and a bound in clocks on the bank-load
       wait
   * - The loader never writes a bank that the engine is reading
     - ``spad``, with ``seq_fb`` and ``seq_load`` for the sequencer's side of the first ownership rule
     - The other two ownership rules on the sequencer
   * - The accumulator width suffices for the largest dot product
     - ``mxe_pe`` (every partial sum of up to 64 steps below 2^22 in 32 bits)
     - The tighter 22-bit limit of the three-multiply identity, checked in simulation only

Every proof is full, and each of its properties has a concurrent twin in simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Induction depth
     - SVA twins (checker, bound module)
   * - ``mxe``
     - 6
     - ``fv_first_step``, ``fv_first_due``, ``fv_drain_job``, ``drain_start``, ``drain_follows``,
       ``drain_order``, ``drain_end``, ``shadow_free`` and ``idle_quiet`` (``pkd_mxe_chk``, ``pkd_mxe``)
   * - ``mxe_pe``
     - 4
     - ``term_bound``, ``step_bound``, ``acc_bound`` and ``fv_acc_exact`` (``pkd_mxe_pe_chk``,
       ``pkd_mxe_pe``)
   * - ``spad``
     - 4
     - ``own_no_read``, ``own_req``, ``own_invalid``, ``read_valid``, ``start_prompt``,
       ``fv_write_no_read`` and ``fv_owner_request`` (``pkd_spad_chk``), ``fv_primary_refused``
       (``pkd_spad_load_fv_chk``), both bound to ``pkd_spad``
   * - ``seq_in``, ``seq_in4``
     - 4
     - ``fv_ref_entries`` and ``fv_tent_hold`` (``pkd_seq_in_ref_chk``), ``fv_queue_order``,
       ``fv_repair_count`` and ``fv_frame_flags`` (``pkd_seq_in_fv_chk``), ``a_abort_alone``,
       ``a_start_kept``, ``fv_abort_report``, ``fv_trial_quiet`` and ``a_hold_trial``
       (``pkd_seq_in_untaken_chk``), all
       bound to ``pkd_seq_in``, ``a_pair_every_on`` and ``fv_report_first`` (``pkd_seq_pair_chk``,
       ``pkd_seq_pair``) and ``a_in_fifo`` (``pkd_seq_chk``, ``pkd_seq``)
   * - ``seq_bank``
     - 6
     - ``a_win_bank``, ``a_win_nobank``, ``a_job_bank`` and ``a_job_owned`` (``pkd_seq_chk``,
       ``pkd_seq``)
   * - ``seq_fb``
     - 3
     - ``fv_as_usable`` and ``fv_head_usable`` (``pkd_seq_fb_fv_chk``, ``pkd_seq_fb``), and
       ``a_bank_usable`` (``pkd_seq_chk``)
   * - ``seq_load``
     - 4
     - ``fv_free_by_closes``, ``fv_free_holds`` and ``fv_swap_usable`` (``pkd_seq_load_fv_chk``,
       ``pkd_seq``)

Three twins are weaker than their proofs. The engine harness asserts exactly when ``mxe_idle`` is high,
while ``idle_quiet`` only checks that an idle engine issues and drains nothing. The sequencer harness
compares every report of a frame not taken with its reference in clock and descriptor, while in
simulation ``fv_abort_report``, ``fv_trial_quiet``, ``fv_report_first`` and ``a_start_kept`` check the
report of an abandoned episode, that no frame is reported while an episode is undecided, that a formed
frame start is a frame's first item and that each one is either taken or reported in its clock, and the
scenarios of ``seq_lock_idle`` and ``seq_skip_start`` check the clocks or the descriptors of the reports
they expect. ``fv_ref_entries`` is
placed in ``dv/checkers/pkd_seq_in_chk.sv``, which every test that binds ``pkd_seq_chk.sv`` also binds.

Assumptions and scope
~~~~~~~~~~~~~~~~~~~~~

The engine harness offers only legal jobs (``K`` 1 to 64, ``N`` 1 to ``ROWS``, ``WCNT`` 1 to ``COLS``)
and holds an offered job until it is taken. Reset may be asserted in any clock. ``Kp`` and ``Np`` belong
to the job accepted just before, and are taken as zero after reset. The job controller does not depend on
``COLS``, and the proof holds at the full row count, so it covers the schedule of both builds. The bound is
also checked in simulation by ``fv_first_step``, ``fv_first_due`` and ``fv_drain_job`` in
``pkd_mxe_chk``, beside the existing ``shadow_free`` and ``drain_*`` assertions.

The element harness drives weights in -127 to 127, any INT8 activations, and the pre-additions of the
array. A job starts with a first step and has at most 64 steps. The proof bounds each product and then
the sums by the triangle inequality, 64 x 2 x 32,512 = 4,161,536, which is below 2^22. The tighter limit
of the engine design, 2,080,768 in 22 bits, rests on the three-multiply identity, which the solvers did
not decide within the time-out. That identity and the tighter limit are checked in simulation by
``term_bound`` and ``acc_bound`` of ``pkd_mxe_pe_chk``, and by the bit-exact ``mxe_engine`` test. The
exact-sum property runs in simulation as ``fv_acc_exact``.

The scratchpad harness replaces the sequencer, the engine and post-processing by a model that follows
the three ownership rules of the scratchpad design: no window is assigned to a bank after the first clock
of its load request or while it is invalid, ``seq_bank_free`` is low from the clock after an assignment
until the window is released, and every read of a bank falls while one of its windows is in flight. The
free bit may also be low at other times. The AXI4 inputs, the control words, the primary bank and the
image contents are unconstrained, and reset may be asserted in any clock. The properties run in
simulation as ``own_no_read``, ``own_req``, ``own_invalid``, ``read_valid``, ``start_prompt``,
``fv_write_no_read`` and ``fv_owner_request`` of ``pkd_spad_chk``, and ``fv_primary_refused`` of
``pkd_spad_load_fv_chk`` (in the scratchpad's checker file). The sequencer's side of the first rule is
proved by the bank choice and load wait proofs below. The other two rules are not proved on the
sequencer.

The sequencer proofs cover the repair stage and its symbol queue, the part that handles slips, lock and
tentative frames, with one harness for both builds (``LANES`` 1 in ``seq_in`` and 4 in ``seq_in4``).
Reset is applied only at the start, the record queue room is held high, the quantizer shift is 0 with
samples inside INT8, and up to ``LANES`` items arrive in a clock. ``fsc_lock``, ``fsc_tentative``, the
start permission (``seq_start_ok``), the restart, the SEQ commit (``reg_cmt_seq``) and the descriptor
indices are free in every clock, within the frame unit's rules and the commit rule below, and any item may be at any frame position. In the large build an
on-time item follows another on-time item only as the first item of a clock after at least one clock
without items, as the timing unit delivers them at ``RESTART``, and midpoints may come anywhere. In the
small build on-time and midpoint items come in any order. Items may carry every slip code, code 3 of a
dropped frame included. The frame layout is tied to a constant 16-symbol frame, so a 4-bit count follows
the frame position.

The frame unit's rules are those of its port table and of Frame lock and the first frame in the frame
sync section of the interface specification. A frame start here is an on-time item whose frame position
lies below its flywheel step, as Lock episodes and frames in the sequencer section of the interface
specification gives (position 0 with no slip or a skip, position 1 with a skip).

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason in the frame unit
   * - ``fsc_lock`` and ``fsc_tentative`` are never high in one clock.
     - A tentative frame is open only in confirm, and its items never carry ``fsc_lock``.
   * - ``fsc_tentative`` rises only after a clock in which both flags are low.
     - The unit reaches confirm only from search, and both flags are registered from its state.
   * - The last on-time item before the rise of ``fsc_tentative`` is not a frame start.
     - The flag rises with the items of the clock in which the flywheel passes the end of the frame
       before, so the tentative frame's first item comes with the flag or after it.
   * - From the rise of ``fsc_tentative`` up to the clock of its fall the items hold at most one frame
       start.
     - The tentative frame ends at its unique-word check or earlier, long before the next frame
       starts in frames of at least 256 symbols.
   * - A frame start never follows another frame start.
     - The flywheel moves the position by a whole frame from one frame start to the next.

Nothing else ties the flags together. ``fsc_tentative`` may fall with ``fsc_lock`` rising in the same
clock (lock declared in the frame) or with both flags low (the frame given up), and ``fsc_lock`` may rise
or fall in any clock, in the middle of a frame included.

A SEQ commit comes only when the repair stage was waiting two clocks before, and never with the start
permission, because the register block applies a commit only after a clock with ``seq_idle`` set and the
commit withdraws the permission in the sequencer. In the clock of a commit that meets an episode no other
frame start forms and no held frame start is reported, because that episode started at most two clocks
before and frames are at least 256 symbols long.

The harness delays the items and the flags by the three input registers of the unit, pairs the items as
the sequencer design gives, repairs them as its slip table gives, completes the open frame with erased
entries at a fall of lock, keeps or abandons a tentative episode, abandons an episode that a commit
meets, and derives each frame not taken with
the clock and descriptor of its report. Every expected entry is numbered, and one entry chosen at random
is followed to the output, so a loss, a duplicate or a reordering shows as a mismatch at some number. An
abandoned episode drops the numbers of every entry that has not left. Beyond the slip table, the harness
proves that a word never starts a frame in its second entry or ends one in its first,
that every frame the unit pushes has its first and last entries 16 entries apart and that the frame open
at a fall of lock is complete when the unit reports its end, which keeps the frame counts in step across
the fall. It proves that every report of a frame not taken comes in the clock and with the descriptor of
its reference and names a frame start, so no frame is reported twice,
and that an abandoned episode is reported in the clock after it, with the descriptor of its first symbol,
while no frame is reported as long as the episode is undecided. For the window assignment it proves that
``seq_in_hold`` is high exactly from the clock after a tentative episode starts until lock reaches the
repair stage or until the clock after the abandonment, that an entry of an undecided tentative frame
leaves only while the hold is high, and that no entry of a frame that ended without lock leaves after the
clock in which the fall reaches the repair stage. Beside the properties, the harness asserts that each
input register, the pairing register and the paired symbols hold the delayed items and flags, that the
items in its delay stages keep the order it assumes, that no clock closes more symbols than the pairing
stage has slots, that the repair state, tentative episode and frame position equal its own, that the
held item and the repair state agree with the frame unit's rules, and that the queue holds the followed
entry at its place, which makes the proof inductive. As the room is held high, it asserts that no frame
is dropped whole, so the drop of a frame that finds no room is not proved. Symbol types and the
descriptors of the entries are not checked. The harness ends at the ports of ``pkd_seq_in``, so that no
window of an abandoned episode is assigned rests also on the bank choice, which offers no window while
``seq_in_hold`` is high, and on the sequencer clear in the clock after ``seq_in_abort``, which are not
part of the proof.

In the large build a clock can carry two symbols with a skip each, which places four entries against the
two that the queue gives back. The timing unit delivers no more than the symbol rate, so the harness
assumes that the entries placed (symbols and placeholders) exceed two per clock by at most 8 over any run
of clocks. The proof shows that the queue then holds at most 11 of its 16 entries. The small build places
at most two entries a clock, which the queue gives back, and needs no such bound. A cover run of the same
harness (``mode cover``, not part of ``make formal``) reaches a skip placeholder and an insert mark at
the output, a placeholder for a dropped frame, a frame wrap, a clock with the most entries placed, a
symbol that forms alone in a clock without items, a tentative episode kept at lock while a word leaves,
an abandoned episode with entries in flight, an erased entry that ends a frame after loss of lock at the
output, the report of a frame start held at a fall of lock, and an episode that starts with the
placeholder of a skipped position 0, all by clock 15 in the small build
(depth 30) and by clock 14 in the large one (depth 16).

In simulation, ``fv_ref_entries`` of ``pkd_seq_in_ref_chk`` follows the same pairing and slip table from
the ports of ``pkd_seq_in``, with the configured frame length and quantizer shift, and checks the frame
flags of every word. It also runs across
loss of lock, where it expects the erased entries that complete the open frame and takes an item held at
the fall of lock, and an inserted item after it, as no frame start, across tentative
episodes, which it keeps at lock or empties its expected queue for, and across frames dropped whole for
lack of record queue room
(``seq_room_ok`` low at the frame's first entry), whose items it expects to place nothing up to the next
frame start, and it stops comparing after a restart that it cannot place (one given before the unit
reports its end). ``fv_queue_order`` and ``fv_repair_count`` of ``pkd_seq_in_fv_chk`` check that the
queue gives its entries back in the order they were placed and that each symbol in lock places the number
of entries that its slip code and the frame position give, outside frames dropped whole, and
``fv_frame_flags`` checks the first and last marks of every frame placed and that the repair ends only on
a complete frame.

The bank proof drives the batch former alone. A window assignment can arrive in any clock with any bank,
has-bank bit and primary bank, and it is held until the batch former takes it, as the bank choice holds
it. Segments complete one at a time and each is real until the writer reports the end of the episode,
after which no segment completes. The tile fetch takes any offered pass and reports it done in the next
clock, the engine takes jobs at any time, and a slot closes only after its last job was taken or its
bypass was accepted. The fill-mark input and the output-buffer busy flags are free. Reset is applied only
at the start. The harness drives the batch former (``pkd_seq_batq``) and the job issue (``pkd_seq_issue``) through
their ports. Two checkers of the harness, bound to these modules, assert on their own state that the held
job and the bypass close belong to an active slot, that every slot and queued batch record matches the
banks of its windows, and that the assignment stays behind the writer and as far ahead of the released
windows as the open and queued batches hold, which makes the proof inductive. A cover run of the same harness (``mode cover``, depth 16, not part of
``make formal``) reaches a bypass close at clock 10 and the second network's last layer of a mixed batch
at clock 12. Window numbers are 8 bits wide in this harness, so they wrap every 256 windows. The
segment count wraps with them and stays less than 32 segments ahead of the windows released to the
writer, as the ring bounds it in the sequencer. The window-to-exit bank rule is also asserted in
simulation by ``a_batch_banks`` of ``pkd_seq_batq_chk``, ``a_win_bank`` and ``a_win_nobank`` of
``pkd_seq_tag_chk``, and ``a_job_bank`` and ``a_job_owned`` of ``pkd_seq_chk``.

Bank load wait
~~~~~~~~~~~~~~

A bank load waits in ``WAIT`` until ``seq_bank_free`` of its bank is high. At the request the bank can be
in use by at most eight batches: the two in the batch slots, four in the batch queue, the open batch, and
the batch that a window held in the assignment register starts when the open batch is full. Batches enter
the slots in turn, so four of them are bound for each slot, and from the first clock of the request no
window takes the bank. The bank is therefore free from the second clock after the fourth close of the
later slot, counted from the request, and the loader enters ``RUN`` one clock later. The bound is exact at
this size. A run of the same harness with three closes per slot in place of four (abc bmc3, not part of
``make formal``) fails at clock 27 with the bank still in use. Two batches plus the job completion bound,
as the scratchpad design states, are not enough when the batch queue is full.

The proof is in two parts. The bank choice proof drives ``pkd_seq_fb`` with free inputs and shows that no
window takes a bank that is invalid or under load request in its assignment clock, and that the primary
bank changes only to such a bank. The load wait proof drives the batch former and the job issue through their ports with an assignment model
that follows that rule, a loader model with the states ``IDLE``, ``WAIT`` and ``RUN`` of the scratchpad
design (a request of any bank in any clock while idle, ``RUN`` in the clock after the bank is seen free
from the second clock of ``WAIT``, and a free load length and outcome), and ``seq_bank_free`` registered
from ``seq_bank_used`` as the sequencer does. Every segment of an episode of 32,752 windows is complete
from reset, so a window waits only for the assignment and the batch former. The tile fetch, the engine and
post-processing are free as in the bank proof, so the bound holds for every job and close timing. The
harness states the position of the last batch that uses the bank in each slot's order and asserts that it
plus the closes counted since the request never exceed four, which makes the proof inductive. That lemma
ties the harness's load target and close counts to the queue and slot state of both modules, so it reads
that state by hierarchical path. The properties themselves use ports only. A
reachability run of the same harness (abc bmc3, not part of ``make formal``) reaches a wait with four
closes in each slot at clock 32.

In clocks, at most nine batches run jobs during a wait (four per slot and the fifth of the slot that
closes its fourth first), so the engine takes at most nine batches' steps. A layer shorter than the wait
of its batch slot after it adds half the difference to each batch, which gives the bound ``W`` of the
interface specification, 1,038 clocks for the reference network. The bound is not proved in clocks.
``a_load_wait_clocks`` asserts it in every wait, and ``a_load_wait`` of
``pkd_seq_chk`` checks its step form in every simulation that binds the checker, top-level tests included:
the step requests (``mxe_act_rd_en``) of every wait stay within nine times the steps of one batch of the
networks valid at the request. A clock in which the engine takes no step lengthens a wait by one clock, so
the wait still has no bound in clocks while the output buffer is held full or the input stops.

In simulation, ``fv_free_by_closes``, ``fv_free_holds`` and
``fv_swap_usable`` of ``pkd_seq_load_fv_chk`` (bound to ``pkd_seq``) and ``fv_as_usable`` and
``fv_head_usable`` of ``pkd_seq_fb_fv_chk`` (bound to ``pkd_seq_fb``) check the same rules, beside
``a_bank_usable`` of ``pkd_seq_fb_chk``.

Mutants
-------

Planted faults show that the tests catch a wrong line of RTL. Every row of ``dv/mutants/mutants.tsv`` is
a deliberate bug of one line: the file, the line number, the old and the new text of the line, and the one
test and build that must catch it, which is the unit's own test where one exists, to keep the run short.
``make mutants`` copies ``rtl/`` and ``dv/`` of each row into a temporary folder outside the repository,
replaces the old line by the new one there and runs the row's test on that copy. The repository itself is
never changed. The old text must stand at the given line, or exactly once in the file when the line has
moved, and a row whose old text is not found fails the run.

A mutant is killed when its test fails for a reason other than its build, which includes a failed check, a
failed assertion, a testbench watchdog and a failed post step. A build error, the runner's time-out and
the script's limit of 900 s per mutant are no kill. Every test of the table also runs once on the
unchanged tree, and a failure there fails the run. A test with a ``known_issue`` line does not pass on the
unchanged tree, so it cannot judge a mutant, and a row that names one ends in error. A survivor gets a new test that kills it, or a proof of
equivalence by eqy (check ``eqy`` in its row, with the eqy script ``dv/mutants/<id>.eqy``), or a waiver
whose reason starts the row's note with ``waived:``. At most two rows may be waived, and a survivor is never
drawn again.

You run the table with ``make mutants``. It runs the mutants and the unchanged tests in parallel, one per
core and at most 8 (``MUTANT_JOBS`` sets the number), prints a line for each mutant as it ends and then
the counts of killed, survived, proved and waived mutants, and fails on any survivor that is neither
proved nor waived. ``make mutant-<id>`` runs one row. The logs are placed in ``build/mutants``, and the log of a
mutant ends with the last 200 lines of its test's own log, because the copy is removed after the run.

Drawing the lines
~~~~~~~~~~~~~~~~~

The 30 lines are shared among the eleven units by size. Every unit gets one, and the other 19 go by
largest remainder over the lines of logic of the unit (non-blank lines outside comments in
``rtl/<unit>/*.v``, counted on commit ``f23f43a``). ``rtl/top`` and ``rtl/common`` belong to no unit
and get no share. Half of the lines are control lines. The pool of a unit
is every line with an assignment or a condition, and a pool line is a control line when it holds a
condition, a comparison, or the name of a state, counter, handshake or enable. The header of the table
gives the exact patterns, and ``shuf`` draws from each pool with a fixed random source:

.. code-block:: text

   grep -nE "$LOGIC" rtl/UNIT/*.v | grep -vE "$SKIP" | grep -E "$CONTROL" \
     | shuf -n N --random-source=<(yes pkd_mutants)

The data lines are drawn the same way with ``grep -vE "$CONTROL"``. A unit whose RTL is still changing
is drawn later, once, on the tree of that draw, and the table below gives the commit of every draw. The
RTL of ``seq`` is still changing, so its five lines are still to be drawn. When the tree moves under a
drawn row, the row keeps its line number and its note says where the old text now lies.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines of logic
     - Share
     - Control, data
     - Drawn on
   * - ``fe``
     - 1,166
     - 2
     - 1, 1
     - ``cba1b21``
   * - ``dec``
     - 280
     - 1
     - 0, 1
     - ``f23f43a``
   * - ``mf``
     - 2,135
     - 3
     - 2, 1
     - ``f23f43a``
   * - ``str``
     - 1,862
     - 3
     - 2, 1
     - ``cba1b21``
   * - ``fsc``
     - 4,200
     - 5
     - 2, 3
     - ``cba1b21``
   * - ``seq``
     - 4,501
     - 5
     - 3, 2
     - ``11540e4``
   * - ``mxe``
     - 437
     - 1
     - 1, 0
     - ``f23f43a``
   * - ``pp``
     - 683
     - 2
     - 1, 1
     - ``f23f43a``
   * - ``spad``
     - 2,397
     - 3
     - 1, 2
     - ``2936dde``
   * - ``dmap``
     - 1,709
     - 3
     - 1, 2
     - ``f23f43a``
   * - ``regs``
     - 1,646
     - 2
     - 1, 1
     - ``2936dde``

Results
~~~~~~~

The ``make mutants`` step of the clean-clone run of ``bash .ci/run`` ran all 30 mutants, 15 control and 15
data lines, 8 at a time. 28 were killed, none survived or was proved equivalent, and 2 are waived
(``dmap_3`` and ``seq_5``). Every unchanged test of the table passed in the same run. The table below
lists the first 25 rows and their outcomes, and the five ``seq`` rows follow in a table of their own.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Line
     - New text
     - Test
     - Outcome
   * - ``mxe_1`` (control)
     - ``pkd_mxe_ctl.v`` line 195
     - ``mxe_drn_valid_nx = 1'b0;``
     - ``mxe_model``, small
     - killed
   * - ``pp_1`` (control)
     - ``pkd_pp_obuf.v`` line 189
     - ``if (pp_ob_vld_s1) begin``
     - ``pp_model``, small
     - killed
   * - ``pp_2`` (data)
     - ``pkd_pp_rq.v`` line 53
     - ``pp_hi_s5 <= $signed({1'b0, pp_sum_s4[31:16]}) * $signed({1'b0, pp_scale_s4});``
     - ``pp_model``, small
     - killed
   * - ``dmap_1`` (control)
     - ``pkd_dmap_nvar.v`` line 224
     - ``dmap_blk_done <= 1'b1;``
     - ``dmap_model``, small
     - killed
   * - ``dmap_2`` (data)
     - ``pkd_dmap_build.v`` line 224
     - ``6'd9: sine_lookup = 15'd5266;``
     - ``dmap_model``, small
     - killed
   * - ``dmap_3`` (data)
     - ``pkd_dmap.v`` line 280
     - ``dmap_fstart_s0 <= 1'b1;``
     - ``dmap_model``, small
     - waived
   * - ``dec_1`` (data)
     - ``pkd_dec_hb.v`` line 203
     - ``out_s5 <= rounded[SMP_W:1];``
     - ``dec_exact``, small
     - killed
   * - ``mf_1`` (control)
     - ``pkd_mf_in.v`` line 207
     - ``mf_fft_valid   <= mf_rd_valid;``
     - ``mf_gaps``, large
     - killed
   * - ``mf_2`` (control)
     - ``pkd_mf.v`` line 122
     - ``wire mf_out_late = (mf_time_pos > OUT_EDGE);``
     - ``mf_model``, small
     - killed
   * - ``mf_3`` (data)
     - ``pkd_mf_ccm.v`` line 320
     - ``mf_a_turn  = mf_im_neg;``
     - ``mf_model``, small
     - killed
   * - ``spad_1`` (control)
     - ``pkd_spad_cap_write.v`` line 279
     - ``end else if (spad_cap_gen_issue) begin``
     - ``spad_cap``, small
     - killed
   * - ``spad_2`` (data)
     - ``pkd_spad.v`` line 294
     - ``assign m_axi_awburst = 2'b00;``
     - ``spad_cap``, small
     - killed
   * - ``spad_3`` (data)
     - ``pkd_spad_cap_write.v`` line 240
     - ``spad_cap_awlines <= spad_cap_lines0;``
     - ``spad_cap_split``, small
     - killed
   * - ``regs_1`` (control)
     - ``pkd_regs_commit.v`` line 252
     - ``if (cmt_broken[GRP_FRAME]) begin``
     - ``regs_commit``, small
     - killed
   * - ``regs_2`` (data)
     - ``pkd_regs_commit.v`` line 255
     - ``cmt_err_seq <= cmt_err_seq;``
     - ``regs_commit``, small
     - killed
   * - ``fe_1`` (control)
     - ``pkd_fe_loop.v`` line 178
     - ``fe_valid_s10 <= 1'b1;``
     - ``fe_exact``, small
     - killed
   * - ``fe_2`` (data)
     - ``pkd_fe_loop.v`` line 107
     - ``fe_dc_shift <= {1'b0, cfg_dc_shift};``
     - ``fe_rates``, small
     - killed
   * - ``str_1`` (control)
     - ``pkd_str_lock.v`` line 240
     - ``str_t_v[k] = {TERM_W{1'b0}};``
     - ``str_lock_exact``, small
     - killed
   * - ``str_2`` (control)
     - ``pkd_str.v`` line 113
     - ``str_lock_on_r <= reg_str_cfg[PKD_STR_LOCK_OFF_LSB+:PKD_STR_LOCK_OFF_W];``
     - ``str_lock_rule``, small
     - killed
   * - ``str_3`` (data)
     - ``pkd_str_loop.v`` line 185
     - ``str_err_ok_g1 <= {LANES{1'b1}};``
     - ``str_gardner``, small
     - killed
   * - ``fsc_1`` (control)
     - ``pkd_fsc_car.v`` line 392
     - ``wire fsc_car_is_uw = fsc_car_ang_m && fsc_car_ang_tag[TAG_LOCK] && (fsc_car_ang_tag[2:0] == KIND_UW)``
     - ``fsc_confirm_loop``, small
     - killed
   * - ``fsc_2`` (control)
     - ``pkd_fsc_sync.v`` line 93
     - ``if (fsc_state != PKD_FSC_STATE_LOCK) begin``
     - ``fsc_confirm_loop``, small
     - killed
   * - ``fsc_3`` (data)
     - ``pkd_fsc_fine.v`` line 265
     - ``fsc_fine_dw <= fsc_fine_scaled[32:1];``
     - ``fsc_fine``, small
     - killed
   * - ``fsc_4`` (data)
     - ``pkd_fsc_pos.v`` line 142
     - ``fsc_i_s0 <= str_t2_q;``
     - ``fsc_carrier``, small
     - killed
   * - ``fsc_5`` (data)
     - ``pkd_fsc_acc.v`` line 392
     - ``fsc_acc_s2_q <= fsc_acc_a_h2_q - fsc_acc_c_h2_q;``
     - ``fsc_confirm_loop``, small
     - killed

Two mutants survived their first test. ``mf_1`` makes the transform input valid one clock early. By the
timing of the input stage it can change the output only when a block closes in the clock in which an empty
transform slot starts, so that the block starts at once one clock later, and the blocks of ``mf_model``
do not meet that case. The new ``mf_gaps`` test sends 32 blocks, each with an idle gap after it, and every
block and its gap take one clock more than a whole number of slots, so that the closes walk through every
position of the slot. It compares every output sample with
the model and kills ``mf_1``. It runs in the large build only, because the small build's slot of 128 clocks
would need more clock lines than the bench holds. ``dmap_3`` sets the frame-start bit of the demapper's
first stage in reset, while the valid bit of that stage is low. Every use of the bit passes the 14-stage
flag pipeline and is gated by the valid bit of the last stage, so no port can see it. An eqy proof needs
that pipeline and the packer as one sequential partition with more than 14 clocks of induction. A run at
depth 20 had checked 2 clocks after 100 s and was stopped, and two runs with abc pdr did not decide the
partition within 5 minutes, so the mutant is waived with that reason in its row.

The five mutants of ``spad`` and ``regs`` were killed by their first test. ``spad_cap`` killed
``spad_3`` on one narrow case only, because its records have two lines, so ``spad_3`` now runs against
``spad_cap_split``, which writes input records of every length across 4 KB boundaries at every line offset
and fails on the mutant at its first split record of two lines.

The ten mutants of ``fe``, ``str`` and ``fsc`` were drawn on ``cba1b21``. Each runs against the shortest
test of its unit that reaches the line and passes on the unchanged tree. ``fe_smoke`` passes with
``fe_1``, so ``fe_1`` runs against ``fe_exact``, which checks every output clock from the first clock
after reset. ``fe_2`` changes the DC loop shift only when decimation stages are set, and ``fe_rates`` is
the only front-end test that sets them. ``fsc_3`` lies in the fine frequency stage, which only
``fsc_fine`` and ``fsc_freq_step`` enable. ``fsc_freq_step`` runs as four cases and gives no single
result line, so ``fsc_3`` runs against ``fsc_fine``, the longest row of the table.

Four of the ten needed a new test. ``str_events`` and ``str_lock`` fail on ``cba1b21`` without any mutant,
because the timing harness leaves ``fe_input_idle`` unconnected and its random initial value holds the
lock low, so no row uses them.

* ``str_1`` clears the saturated Gardner magnitude of the lock detector. The limit is reached only when
  both products reach 2^30, with rail items on both sides. The new ``str_lock_exact`` test drives
  ``pkd_str_lock`` alone with timed, swapped, noise and full-scale item streams, with broken alternation,
  tags and skips, in three segments of different ``LOCK_SPAN``, ``LOCK_AVG`` and thresholds, one of them
  open loop. It compares every change of both averages and every decision (count, lock and swap) with the
  lock detector of the model and tolerates no difference.
* ``str_2`` loads ``LOCK_OFF`` in place of ``LOCK_ON``. ``str_track`` passes with it, because a clean
  signal passes both thresholds. The new ``str_lock_rule`` test plays clean signals at 4 and 2.13 samples
  per symbol with ``LOCK_ON`` 255 and ``LOCK_OFF`` 8, which must never lock, and one at the reset
  thresholds, which must lock, and it checks every span decision against the thresholds of its run. Its
  bench holds the unit's input-idle port (``mf_input_idle``) low with a ``force``, and the harness also
  ties it low.
* ``fsc_1`` lets the unique word move the carrier phase only in lock, so the loop takes no unique-word
  update in the confirm state. The loop settles after lock either way, and ``fsc_carrier``, ``fsc_fine``,
  ``fsc_sync``, ``fsc_reset_state`` and ``fsc_commit`` pass with it.
* ``fsc_5`` subtracts the last clock of the second half-word sum instead of adding it. Only the frequency
  pull-in before lock and the trust check of the unique word use that sum, and ``fsc_carrier`` and
  ``fsc_fine`` pass with it.

The new ``fsc_confirm_loop`` test kills both ``fsc`` survivors. It sends eight frames without pilot
blocks at 20 dB and 0.0004 turn per symbol with ``CONFIRM_N`` 4 and ``FINE_EN`` 0, so that only the unique
word can move the loop before lock. It requires at least three phase updates in the confirm state. It
also forms the half-word sums ``A1`` and ``A2`` of every unique word from the derotated output items and
requires every pull-in step to equal ``angle(A2) - angle(A1)`` within 3 units of 2^-16 turn. It is also
the shortest test that kills ``fsc_2``, which then runs against it in place of ``fsc_sync``. The three
new tests each take 16 s to 25 s in either build.

No waiver was used in this draw.

The five ``seq`` lines were drawn on commit ``11540e4`` from a control pool of 900 lines and a data pool of
768 lines. Each mutant was run once with ``python3 dv/mutants/run_mutant.py run <id>`` against the row's
test in the row's build.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Line
     - New text
     - Test
     - Outcome
   * - ``seq_1`` (control)
     - ``pkd_seq_issue.v`` line 338
     - ``seq_slot_first_layers[seq_assign_to] <= seq_head_alt_layers;``
     - ``seq_mut_slots``, small
     - killed
   * - ``seq_2`` (control)
     - ``pkd_seq_issue.v`` line 390
     - ``if (seq_close[0]) begin``
     - ``seq_mut_slots``, small
     - killed
   * - ``seq_3`` (control)
     - ``pkd_seq_batq.v`` line 435
     - ``assign seq_queue_win_count = seq_queue_win_count_mem[seq_release_head];``
     - ``seq_mut_batq``, large
     - killed
   * - ``seq_4`` (data)
     - ``pkd_seq_src.v`` line 188
     - ``src_off   <= 5'd1;``
     - ``seq_mut_src``, small
     - killed
   * - ``seq_5`` (data)
     - ``pkd_seq_cap.v`` line 240
     - ``cap_win <= {IDX_W{1'b1}};``
     - ``seq_cap_wrap``, small
     - waived

Every ``seq`` mutant survived its first test. ``seq_1`` survived ``seq_sched`` because both banks of that
test hold the same network, and ``seq_2`` survived ``seq_wrap`` because a one-layer job closes its slot
at once. The new ``seq_mut_slots`` test runs two frames of the reference network at the full input rate
with a one-layer network in bank 1, so both slots hold unfinished batches, and it kills both mutants by
its watchdog.

``seq_3`` hands a batch slot the window count of the batch at the release head instead of the queue
head. Every batch of an episode holds ``BATCH`` windows except the last, so the fault shows only when the
two heads differ at a short batch, and ``seq_stream`` never had a backlog when an episode ended. The new
``seq_mut_batq`` test uses ``K1`` 8, ``LEAD`` 0, ``STEP`` 4 and batches of 3 or 5, and holds the output
back across the end of each episode, so the short last batch forms behind a queue of full ones. In the
large build the slot then takes a wrong count and the symbols of a window are lost, which the harness
watchdog reports (155 s for the mutant run). The small build's timing keeps both heads equal there, so the
row runs the large build.

``seq_4`` starts the memory-sourced word offset at 1 after every clear. No sequencer test drives the
scratchpad source, and ``top_capture_src`` runs ``STEP`` 16 and 32 only, where the fault merely holds a
word back one word early and no output changes. At ``STEP`` 2 the segment has one word, the offset never
matches it, and the source counts no segment for its first 31 words, so it can overrun the ring. The new
``seq_mut_src`` test runs ``pkd_seq_src`` alone at ``STEP`` 2, 4, 16 and 32 with a window release slower
than the words and checks every offer against the writer's drop rule, in both directions. It kills
``seq_4`` in the first run.

``seq_5`` survives and is waived, the second and last waiver of the table. The sequencer clears itself two
clocks after reset, before any record or batch can reach the capture reader, so the clear overwrites the
reset value of the window number before it is read and no port of the sequencer can see the change. An eqy
proof would need the settle counter and the record and batch paths in one sequential partition and was not
tried.

The ``seq_mut_step2`` test runs the scenario of ``seq_mut_batq`` at ``STEP`` 2 with batches of 3 in the
small build. It fails because one symbol of the window before those discarded at loss of lock leaves
erased, and it is listed as a known issue until the cause is found.

Networks in onnxruntime
-----------------------

Every network that the tests load is also exported to quantized ONNX operators and run in onnxruntime,
which gives an implementation of the bank arithmetic that shares no code with the model's forward pass.
The ``onnx_export`` test (run by ``make test``) builds the graphs with ``pkd_model.qlinear`` and compares
every output with the model bit for bit. It covers the reference geometry (48 inputs, layers of 32, 32 and
16 with ReLU, the table and no activation), the least-squares fallback of 48 inputs and 16 outputs, a
four-layer network of the largest sizes (64 inputs, 32 outputs per layer), a layer with a shift of 2 that
produces many half-way results, and the trained equalizer's two bank images when they are present.

A complex layer becomes one real ``MatMulInteger`` of the stacked real and imaginary parts, whose INT32
result equals the engine's accumulators. The requantization is written out in float64 operators: the bias
is added, the sum is multiplied by the row scale and by ``2^-shift``, ``Round`` rounds half to even, and
``Clip`` saturates to INT8 before the cast. These steps are exact while ``|acc + bias| * scale`` stays
below 2^53, which the test checks on every window. The activation table is computed with ``Floor`` and
``Gather`` from the 64 base and slope bytes, as in the post-processing design. ``QLinearMatMul`` is not
used, because it requantizes with a float32 multiplier and adds no bias in the accumulator domain, so it
would round some results differently from the block. The test tolerates no difference.

Equalizer gain
--------------

The equalizer-gain target compares the EVM of the trained network with that of the linear fallback on
32APSK sent through the transponder model of ``pkd_model.amp``: RRC shaping of roll-off 0.2, a
fourth-order Chebyshev input filter (0.5 dB ripple, band edge 0.55 times the symbol rate), a Saleh
travelling-wave tube at 2 dB input back-off, a fourth-order Chebyshev output filter (0.3 dB ripple, band
edge 0.7 times the symbol rate) and noise at Es/N0 of 30 dB. EVM is taken on data symbols against the
demapper's reset 32APSK points in INT8 units, with the pilot at ``PILOT_AMP`` 64.

Training
~~~~~~~~

``make train`` (outside CI) runs ``pkd_model.train`` and writes both bank images to
``dv/tests/cases/equalizer``. It runs BLAS on one thread and took 441 s on a shared 8-core machine. The
training windows come from 2,048-symbol frames of the reset layout, all of the 32APSK mode, sent through
the transponder at 4 samples per symbol and received by a model of the chain with its loops settled:

* the AGC gain brings the input to ``AGC_TARGET`` 838, and the chip's RRC filter of roll-off 0.2 and DC
  gain 1 follows,
* the on-time sample sits where the mean Gardner detector output is zero, which is where the timing loop
  settles,
* the carrier phase is a line through each frame's pilot blocks, as the pilot loop tracks it,
* ``QSHIFT`` 8 quantizes the T/2 samples, which puts them at an rms of 28 per complex sample.

The targets are the sent symbols of every type, so the network also equalizes the pilots that the
demapper's noise estimate uses. The neural bank has 48 inputs and layers of 32, 32 and 16 with the
activation table in both hidden layers. It is trained in float on 96,000 windows for 60 epochs and then
fine-tuned for 30 epochs through the bank's own integer forward pass: INT8 weights, the row scale and
shift with round half to even and saturation, and the 64-entry table with its base and slope bytes.
Rounding passes the gradient straight through and saturation stops it. The training checks that this
forward pass equals the model's bank network bit for bit. Each row of every layer gets its own scale, so
every row uses the whole INT8 weight range. The linear bank is one layer fitted by least squares to the
same windows and quantized the same way. Every step runs from a fixed seed, so ``make train`` rewrites the
committed images byte for byte. The model run is a behavioural stand-in for the loops, and the top-level
figures below stay within 0.3 dB of it on the same frames.

Measurement
~~~~~~~~~~~

``eq_gain`` runs both images in the model on 4,000 windows that the training did not see, from the test
seed and from a second seed, and fails when either difference is below 2 dB. It also reports the figures
at 1 dB and 3 dB input back-off, which are not checked because the banks were trained at 2 dB.

``top_eq_gain`` runs them in the whole chain from the ADC bus. The bench loads the neural network into
bank 0 and the linear one into bank 1, with ``FB_EN`` 0, ``AGC_TARGET`` 838, ``QSHIFT`` and
``NVAR_SHIFT`` 8, filter roll-off 0.2, the reset lock thresholds and the reset demapper page. It plays 13
frames at 4 samples per symbol (80 Mbaud small, 320 Mbaud large): five for lock, three measured on bank 0,
one in which ``PRIMARY`` is set to bank 1, the same three payloads again on bank 1, and one more. Output
symbols are captured with ``CAP_MODE`` 2 into a 16 KB ring that the bench reads as ``CAP_PTR`` advances.

A ring holds either input windows or output symbols, so the check step runs the same compiled model a
second time, with the same seed and so the same random initial state, on a script that differs only in
``CAP_MODE`` 1. Capture never holds the live path back, so both runs see the same windows. The test
requires identical LLR streams from the two runs and the same frame number, window index and bank in the
records of each sequence number. It then runs the model's bank network on every captured input window and
requires the output record of the same sequence number to equal it symbol for symbol. Every record
missing from either ring must be counted in ``CAP_DROP``, and the bench must never let the ring fill.
Each output record is placed in its sent frame by its frame number and window index, and EVM is taken on
the proven output symbols. The test fails when a measured window is erased or ran on the other bank, when
fewer than 90% of the measured data symbols were captured and proven, or when the difference is below
2 dB.

.. list-table::
   :header-rows: 1

   * - Test
     - Path
     - Seed
     - Data symbols per bank
     - EVM neural
     - EVM linear
     - Difference (target at least 2 dB)
   * - ``eq_gain``
     - model
     - 12
     - 60,080
     - -17.57 dB
     - -14.60 dB
     - 2.98 dB
   * - ``eq_gain``
     - model
     - 14
     - 60,080
     - -17.67 dB
     - -14.60 dB
     - 3.07 dB
   * - ``top_eq_gain``, small build
     - RTL
     - 1
     - 5,772
     - -17.34 dB
     - -14.49 dB
     - 2.84 dB
   * - ``top_eq_gain``, large build
     - RTL
     - 1
     - 5,772
     - -17.30 dB
     - -14.50 dB
     - 2.79 dB

The chain model gives -17.61 dB and -14.63 dB (2.98 dB) on the frames of ``top_eq_gain``. The same test
run once by hand with seed 2 in both builds gave 2.88 dB (small, -17.21 against -14.33 dB) and 2.82 dB
(large, -17.16 against -14.34 dB). Only the 2 dB back-off, 30 dB Es/N0 and 4 samples per symbol have
been run at the top level.

