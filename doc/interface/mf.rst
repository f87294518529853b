Matched filter (``mf``, block ``0x0600``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The matched filter convolves the decimated sample stream with a filter that you give as 256
frequency-domain coefficients. You write the coefficients through control words into a shadow page, and a
FRONT commit swaps the shadow page with the active one at a filter block boundary. The tag window settings
are configuration words of the FRONT group. Bits that are not listed read as zero.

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
     - 7:0
     - ``TAG_DELAY``
     - 64
     - RW
     - FRONT
     - Centre ``C`` of the tag window, in samples behind the output sample.
   * - ``0x000``
     - 14:8
     - ``TAG_SPAN``
     - 64
     - RW
     - FRONT
     - Half width ``S`` of the tag window, in samples.
   * - ``0x100``
     - 7:0
     - ``COEF_ADDR``
     - 0
     - RW
     - direct
     - A write sets ``ADDR``, the address of the next coefficient.
   * - ``0x104``
     - 15:0
     - ``COEF_I``
     - 0
     - RW
     - direct
     - Real part of one coefficient, Q2.14. A write of this word stores ``COEF_I`` and ``COEF_Q`` at
       ``ADDR`` of the shadow page and then increments ``ADDR`` (255 wraps to 0).
   * - ``0x104``
     - 31:16
     - ``COEF_Q``
     - 0
     - RW
     - direct
     - Imaginary part of the coefficient, Q2.14.
   * - ``0x108``
     - 0
     - ``CLEAR``
     - 0
     - RW
     - direct
     - A write with this bit set clears ``PEAK`` and ``OVF``.
   * - ``0x180``
     - 0
     - ``PAGE``
     - 0
     - RO
     - 
     - Active coefficient page.
   * - ``0x180``
     - 1
     - ``BUSY``
     - 0
     - RO
     - 
     - A block in flight still reads the shadow page.
   * - ``0x180``
     - 2
     - ``PEND``
     - 0
     - RO
     - 
     - A coefficient was written since the last swap.
   * - ``0x180``
     - 3
     - ``OVF``
     - 0
     - RO
     - 
     - Sticky. An output burst did not fit the 128-sample output buffer.
   * - ``0x180``
     - 15:8
     - ``ADDR``
     - 0
     - RO
     - 
     - Address of the next coefficient.
   * - ``0x184``
     - 8:0
     - ``PEAK``
     - 0
     - RO
     - 
     - Highest output-buffer occupancy in samples since reset or the last ``CLEAR``.
   * - ``0x188``
     - 31:0
     - ``BLOCKS``
     - 0
     - RO
     - 
     - Blocks filtered since reset, modulo 2 to the 32.

The control words read back the last value written. A FRONT commit swaps the pages only while ``PEND`` is
set, and the swap clears ``PEND``. Other FRONT commits leave the pages alone. A swap does not copy a page,
so write all 256 coefficients before every commit.

Output tag ``y[n]`` is set when any input tag ``x[j]`` with ``n - C - S <= j <= n - C + S`` is set. Keep
``S <= 64``, ``S <= C`` and ``C + S <= 128``. The unit limits ``S`` to 64 and ``C - S`` to the range 0 to
128.

Loading coefficients
""""""""""""""""""""

To compute the coefficients of an RRC filter of roll-off alpha at a given number of samples per symbol:

1. Compute the taps ``h[0]`` to ``h[L - 1]`` of the RRC impulse response (``L <= 129``), scaled to the gain
   you want (a DC gain of 1, for example, keeps the output at the input level).
2. Zero-pad to 256 samples and take the DFT, ``H[k] = sum of h[i] exp(-2 pi j i k / 256)``.
3. For every address ``m`` from 0 to 255, take bin ``k = bitrev8(m)`` (the eight address bits reversed) and
   write ``COEF_I = round(16384 Re H[k])`` and ``COEF_Q = round(16384 Im H[k])``, saturated to 16 bits.

Then load them:

1. Wait until ``BUSY`` is clear.
2. Write ``COEF_ADDR`` with 0, then write the 256 coefficients in address order.
3. Request a FRONT commit. The first block after the next block boundary uses the new page, and ``PAGE``
   changes.
4. Write no coefficient between the commit request and the change of ``PAGE``.

The output is ``y[n] = sum of h[i] x[n - i]`` with 16-bit rounding and saturation as given in the design
document. Taps after ``h[128]`` would wrap around the block and are not supported. With taps centred on
``h[64]``, the filter delays the signal by 64 samples in addition to the pipeline latency.

Requests that meet
""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A coefficient write lands while ``BUSY`` is set
     - The coefficient changes under a block in flight, which then uses a mix of old and new values.
   * - A coefficient write lands in the clock of the swap
     - The coefficient is written into the page that becomes active, and ``PEND`` stays set, so the next
       FRONT commit swaps back.
   * - A coefficient write lands after the swap
     - It goes to the new shadow page, as any later write.
   * - ``CLEAR`` lands in a clock with an output-buffer overflow
     - The clear wins, and that overflow does not set ``OVF``.

Latency
"""""""

At continuous full rate (``LANES`` samples in every clock) output ``y[n]`` leaves 174 clocks (696 samples)
after ``x[n]`` entered in the large build, and 510 clocks (510 samples) in the small build. At lower rates
a closed block waits up to one slot (32 clocks in the large build, 128 in the small) before it is read, so
the latency in clocks varies by up to one slot.

Input-idle flag
"""""""""""""""

The filter passes the front end's input-idle flag on to timing recovery behind its own output, so that
every output sample of the blocks completed before the input stopped leaves ahead of the flag. The block
that is open at the stop completes only when samples return, so its output comes after the flag.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``fe_input_idle``
     - input
     - Input-idle flag of the front end (input-idle timeout in the front-end section).
   * - ``mf_input_idle``
     - output, register
     - The flag as passed on to timing recovery.

Take a rise of ``fe_input_idle`` in clock ``R``, after ``A`` samples have entered the filter since reset,
so that ``B = floor(A / 128)`` blocks are complete. ``L`` is the clock in which output sample
``128 * B - 1`` (the last of those blocks) leaves, and ``P`` the clock in which output sample ``128 * B``
leaves, which can happen only after the input resumes. ``mf_input_idle`` rises in clock
``F = max(R + 4, L + 129)`` (``R + 4`` when ``B`` is 0), or in clock ``P`` when that is earlier. After
``F`` it stays high for as long as ``fe_input_idle`` was high in the clock before, so it falls in the
clock after the first clock with ``fe_input_idle`` low, and it is high in clock ``F`` alone when
``fe_input_idle`` is already low in clock ``F - 1``. A further rise of ``fe_input_idle`` before ``F``
adds no flag of its own.

The 128 clocks without output before ``F`` give the sequencer time to assign the windows of the last
symbols before the loss of lock reaches it (Last symbols of the input-idle flush in the chain latency
section). A stop that is resumed before ``L + 129`` gets its flag no later than the first output sample
of the block completed after the resume, so no item of the resumed input carries the lock of the old
one.
