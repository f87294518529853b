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
   * - ``cxx_opt``
     - C++ optimization of the model (``-O0`` unless set)
   * - ``post``, ``script``
     - Python check after the simulation, or a Python check that replaces it
   * - ``timeout``
     - Limit in seconds of each step of a run
   * - ``known_issue``
     - Reason why the test is expected to fail

A run passes when its simulation prints ``TEST PASSED`` and no ``TEST FAILED``, and its post step (if
any) prints ``TEST PASSED``. An optional ``gen.py`` writes the stimulus first. A step that runs past the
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

Formal proofs
-------------

The SymbiYosys proofs take the unit's RTL as it is and wrap it in a small harness
(``dv/formal/<name>/pkd_<unit>_fv.sv``) that drives the inputs under stated assumptions and checks the
properties as immediate assertions. The harnesses of the full proofs also assert the internal state
relations that make the proof inductive, so a full proof holds in every reachable state and not only near
reset. The properties on the unit's own ports and state are also written as concurrent SVA in its bound
checker (named below) and run in every simulation under ``make test``.

You run every proof with ``make formal``, or one of them with ``make formal-<name>``. The results and logs
are placed in ``build/formal`` (``BUILD_DIR/formal`` when you set ``BUILD_DIR``). A proof that fails, stays
undecided or runs past its time-out of 5 minutes fails the target. The run times below come from one run of
``make formal`` with three proofs at a time on a shared machine (``seq_in`` from a run of
``make formal-seq_in`` alone after its depth was set), and each proof uses one solver process.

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
     - smtbmc yices, k-induction
     - full (induction depth 6)
     - pass, 20 s
     - ``make formal-mxe``
   * - Each of the three products is at most 32,512 in magnitude, every partial sum of a job of up to 64
       steps equals the exact sum of its terms and stays below 2^22, and the shadow takes that sum
     - ``pkd_mxe_pe``
     - ``ACC_W`` 32, one element
     - smtbmc yices, k-induction
     - full (induction depth 4)
     - pass, 56 s
     - ``make formal-mxe_pe``
   * - The loader never owns, and so never writes, a bank that has a read at a port or in the first read
       stage, a bank it owns is invalid and has no window in flight, a load of the valid primary bank is
       refused, and a load starts in the clock after the bank is seen free
     - ``pkd_spad``
     - ``ROWS`` 2
     - smtbmc yices, k-induction
     - full (induction depth 4)
     - pass, 2 s
     - ``make formal-spad``
   * - Across skips, inserts and dropped frames every kept symbol leaves the repair stage exactly once
       and in order, with its samples and tags, each skip places one erased placeholder before its symbol
       (none when its missing symbol ended a dropped frame), each insert drops its symbol and marks the
       next entry, an item of a dropped frame places nothing or the one placeholder that completes a short
       frame before it, and the symbol queue never overflows
     - ``pkd_seq_in``
     - ``LANES`` 1
     - smtbmc bitwuzla, BMC
     - bounded, 30 clocks from reset
     - pass, 167 s
     - ``make formal-seq_in``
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
     - pass, 68 s
     - ``make formal-seq_bank``
   * - A window is assigned only a bank that is valid and not under load request in its assignment
       clock, a window waiting at the head holds only such banks, and the primary bank changes only to
       such a bank
     - ``pkd_seq_fb``
     - ``REC_DEPTH`` 4
     - smtbmc yices, k-induction
     - full (induction depth 3)
     - pass, 4 s
     - ``make formal-seq_fb``
   * - From the first clock of a load request, a bank that no window uses stays unused and a bank seen
       free stays free until the load ends, and the bank is free (``seq_bank_free`` high) once each batch
       slot has closed four batches since the request
     - ``pkd_seq_batq``, ``pkd_seq_issue``
     - ``COLS`` 2, 16 segments, networks of 1 or 2 layers
     - smtbmc yices, k-induction
     - full (induction depth 4)
     - pass, 6 s
     - ``make formal-seq_load``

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

The sequencer proof covers the repair stage and its symbol queue in the small build, the part that handles
slips. Reset is applied only at the start, lock and the start permission are held high, the quantizer
shift is 0 with samples inside INT8, and items alternate between on-time and midpoint as the timing unit
delivers them. Every entry is followed by index, so a loss, a duplicate or a reordering shows as a
mismatch at some index. In simulation, ``fv_queue_order`` and ``fv_repair_count`` of ``pkd_seq_in_fv_chk``
(in the sequencer's checker file, bound to ``pkd_seq_in``) check that the symbol queue gives its entries
back in order and that each symbol in lock pushes the number of entries its slip code and the frame
position give. Items may carry every slip code, code 3 of a dropped frame included. The harness follows
the frame position with a 4-bit count over its 16-symbol frame, and the checker follows it over
``FRAME_LEN``. Symbol types, descriptors and frame flags are not checked, and the frame layout is tied to
a small constant frame. The proof is bounded, because the queue can hold an odd entry for as long as the
input pauses and that state needs invariants the harness does not state. A depth of 32 clocks also passes,
but took 270 s in one run of ``make formal`` on a loaded machine, too close to the time-out, so the depth
stays at 30. In one trial each, abc bmc3 reached 21 clocks and abc pdr decided nothing within the
time-out. The window store, batches and the tag queue after this stage are covered by the ``seq_stream``
and ``seq_model`` tests only, and the large build's repair stage, which can take two symbols and two
placeholders per clock, is not proved.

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
closes its fourth first), so the engine takes at most nine batches' steps. With no output stall and a
backlog of windows the engine steps in every clock, which gives the bound of the interface specification,
1,038 clocks for the reference network. The bound is not proved in clocks. ``a_load_wait`` of
``pkd_seq_chk`` checks its step form in every simulation that binds the checker, top-level tests included:
the step requests (``mxe_act_rd_en``) of every wait stay within nine times the steps of one batch of the
networks valid at the request. A clock in which the engine takes no step lengthens a wait by one clock, so
the wait still has no bound in clocks while the output buffer is held full or the input stops.

In simulation, ``fv_free_by_closes``, ``fv_free_holds`` and
``fv_swap_usable`` of ``pkd_seq_load_fv_chk`` (bound to ``pkd_seq``) and ``fv_as_usable`` and
``fv_head_usable`` of ``pkd_seq_fb_fv_chk`` (bound to ``pkd_seq_fb``) check the same rules, beside
``a_bank_usable`` of ``pkd_seq_fb_chk``.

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

