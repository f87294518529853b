The manager reads weight-bank images and memory-sourced sample streams and writes capture records. Every
transaction is an INCR burst of full 128-bit beats (``awsize`` and ``arsize`` of 4, all strobes set) that
never crosses a 4 KB boundary. ``arcache`` and ``awcache`` are ``4'b0011`` and the protection bits are
``3'b000``. Loads read with ID 0. Memory-source reads and capture writes use ID 1. Read bursts may be
outstanding several at a time and their data may return in any order of IDs, but the bursts of one ID
return in order. The write channels carry only capture, so their bursts and responses are in order. The
read and write channels are independent, and neither waits for the other.

Bank image
~~~~~~~~~~

A bank image is 1,280 beats (20,480 bytes) at a 64-byte aligned base address. Multi-byte fields are little
endian, and beat ``b`` lies at byte address ``base + 16*b``.

.. list-table::
   :header-rows: 1

   * - Beats
     - Content
   * - 0
     - Header. Bits 31 to 0 hold the magic number ``0x31424B50``, bits 34 to 32 the number of layers
       (1 to 4), and the rest is zero.
   * - 1 to 4
     - Layer descriptors, layer 0 first.
   * - 5 to 7
     - Zero.
   * - 8 to 15
     - Activation table, 64 entries of 16 bits, entry ``e`` at bits ``[16*(e mod 8) +: 16]`` of beat
       ``8 + e / 8``. The entry format is given in the design document's post-processing section.
   * - 16 to 143
     - Row parameters, one beat for row ``r`` of layer ``l`` at beat ``16 + 32*l + r``.
   * - 144 to 255
     - Zero.
   * - 256 to 1279
     - Weight words. Word ``w`` (512 bits) is beats ``256 + 4*w`` to ``259 + 4*w``, low bits first.

.. list-table::
   :header-rows: 1

   * - Layer descriptor bits
     - Field
   * - 6 to 0
     - ``K``, inputs of the layer, 1 to 64
   * - 13 to 8
     - ``N``, outputs of the layer, 1 to 32
   * - 17 to 16
     - Activation: 0 none, 1 split-complex ReLU, 2 table
   * - 28 to 24
     - Right shift, 0 to 31
   * - 39 to 32
     - First weight word of the layer
   * - others
     - Zero

.. list-table::
   :header-rows: 1

   * - Row parameter bits
     - Field
   * - 31 to 0
     - Bias of the real part, two's complement
   * - 63 to 32
     - Bias of the imaginary part, two's complement
   * - 79 to 64
     - Scale, unsigned
   * - others
     - Zero

Step ``k`` of layer ``l`` uses weight word ``first + k``. In that word, bits ``[16*r +: 16]`` hold the weight
of output ``r`` for input ``k``, with the real part in the low byte and the imaginary part in the high byte,
each symmetric INT8 in -127 to 127. Rows at and above ``N`` are zero. The input count of layer 0 is the
window's ``K1``, the input count of each later layer is the output count of the layer before, and the output
count of the last layer is the window step. The scratchpad checks the magic number and the layer counts when
a load completes and marks the bank invalid if they are wrong.

Capture ring
~~~~~~~~~~~~

The ring is ``CAP_SIZE`` bytes at ``CAP_BASE``. Each window offered to capture becomes one record of whole
64-byte lines, and the rules for placing and publishing records are given in the scratchpad section
(Capture). A record is written with one burst, or with two when it crosses a 4 KB boundary, and its
bursts are issued in order with their data. Up to four records can be in flight. A record never wraps
inside itself, and the tail of the ring that it skips is left as it was.

.. list-table::
   :header-rows: 1

   * - Bytes of a record
     - Content
   * - 0 to 3
     - Window sequence number, counting every window offered since the last SEQ commit from 0, modulo 2
       to the 32
   * - 4 to 5
     - Frame number of the window's frame, from its descriptor (0 for a memory-sourced window)
   * - 6
     - Window index in its frame, modulo 256 (window index of the run for a memory-sourced window)
   * - 7
     - Bits 1 to 0 the capture mode (1 input window, 2 output symbols), bit 2 the bank of the window's
       tags, bit 3 set when any sample or symbol of the record is erased, bits 7 to 4 zero
   * - 8 to 15
     - Zero
   * - 16 onwards
     - Samples or symbols in order, two bytes each (real part in the low byte, imaginary part in the high byte),
       ``K1`` T/2 samples for an input window and ``STEP`` symbols for an output window, padded with zeros to
       the next 64-byte line

The record length is therefore ``R = 64 * ceil((16 + 2 * n) / 64)`` bytes for ``n`` samples or symbols,
64 bytes for an output record at ``STEP`` 16 and 128 bytes for an input record at ``K1`` 48. An erased
symbol of an output record is written as zero, and so is every sample or symbol of a placeholder window
(a window with no bank, a dropped segment, a loss of lock or a memory-source read error). An input record
holds the INT8 samples as stored, with the erased bit set when any sample of the window is tagged. Its
samples are zero and its erased bit is set when the window has no bank or its span touches a dropped
segment or lies before the lock episode.

Memory-sourced stream
~~~~~~~~~~~~~~~~~~~~~

A memory-sourced run reads a contiguous T/2 sample stream at ``SRC_BASE``. Each sample is two bytes, the
INT8 real part in the low byte and the imaginary part in the high byte, so a beat holds eight samples and
sample ``s`` lies at byte ``SRC_BASE + 2 * s``. Window ``w`` of the run (0 to ``SRC_COUNT - 1``) takes the
samples ``2 * STEP * w`` to ``2 * STEP * w + K1 - 1``, so the stream holds
``2 * STEP * (SRC_COUNT - 1) + K1`` samples, and the reads cover it in whole beats. The samples need no
quantization and carry no erasure tag. Bursts end at the next 256-byte boundary or at the end of the
stream, so a burst holds at most 16 beats. Up to four bursts of a run are outstanding, and a burst is
issued only when the reader's 32-beat buffer has room for all of it, so ``rready`` never falls. A
burst that returns SLVERR or DECERR on any beat erases every window that takes a sample from it.
