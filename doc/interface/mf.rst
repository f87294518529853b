Matched filter
^^^^^^^^^^^^^^

The matched filter takes the decimated sample stream, filters it with 256 frequency-domain coefficients and passes the
result on as the filtered sample stream. Software loads the coefficients through a register window into a shadow page
and swaps pages with a FRONT commit, which takes effect at a filter block boundary.

Ports
"""""

=================  =========  =====================  ==================================================================
port               direction  width                  meaning
=================  =========  =====================  ==================================================================
``clk``            in         1                      clock
``rst_n``          in         1                      active-low reset, already synchronized
``dec_smp_cnt``    in         CNT_W                  input samples this clock, 0 to ``LANES``
``dec_smp_i``      in         16 x ``LANES``         input I, lane 0 oldest
``dec_smp_q``      in         16 x ``LANES``         input Q
``dec_smp_tag``    in         ``LANES``              input erasure tags
``mf_smp_cnt``     out        CNT_W                  output samples this clock, 0 or ``LANES``
``mf_smp_i``       out        16 x ``LANES``         output I
``mf_smp_q``       out        16 x ``LANES``         output Q
``mf_smp_tag``     out        ``LANES``              output erasure tags
``reg_mf_cfg``     in         32                     active configuration word
``reg_mf_ctl``     in         96                     direct control words
``reg_mf_ctl_wr``  in         3                      write strobe per control word
``mf_stat``        out        96                     status words
``mf_evt_ovf``     out        3                      output-buffer overflow events this clock
``mf_blk``         out        1                      filter input at a block boundary after this clock's samples
``reg_cmt_front``  in         1                      FRONT commit pulse, one clock after a commit was applied
=================  =========  =====================  ==================================================================

The module has one parameter, ``LANES`` (4 or 1). CNT_W is $clog2(``LANES`` + 1). A control word is sampled in the clock
of its write strobe. The output stream is pushed and never waits. Its burst pattern differs from the input's, but every
input sample gives exactly one output sample, in order.

``mf_blk`` is high in every clock at which the last sample of a block (128 samples) was accepted in the clock before,
or no sample was accepted and the fill is at a boundary. The register block applies a pending FRONT commit at the end
of such a clock and pulses ``reg_cmt_front`` in the next one.

Registers
"""""""""

Field positions are given as word offset and bits, and named in ``rtl/include/pkd_mf_regs.vh``.

=======  ====  =====  =========  =====  ======  ======  ===============================================================
section  word  bits   field      reset  access  group   meaning
=======  ====  =====  =========  =====  ======  ======  ===============================================================
config   0     7:0    TAG_DELAY  64     RW      FRONT   centre of the tag window behind the output sample, C
config   0     14:8   TAG_SPAN   64     RW      FRONT   half width of the tag window, S
control  0     7:0    COEF_ADDR  0      W       direct  coefficient address for the next data write
control  1     15:0   COEF_I     0      W       direct  real part of one coefficient, Q2.14
control  1     31:16  COEF_Q     0      W       direct  imaginary part of one coefficient, Q2.14
control  2     0      CLEAR      0      W       direct  writing 1 clears PEAK and OVF
status   0     0      PAGE       0      R       none    active coefficient page
status   0     1      BUSY       0      R       none    a block in flight still reads the shadow page
status   0     2      PEND       0      R       none    the shadow page was written since the last swap
status   0     3      OVF        0      R       none    sticky, an output burst did not fit the buffer
status   0     15:8   ADDR       0      R       none    next coefficient address
status   1     8:0    PEAK       0      R       none    highest output-buffer occupancy in samples since reset or CLEAR
status   2     31:0   BLOCKS     0      R       none    blocks filtered since reset
=======  ====  =====  =========  =====  ======  ======  ===============================================================

A write to COEF_DATA (control word 1) stores one coefficient at ADDR in the shadow page, then increments ADDR. A FRONT
commit swaps the pages only while PEND is set, and clears PEND. Other FRONT commits leave the pages alone. A swap does
not copy the page, so write all 256 coefficients before every commit.

Output tag y[n] is set when any input tag x[j] with n - C - S <= j <= n - C + S was set. Keep S <= 64, S <= C and
C + S <= 128. The unit clamps S to 64 and uses C - S as 0 when C < S and as 128 when it is larger.

Loading coefficients
""""""""""""""""""""

To compute the coefficients of an RRC filter of roll-off alpha at a given number of samples per symbol:

1. Compute the taps h[0] to h[L - 1] of the RRC impulse response (L <= 129), scaled to the gain you want (for example a
   DC gain of 1, which keeps the output at the input level).
2. Zero-pad to 256 samples and take the DFT, H[k] = sum of h[i] exp(-2 pi j i k / 256).
3. For every address m from 0 to 255, take bin k = bitrev8(m) (the eight address bits reversed) and write
   COEF_I = round(16384 Re H[k]) and COEF_Q = round(16384 Im H[k]), saturated to 16 bits.

Then:

1. Wait until BUSY is clear. It is set while a block that uses the shadow page is still in flight after a swap.
2. Write COEF_ADDR = 0, then 256 writes of COEF_DATA in address order.
3. Request a FRONT commit. The block after the next block boundary uses the new page, and PAGE changes.
4. Do not write coefficients between the commit request and the change of PAGE.

The output is y[n] = sum of h[i] x[n - i] with 16-bit rounding and saturation as given in the design chapter. Taps
after h[128] would wrap around the block and are not supported. With taps centred on h[64], the filter delays the
signal by 64 samples in addition to the pipeline latency.

Latency
"""""""

At continuous full rate (``LANES`` samples every clock) output y[n] leaves 174 clocks (696 samples) after x[n] entered
in the large build, and 510 clocks (510 samples) in the small build. At lower rates a closed block waits up to one slot
(32 clocks large, 128 small) before it is read, so the latency in clocks varies by up to one slot.
