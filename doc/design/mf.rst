Matched filter
==============

The matched filter ``pkd_mf`` is an overlap-save filter built on a pipelined 256-point transform. Every block holds 256
samples, of which 128 are new and 128 repeat the previous block, so a filter of up to 129 taps is applied exactly. The
transform follows the mixed radix-2\ :sup:`3` and radix-2\ :sup:`5` decomposition 256 = 8 x 32 with delay-feedback
stages, shift-and-add constant twiddles and a three-multiply complex multiplier, as described in "A Design and
Implementation of 32-paths Parallel 256-Point FFT/IFFT for Optical OFDM Systems", Sections II and III. It runs on
P = 2 x ``LANES`` paths (8 in the large build, 2 in the small), because each 128 new samples need a whole 256-point
transform. One transform slot lasts 256 / P clocks (32 large, 128 small), which is exactly the time that 128 samples
take to arrive at ``LANES`` samples per clock.

Data flow
---------

.. code-block:: text

   dec_smp -> overlap ring -> forward transform -> x coefficient -> inverse transform -> output buffer -> mf_smp
                  |                                     ^                                   ^
                  +-- widened tags ---------------------+--------- block records -----------+

Path p of the transform carries position P t + p of the block at clock t of the slot. Position bits are named n7
(weight 128) down to n0. A stage whose butterfly distance is at least P is a single-path delay-feedback stage in every
path, with a delay of distance / P clocks. A smaller distance is a butterfly across paths.

================  ========  =================  =================
stage             distance  large build        small build
================  ========  =================  =================
1                 128       feedback, 16       feedback, 64
2                 64        feedback, 8        feedback, 32
3                 32        feedback, 4        feedback, 16
4                 16        feedback, 2        feedback, 8
5                 8         feedback, 1        feedback, 4
6                 4         across paths       feedback, 2
7                 2         across paths       feedback, 1
8                 1         across paths       across paths
================  ========  =================  =================

Block alignment
---------------

After reset the filter behaves as a causal FIR filter with zero history. With input samples x[0], x[1], ... counted
from reset and x[j] = 0 for j < 0, block b (b = 0, 1, ...) is the 256 samples x[128 b - 128] to x[128 b + 127] in
natural order. The block's 128 kept outputs are positions 128 to 255 of its inverse transform, and they are the output
samples y[128 b] to y[128 b + 127]. With coefficients taken from taps h[0] to h[128] as described in the interface
chapter, y[n] approximates the sum of h[i] x[n - i] over i = 0 to 128. Every input sample produces exactly one output
sample, in order.

Fixed-point arithmetic
----------------------

Every word is a 16-bit two's complement real and imaginary pair. In the rules below, ``a >> s`` is an arithmetic
shift (floor division by 2\ :sup:`s`), ``sat`` clamps to -32768 .. 32767, and ``rnd14(v)`` is ``sat((v + 8192) >> 14)``.
Real and imaginary parts are handled alike.

Butterfly
  Stage s pairs position n, whose bit 8 - s is clear, with position n + 2\ :sup:`8-s`. With u at n and v at the
  partner, the forward transform writes ``sat((u + v + 1) >> 1)`` at n and ``sat((u - v + 1) >> 1)`` at the
  partner. The inverse transform writes ``sat(u + v)`` and ``sat(u - v)``. The forward transform therefore scales
  by 1/256 in total. Its only overflow is u = 32767 against v = -32768, whose halved difference saturates to
  32767. The inverse is unscaled.

Quarter turn
  Multiplying (re, im) by -j gives ``(im, sat(-re))``. Only -(-32768) saturates.

Constant twiddle (W8, W32)
  The twiddle W32\ :sup:`e` is applied for an exponent e taken modulo 32. With q = e >> 3 and r = e mod 8, the input is
  first turned by (-j)\ :sup:`q` exactly on 17-bit values: q = 1 gives (a, b) = (im, -re), q = 2 gives (-re, -im),
  q = 3 gives (-im, re), and q = 0 leaves (re, im). Then X = a K[r] + b K[8 - r] and Y = b K[r] - a K[8 - r] are formed
  exactly, and the result is ``(rnd14(X), rnd14(Y))``. The table K is round(16384 cos(pi r / 16)) for r = 0 to 8:
  16384, 16069, 15137, 13623, 11585, 9102, 6270, 3196, 0. Each product is built from the signed digits of its constant
  by shifts and adds. A W8 twiddle W8\ :sup:`e` is applied as W32\ :sup:`4e`.

W256 twiddle
  For exponent e, c = round(16384 cos(2 pi e / 256)) and d = round(-16384 sin(2 pi e / 256)). The result is
  ``(rnd14(a c - b d), rnd14(a d + b c))`` for input (a, b). The hardware forms k1 = c (a + b), k2 = a (d - c) and
  k3 = b (c + d) with three multiplies and takes k1 - k3 and k1 + k2, which equal the exact products, so the single
  rounding above is the only one. The hardware holds round(16384 cos) and round(16384 sin) only for e = 0 to 32,
  an eighth of a turn, in a table generated by ``rtl/mf/gen_twid.py``. It forms e from the position bits with a 3 x 5-bit product,
  folds e mod 64 above 32 onto 64 - (e mod 64) by swapping cosine and sine, and turns the pair by the quarter
  e >> 6 with exact negations. The folded values equal the direct table entry for every e.

Coefficient product
  The spectrum word (a, b) at position m is multiplied by the coefficient (c, d) stored at address m, with the same
  three-multiply product and the same ``rnd14`` rounding.

Forward transform
-----------------

The forward transform is decimation in frequency in natural order. The steps are stage 1, T1, stage 2, T2, stage 3, T3,
stage 4, T4, stage 5, T5, stage 6, T6, stage 7, T7, stage 8, with the twiddles applied at each position n as follows.

=====  ============  =========================================================
step   kind          value at position n
=====  ============  =========================================================
T1     quarter turn  -j where n7 and n6 are both set
T2     W8            W8 to the power n5 (n7 + 2 n6)
T3     W256          W256 to the power (n mod 32) (n7 + 2 n6 + 4 n5)
T4     quarter turn  -j where n4 and n3 are both set
T5     W8            W8 to the power n2 (n4 + 2 n3)
T6     W32           W32 to the power (2 n1 + n0) (n4 + 2 n3 + 4 n2)
T7     quarter turn  -j where n1 and n0 are both set
=====  ============  =========================================================

Position m of the forward output holds bin bitrev8(m) of the DFT divided by 256 (bitrev8 reverses the eight index
bits). The coefficient store is kept in this order, so no reorder memory is needed.

Inverse transform
-----------------

The inverse transform is the transposed pipeline. It swaps real and imaginary parts of its input, runs stage 8, T7,
stage 7, T6, stage 6, T5, stage 5, T4, stage 4, T3, stage 3, T2, stage 2, T1, stage 1 with the same twiddle values at
the same positions (and the unscaled butterfly), and swaps real and imaginary parts of the result. It takes the
permuted order and returns natural order. Positions 128 to 255 of the result leave as output samples.

The resulting scaling is y = h * x when the coefficients are round(16384 H[k]) of the 256-point DFT H of the taps. For
a 16-bit input at 4,096 RMS per component, the rounding noise of the schedule sits about 57 dB below the signal.

Overlap buffer
--------------

The input beat is registered, then written into a ring of 512 samples held in P banks of ``pkd_ram_1r1w`` (sample j in
bank j mod P). Each entry holds I, Q and the forward-widened tag of the sample. A write pointer starts at 128 after
reset. The filter closes block b when its last new sample is written, and ``mf_blk`` is high in that cycle (or in any
cycle without samples while the fill is at a boundary). A closed block waits for the next slot start of the free-running
slot counter, or starts at once when no block is in flight anywhere in the filter. At continuous full rate every block
closes in the cycle before a slot starts, so the latency is fixed. Reading takes one slot at P samples per clock. The
first block after reset reads zeros for its first 128 positions. Empty slots feed zeros.

Two blocks never wait together, because blocks close at least one slot apart at the highest input rate. The ring is
large enough for the block being read, the samples that arrive during the wait for its slot and those that arrive while
it is read.

Block records
-------------

Each slot carries a record (block present, coefficient page, 128 kept tags) that shifts along a short register chain at
every slot start of the transform input. The coefficient read and the output buffer pick the record of the word they
handle from the chain by their own position, using the fixed pipeline latency, so no per-word valid bit travels with the
data.

=======================================  ===========  ===========
latency, clocks                          large        small
=======================================  ===========  ===========
transform input to forward output        58           154
forward output to inverse input          4            4
transform input to inverse output        120          312
=======================================  ===========  ===========

At continuous full rate, output sample y[n] leaves the unit a fixed 174 clocks (large) or 510 clocks (small) after
input sample x[n] entered it, which is 696 or 510 samples. These figures are measured by the ``mf_stream`` test. At
lower or irregular rates the latency in clocks varies with the wait for the next slot.

The forward pipeline depth is 256 / P + 26 clocks (one clock per butterfly and quarter turn, four per constant and W256
twiddle, plus the feedback delays).

Input-idle flag
---------------

The flag of an input stop must reach timing recovery behind the output of every block that was complete at the stop,
and ahead of the output of the block completed after the resume. The unit counts the blocks in flight (``mf_flight``,
up by one at each block close and down by one at the last kept write of a block). No sample arrives while
``fe_input_idle`` is high, so at its rise the count is the number of blocks of the samples before the stop, and it is
copied to ``mf_stop_left``, which counts down at each block written. When it reaches zero, the flag enters the output
buffer at its write pointer. It leaves once the read pointer has reached that place and either 128 clocks have passed
without a read or a later word is being read, and it then takes the two stages of the read data, so that
``mf_input_idle`` is high in the clock of the beat that follows the flag. The wait without a read gives the sequencer
time to assign the windows of the last symbols before lock falls. A later word can only be a sample of the resumed
input, so the flag goes at once and stays ahead of it.

A rise while a flag is still on its way joins that flag, because the samples between the two stops already come after
the first one. The bound checker asserts that no sample reaches the unit while the flag is high, that the count never
wraps and is zero when the unit holds no block, and that the flag enters a buffer that is not full, so the pointer
comparison is unambiguous. ``mf_idle_flag`` (``make test``) drives runs at full and reduced rates, stops whose flag rises
before, at and after the drain, stops resumed before the drain, a flag cleared and raised again within one stop and
stops too short for the flag, in both builds, and compares ``mf_input_idle`` in every clock with the rule of the
interface section.

Erasure tags
------------

Tags bypass the transform. When a sample is written, the unit records whether any sample in the last 2 S + 1 samples
(itself included) was tagged, S being ``TAG_SPAN``. The kept output y[n] then takes that flag of sample n - (C - S), C
being ``TAG_DELAY``. Output y[n] is therefore tagged when any input x[j] with n - C - S <= j <= n - C + S was tagged.
The flags of a block are collected as the block is read and placed in its record, so C + S must not exceed 128 and S
must not exceed C. The defaults (C = 64, S = 64) cover the whole 129-tap support of y[n].

Output buffer
-------------

The inverse transform delivers the kept half in a burst of 128 / P clocks at P samples per clock. The output buffer
holds 128 samples as pairs of ``LANES``-sample words (an even and an odd word per row) and hands on one word of
``LANES`` samples per clock while it holds any. Output counts are therefore 0 or ``LANES``. A burst starts at most once per slot and the
buffer empties within one slot, so the occupancy never exceeds 64 + 2 x ``LANES`` samples (72 large, 66 small). The bound checker asserts that
the occupancy never exceeds the capacity and that a burst is written only into room for it. The peak occupancy is
reported in status, and a burst that would not fit sets the sticky overflow flag.

Coefficient store
-----------------

The store holds two pages of 256 bins, one 32-bit bin per entry, in P banks of ``pkd_ram_1r1w`` so that a single bin
can be written without a mask. The forward output position selects the row, and the page comes from the block record.
Register writes go to the shadow page. A FRONT commit swaps the pages only when the shadow page was written since the
last swap, so commits of other units leave the filter alone.

The block that follows the boundary signalled by ``mf_blk`` uses the page that is active after the commit pulse. If the
boundary falls inside a beat, the samples of the next block that arrived in the same beat belong to that block and use
the new page too.

Timing
------

Every multiplier has registers at its inputs and outputs. The three-multiply product multiplies 17 by 17 bits, because
its pre-added operands need one more bit. A W8 twiddle has only the factors 1 and cos(pi / 4), so it pre-adds a + b
and b - a in its first clock and multiplies both by the one constant 11585 (or passes them on with a shift by 14),
which gives the same exact sums in the same four clocks. No stage holds more than one multiply or two adds, except
the carry-save stage of the W32 twiddle described below, which has no carry chain. The slow-corner slack of every path
is in the synthesis chapter.

The W32 twiddle forms only the four products that the exponent needs. For r above 4 it turns the input by
(-j)\ :sup:`q + 1` instead of (-j)\ :sup:`q` and uses the octant o = 8 - r, because W32\ :sup:`8q + r` equals
(-j)\ :sup:`q + 1` times the conjugate of W32\ :sup:`8 - r`. The sums are then X = a K[o] + b' K[8 - o] and
Y = b K[o] + a' K[8 - o] with o from 0 to 4, where (a', b') is (-a, b) for r up to 4 and (a, -b) above, and they equal
the sums of the rule above exactly. Each constant is written in signed digits at a fixed set of shifts that serves
all five octants (nine shifts for K[o], ten for K[8 - o]), and the octant enables and signs each row. The four clocks
are the turn, a carry-save reduction of the rows of both products together with the rounding constant and the sign
offsets, the one 35-bit add, and the saturation. A path keeps only the rows of the octants that its positions reach,
because the exponent depends on the path number. In the small build path 0 reaches octants 0, 2 and 4 only.

Storage
-------

The distance-128 feedback lines of the forward and inverse transforms (stage 1 of each) are kept together in one
``pkd_ram_1r1w`` of 128 / P words of 64 P bits, written and read in every clock at a free-running pointer. The read
at pointer + 1 returns the word written 128 / P clocks before, which is exactly the line delay. In the small build
the distance-64 lines of both transforms (32 words each) share a second ``pkd_ram_1r1w`` of 32 words of 64 P
bits, read and written the same way. The large build keeps its
8-word distance-64 lines as shift registers, because a RAM of that depth saves no area. The shorter lines stay
shift registers. The output buffer keeps the even and odd ``LANES``-sample words of a burst side by side in one row of
a single ``pkd_ram_1r1w`` and reads the whole row for either word. All three arrays hold at least 4,096 bits, so synthesis
maps them to register-file macros, as described in the synthesis chapter.

Measured accuracy
-----------------

The ``mf_sqnr`` test, run by ``make test``, filters RRC-shaped QPSK at 4,096 RMS per component through 129-tap RRC
filters and compares the output with SciPy float64 filtering of the same 16-bit input. Both builds give the same
figures, because the arithmetic does not depend on the path count.

========  ======================  ===========
roll-off  samples per symbol      SQNR, dB
========  ======================  ===========
0.05      2                       57.4
0.05      4                       58.7
0.05      8                       60.1
0.20      2                       57.3
0.20      4                       59.2
0.20      8                       60.8
0.35      2                       56.7
0.35      4                       58.9
0.35      8                       60.5
========  ======================  ===========

The target is at least 45 dB. The SQNR falls by about 6 dB for every halving of the input level.
