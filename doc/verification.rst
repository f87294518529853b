Verification
============

Formal proofs
-------------

The SymbiYosys proofs take the unit's RTL as it is and wrap it in a small harness
(``dv/formal/<name>/pkd_<unit>_fv.sv``) that drives the inputs under stated assumptions and checks the
properties as immediate assertions. The harnesses of the full proofs also assert the internal state
relations that make the proof inductive, so a full proof holds in every reachable state and not only near
reset. The properties on the unit's own ports and state are also written as concurrent SVA in its bound
checker (named below) and run in every simulation under ``make test``.

You run every proof with ``make formal``, or one of them with ``make formal-<name>``. The results and logs
are placed in ``build/formal``. A proof that fails, stays undecided or runs past its time-out of 5 minutes
fails the target. The run times below come from one run of ``make formal``, and each proof uses at most
two cores.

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
     - pass, 7 s
     - ``make formal-mxe``
   * - Each of the three products is at most 32,512 in magnitude, every partial sum of a job of up to 64
       steps equals the exact sum of its terms and stays below 2^22, and the shadow takes that sum
     - ``pkd_mxe_pe``
     - ``ACC_W`` 32, one element
     - smtbmc yices, k-induction
     - full (induction depth 4)
     - pass, 26 s
     - ``make formal-mxe_pe``
   * - The loader never owns, and so never writes, a bank that has a read at a port or in the first read
       stage, a bank it owns is invalid and has no window in flight, and a load starts in the clock after
       the bank is seen free
     - ``pkd_spad``
     - ``ROWS`` 2
     - smtbmc yices, k-induction
     - full (induction depth 4)
     - pass, 1 s
     - ``make formal-spad``
   * - Across skips and inserts every kept symbol leaves the repair stage exactly once and in order, with
       its samples and tags, each skip places one erased placeholder before its symbol, each insert drops
       its symbol and marks the next entry, and the symbol queue never overflows
     - ``pkd_seq_in``
     - ``LANES`` 1
     - smtbmc bitwuzla, BMC
     - bounded, 30 clocks from reset
     - pass, 2 min
     - ``make formal-seq_in``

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
free bit may also be low at other times. The AXI4 inputs, the control words and the image contents are
unconstrained, and reset may be asserted in any clock. The properties run in simulation as ``own_no_read``, ``own_req``, ``own_invalid``,
``read_valid``, ``start_prompt``, ``fv_write_no_read`` and ``fv_owner_request`` of ``pkd_spad_chk``. The
sequencer's own compliance with the three rules is not proved.

The sequencer proof covers the repair stage and its symbol queue in the small build, the part that
handles slips. Reset is applied only at the start, lock and the start permission are held high, the quantizer shift is 0 with samples inside
INT8, and items alternate between on-time and midpoint as the timing unit delivers them. Every entry is
followed by index, so a loss, a duplicate or a reordering shows as a mismatch at some index. In
simulation, ``fv_queue_order`` and ``fv_repair_count`` of ``pkd_seq_in_fv_chk`` (in the sequencer's
checker file, bound to ``pkd_seq_in``) check that the symbol queue gives its entries back in order and that
each symbol in lock pushes the number of entries its slip code gives. Symbol types,
descriptors and frame flags are not checked, and the frame layout is tied to a small constant frame. The
proof is bounded, because the queue can hold an odd entry for as long as the input pauses and that state
needs invariants the harness does not state. The window store, batches and the tag queue after this stage
are covered by the ``seq_stream`` and ``seq_model`` tests only, and the large build's repair stage, which
can take two symbols and two placeholders per clock, is not proved.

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
