Soft demapper
=============

The demapper takes equalized INT8 symbols from the post-processing output buffer and turns every data
symbol into max-log LLRs on the AXI4-Stream port. It has ``LANES`` lanes and accepts one beat of up to
``LANES`` symbols in every clock. Each lane measures the squared distance from its symbol to every point
of the frame's constellation, takes per-bit minima under the register labels and scales their difference
by the reciprocal of the noise variance of the bank that equalized the symbol. Pilot symbols update that
variance. Unique-word, header and pilot symbols then leave the stream, and the data symbols are packed
into full beats.

Input beats enter the segment delay buffer (``pkd_dmap_segbuf``), and ``dmap_eq_ready`` is high while the
buffer has room, so the port is driven straight from a flip-flop and depends on no input of the same clock.
The datapath behind the buffer is a fixed pipeline of 15 stages (``s0`` to ``s14``) that never stalls.
Backpressure is taken by an output queue. The beat at the head of the buffer is taken into ``s0`` while a room register shows that the
queue has room for every beat already in the pipeline, unless the descriptor wait described under packing
and flow control holds it.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - buffer
     - Segment delay buffer, written on ``pp_eq_valid`` and ``dmap_eq_ready``
   * - ``s0``
     - Input register, taken from the head of the buffer on room, no descriptor wait and no segment hold
   * - ``s1``
     - Descriptor read (mode, modulation, page)
   * - ``s2``
     - Page select: 32 points, labels and mask of the modulation, pilot offset ``y_i - A``
   * - ``s3``, ``s4``
     - Offsets to every point, then squared distances. Pilot error squares
   * - ``s5``
     - Masked squared distances, one shared comparison per point pair. Pilot error prefix sums
   * - ``s6``, ``s7``
     - Minimum trees for each label bit and value, two levels per stage
   * - ``s8``
     - Differences of the minima, nearest distance
   * - ``s9``
     - Magnitudes and signs
   * - ``s10``
     - Scale of the beat's bank and page selected
   * - ``s11`` to ``s14``
     - Normalizing shift, 12 x 10 multiply, rounding and saturation
   * - after ``s14``
     - Packer and output queue

Every multiplier has registers on both sides, and no stage holds more than one multiply or two adds of up
to 24 bits. The timing below counts from the clock in which a beat is taken into ``s0``. That is the clock
after its handshake when the buffer is empty and nothing holds the beat, and later while the room register
is low or the descriptor wait holds the beat or the one ahead of it. A beat taken in clock ``t`` leaves its
LLRs in the output queue at the end of clock ``t + 15``, and an LLR beat can be presented on the port from
clock ``t + 17``, so an LLR beat follows its input handshake by at least 18 clocks.

All items of one input beat belong to one window, hence to one frame and one bank. The demapper takes the
descriptor index and the bank of lane 0 for the whole beat, and a frame start only in lane 0. The bound
checker asserts these input rules.

Constellation
-------------

The builder walks seven rings, one point per clock, and writes the coordinates of both pages into a store
of 2 x 60 points. After reset it builds page 0 and then page 1. A pulse of ``reg_cmt_frame`` marks the page
named by ``reg_frame_page`` for a rebuild, which starts when the builder is idle and takes about 70 clocks.
A page is only rewritten while no frame that uses it is in flight, so the builder needs no interlock with
the datapath.

.. list-table::
   :header-rows: 1

   * - Ring
     - Points ``N``
     - Store slots
     - Radius and phase fields
   * - QPSK
     - 4
     - 0 to 3
     - ``QPSK_RAD``, ``QPSK_PHASE``
   * - 8PSK
     - 8
     - 4 to 11
     - ``8PSK_RAD``, ``8PSK_PHASE``
   * - 16APSK inner, outer
     - 4, 12
     - 12 to 15, 16 to 27
     - ``16APSK_RAD1``, ``16APSK_PHASE1``, ``16APSK_RAD2``, ``16APSK_PHASE2``
   * - 32APSK inner, middle, outer
     - 4, 12, 16
     - 28 to 31, 32 to 43, 44 to 59
     - ``32APSK_RAD1`` to ``32APSK_RAD3``, ``32APSK_PHASE1`` to ``32APSK_PHASE3``

Point ``p`` of a modulation is store slot ``base + p`` with base 0, 4, 12 and 28. For point ``j`` of a ring
(``j = 0`` to ``N - 1``) with radius ``R`` and phase ``F`` the builder forms the angle
``a = (F mod 192 + j * 192 / N) mod 192`` in steps of 2*pi/192, the quadrant ``q = a / 48`` and the residual
``t = a mod 48``. With the sine table ``S(k) = round(16384 * sin(k * pi / 96))`` for ``k`` = 0 to 48, the
magnitudes are ``c = S(48 - t)`` and ``s = S(t)`` for even ``q`` and ``c = S(t)`` and ``s = S(48 - t)`` for
odd ``q``. The coordinates, in half INT8 steps, are

``x = ±((R*c + 8192) >> 14)``, negative for ``q`` = 1 or 2, and ``y = ±((R*s + 8192) >> 14)``, negative for
``q`` = 2 or 3.

They are 9-bit two's complement values in -255 to 255. The table holds 0, 536, 1072, 1606, 2139, 2669,
3196, 3720, 4240, 4756, 5266, 5771, 6270, 6762, 7246, 7723, 8192, 8652, 9102, 9543, 9974, 10394, 10803,
11200, 11585, 11958, 12318, 12665, 12998, 13318, 13623, 13913, 14189, 14449, 14694, 14924, 15137, 15334,
15515, 15679, 15826, 15956, 16069, 16165, 16244, 16305, 16349, 16375 and 16384. No entry lies near a
rounding tie, so any float64 evaluation of the formula gives the same table.

Distances and minima
--------------------

For a symbol ``(y_i, y_q)`` in INT8 and a point ``(x_p, y_p)`` in half steps, the squared distance in
quarter INT8-squared steps is

``D_p = (2*y_i - x_p)^2 + (2*y_q - y_p)^2``, at most 522,242,

for the ``M`` points of the frame's modulation (4, 8, 16 or 32). For label bit ``k`` below the modulation's
bit count ``K`` (2, 3, 4 or 5) the lane takes ``D0_k``, the minimum over the points whose label has bit
``k`` equal to 0, and ``D1_k`` over those with bit ``k`` equal to 1. A set with no point gives 524,287.
The comparison of each point pair is shared by all ten trees, which roughly halves the comparators.
An offset lies in -511 to 510, so each square is formed from the 9-bit magnitude with every partial product
of two different bits taken once, which needs about half the adders of a general 10 x 10 multiply. Both
squares of a point are summed in the same clock, so only the 19-bit distance is registered.
The lane then forms ``m_k = |D1_k - D0_k|`` and the sign, negative when ``D1_k < D0_k``.

LLR scale
---------

The scale comes from the noise variance ``v`` of the beat's bank (16 bits, INT8 squared per complex symbol)
and ``LLR_SCALE`` ``S`` of the frame's page, through a normalizing shift and two small tables. No divider
is used. The shift and the table ``T`` are the module ``pkd_recip``, which the fine frequency stage of the
frame unit uses for its lags as well. With ``v' = max(v, 1)``:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - ``n``
     - ``floor(log2(v'))``, 0 to 15
   * - ``i``
     - the six bits below the leading one, ``(v' << (15 - n))[14:9]``
   * - ``T(i)``
     - ``round(2^23 / (129 + 2*i))``, 65028 for ``i`` = 0 down to 32897 for ``i`` = 63
   * - ``Q``
     - ``S * T(i)``, zero only when ``S`` is zero
   * - ``j``
     - ``floor(log2(Q))``, 15 to 23
   * - ``G``
     - ``Q >> (j - 9)``, 10 bits in 512 to 1023
   * - ``e``
     - ``31 + n - j``
   * - ``a``, ``h``
     - ``a = max(0, e - 16)``, ``h = min(e, 16)``

``T(i)`` has odd divisors, so it has no rounding tie. For label bit ``k`` the LLR magnitude and value are

``L_k = min(31, (min(4095, m_k >> a) * G + 2^(h-1)) >> h)``, ``LLR_k = -L_k`` when ``D1_k < D0_k`` and
``L_k`` otherwise,

which approximates ``(S/16) * (D1_k - D0_k) / (4*v)``, the max-log LLR in units of ``16/S`` nat. The clamp
at 4095 never changes a result, because every magnitude it cuts saturates anyway. ``LLR_k`` is zero for
``k`` at or above ``K``, for slot position 5, for an erased data symbol and when ``S`` is zero.

Noise variance
--------------

Each bank ``b`` keeps an estimate ``v_b``, a pilot sum, a pilot count and a valid flag. A pilot is an item
of type pilot that is not erased. Its error against the known point ``(A, 0)``, with ``A`` = ``PILOT_AMP``
of the frame's page, is ``E = (y_i - A)^2 + y_q^2``. Pilots are averaged in blocks of ``N = 2^B`` with
``B = max(2, NVAR_LOG2)`` from the page of the beat.

Consider a beat of bank ``b`` with ``P >= 1`` pilots, errors ``E_1`` to ``E_P`` in lane order, while the
bank holds sum ``U`` and count ``C``. When ``C + P >= N`` the first ``r = max(0, N - C)`` pilots close the
block. The estimate becomes ``v_b = min(65535, (U + E_1 + ... + E_r + N/2) >> B)``, the valid flag is set,
and the sum and count restart with the remaining ``P - r`` pilots. Otherwise ``U`` and ``C`` take all
``P`` pilots. ``C`` can reach ``N`` only after ``NVAR_LOG2`` has shrunk between pages. Then ``r`` is 0 and
the block that closes holds more than ``N`` pilots.

While a bank's valid flag is 0, ``v_b`` takes ``fsc_nvar`` in every clock in which ``fsc_nvar_valid`` is
high, so the fallback bank starts from the carrier unit's estimate until its own pilots arrive. A block
that closes takes precedence over a seed in the same clock. Reset sets
both estimates to 256 and clears the flags. ``NVAR_CLEAR`` zeroes both sums, counts and flags and leaves the
estimates in place, and ``NVAR_HOLD`` makes the pilots count for nothing.

Timing is exact, so a model can follow it. Let a beat be taken into ``s0`` in clock ``t``. A block that it
closes is in ``v_b`` from clock ``t + 8`` on, a seed sampled in clock ``c`` is in ``v_b`` from clock
``c + 1`` on, and every data symbol of the beat is scaled with ``v_b`` as held in clock ``t + 8``. A data
symbol therefore sees every block closed by pilots of its own beat or of an earlier beat and none closed
later.

Decision distance
-----------------

For every data symbol that is not erased, the nearest squared distance ``d = min_p D_p`` (quarter
INT8-squared steps) is added to the window sum ``D`` and counted in ``n``. The window ends at the beat that
carries ``wlast``. Every window is reported, also one with ``n = 0``, with ``dmap_dist_valid`` high,
``dmap_dist_bank`` set to the window's bank, ``D`` on ``dmap_dist_sum`` (24 bits) and ``n`` on
``dmap_dist_cnt`` (6 bits), 11 clocks after the clock in which the beat with ``wlast`` was taken into
``s0``, which is at least 12 clocks after its handshake. The sequencer compares ``D`` with its per-bank
range times ``n``, so no division is needed here.

Packing and flow control
------------------------

The packer merges the data symbols of each beat behind the symbols it holds back, in order. It writes a
beat to the queue as soon as more than ``LANES`` symbols are present, and it keeps an exactly full beat
back until it sees either another data symbol of the frame or the frame's last item. That is needed
because a frame can end on a pilot block, and the beat with the last data symbol must still carry
``tlast``. At the frame's last item everything held is written, which can be two beats in one clock. The
first beat written for a frame carries the frame-start flag, and every beat carries the frame's mode and,
inside the queue, its page.

The queue has 24 entries, takes up to two writes per clock and feeds an output register, which holds the
AXI4-Stream payload stable while ``m_axis_llr_tready`` is low. The block counts the beats in the pipeline
and those among them that end a frame, because a beat can add at most one queue entry, or two when it ends
a frame. The room register for the next clock is high when the queue level, both counts and two further
entries fit in 24, all taken after this clock's updates. It gates the take into ``s0``, and the buffer
keeps ``dmap_eq_ready`` high while it has room. At the full rate of one
beat per clock the pipeline holds 15 beats, so the queue never throttles a stream that the port accepts,
and the buffer passes one beat per clock without a bubble.

A beat that holds a data or pilot symbol is not taken into ``s0`` while the descriptor entry named by its
lane 0 has its pending bit set, so the frame's mode, modulation and page are read only after its header is
decided. The wait is decided on the head of the buffer (a 16-to-1 select of the pending bits), so beats that
arrive behind a held one fill the buffer. Beats
of unique-word and header symbols pass, because they produce no LLR.

``pkd_dmap_seg`` applies the carrier check of the data segments (frame sync interface section). It
numbers the segments of the frame on the head of the buffer: the count restarts at the beat with the frame
start and rises by one at every item that follows a pilot item and is not one, so lane ``n`` takes the
count of the items before it in the beat and the count left by the beat before. A beat with a data item
of segment ``s`` is held while the frame's entry in ``fsc_seg_tab`` has its wait bit set and fewer than
``s + 2`` bounds judged. When the beat is taken, a data item is erased in ``s0`` when the entry's bad bit is
set and ``LO <= s + 1`` and ``s <= HI``. A bound judged later can only raise ``HI`` past ``s + 1``, so the
decision for a taken beat is final. An entry at zero holds and erases nothing, which the demapper's own
testbenches rely on.

The beats that wait behind a held beat stay in the segment delay buffer. It is a RAM behind the
``pkd_ram_1r1w`` wrapper with two head registers in front of the pipeline. A beat that arrives while the
RAM is empty and a head register is free goes straight to the head registers, so an empty buffer adds no
clock to the slice it replaces. The RAM is read one clock ahead while a head register will be free. The
buffer holds ``PKD_SEG_BUF_SMALL`` (1,024) beats in the small build and ``PKD_SEG_BUF_LARGE`` (512) in the
large build, 28 and 93 bits a beat, which is 28,672 and 47,616 bits. ``dmap_eq_ready`` is low while the
buffer is full. A data symbol that waits for its segment at the head of a full buffer leaves with its
erasure flag instead, so the hold never stalls the chain upstream, whatever the pilot layout. With
the check on (frame sync interface section) and full beats this does not happen, because the buffer then
holds a pilot period with room to spare.

``dmap_frame_done`` pulses with ``dmap_frame_page`` in the clock after a beat with ``tlast`` is accepted,
and ``dmap_evt_erased`` counts the erased slots of each accepted beat in the same way.
``dmap_frame_desc`` names the descriptor entry of that frame. It is the head of a 4-entry queue that takes
the descriptor index of every input beat with a frame's last item and drops it at ``dmap_frame_done``.
A frame has at least 68 data symbols, so no more than four last beats fit in the pipeline and the queue,
which the bound checker asserts.

Unit ports
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``pp_eq_*``, ``dmap_eq_ready``
     - in, out
     - see `Streams between units`_
     - Equalized symbols
   * - ``fsc_desc_tab``
     - in
     - ``PKD_DESC_N * PKD_DESC_W``
     - Frame descriptors (mode, modulation, page)
   * - ``fsc_seg_tab``
     - in
     - ``PKD_DESC_N * PKD_SEG_W``
     - Segment check of each frame's data (``pkd_dmap_seg``)
   * - ``reg_dmap_cfg_p0``, ``reg_dmap_cfg_p1``
     - in
     - 480 each
     - Both frame-level pages
   * - ``reg_cmt_frame``, ``reg_frame_page``
     - in
     - 1, 1
     - FRAME commit pulse and active page
   * - ``reg_dmap_ctl``, ``reg_dmap_ctl_wr``
     - in
     - 32, 1
     - Control word and its write strobe
   * - ``dmap_stat``
     - out
     - 64
     - Status words
   * - ``fsc_nvar``, ``fsc_nvar_valid``
     - in
     - 16, 1
     - Carrier-unit pilot noise variance, INT8 squared per complex symbol
   * - ``m_axis_llr_*``
     - 
     - 
     - LLR stream
   * - ``dmap_dist_valid``, ``dmap_dist_bank``, ``dmap_dist_sum``, ``dmap_dist_cnt``
     - out
     - 1, 1, 24, 6
     - Decision-distance sum and count of every window
   * - ``dmap_frame_done``, ``dmap_frame_page``, ``dmap_frame_desc``
     - out
     - 1, 1, 4
     - A frame's last beat was accepted, its page and its descriptor entry
   * - ``dmap_evt_erased``, ``dmap_evt_frames``
     - out
     - 3, 3
     - Erased data symbols and frames sent, per clock

Verification
------------

The ``dmap_smoke`` test runs in both builds under ``make test`` with ``pkd_dmap_chk`` bound. It compares
the built points of both pages with the formula above, after reset and after a commit of page 1. It then
sends QPSK and 32APSK frames with symbols on the points, data lengths that are and are not multiples of
``LANES``, frames that end on a pilot block, random input gaps and random backpressure with stalls of up to
80 clocks, and checks the slot flags, ``tlast``, the frame-start flag, the mode, the sign of every LLR
against the label, zero LLRs for erased symbols and unused bits, the frame-done pulses and the window
distance reports. A phase at full rate checks that no bubble is added, reset is applied in the middle of
traffic, and a last phase with noisy symbols and a held variance checks every LLR to within one step of
the real-valued max-log LLR. The bit-exact checks against the model are separate tests. Both
``dmap_smoke`` and ``dmap_model`` time each distance report from the clock in which the window's last beat
is taken into ``s0``, which they read inside the unit because the buffer hides it, and they also check
that the report comes at least 12 clocks after the beat's handshake. ``pkd_dmap_chk`` asserts that the
segment delay buffer holds at most its depth, that ``dmap_eq_ready`` is low exactly when it is full, that
its head stays stable until it is taken, and that beats leave it in the order they entered (checked on
the count and window-end bits of each beat against a queue). ``fsc_desc`` sends a 32APSK frame whose descriptor entry still holds a
QPSK frame with the pending bit set, and writes the decided entry 400 clocks after the first data beat is
offered. It checks that the unique-word and header beats pass, the data beats wait the 400 clocks, every
LLR beat of the frame carries mode 13 with 32APSK bits, and ``dmap_frame_desc`` names each frame's entry.
