The manager reads weight-bank images and, in a later release, writes captured windows. Every transaction
is an INCR burst of full 128-bit beats (``awsize`` and ``arsize`` of 4, all strobes set) that never crosses
a 4 KB boundary. ``arcache`` and ``awcache`` are ``4'b0011`` and the protection bits are ``3'b000``. Loads
use ID 0 and capture uses ID 1. Reads may be outstanding several at a time and their data may return in any
order of IDs, but a load's own bursts return in order because they share one ID.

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

Capture is not built in this release, and the manager never writes. The format below is the one that capture
will use, so that software can be written against it.

The ring is ``CAP_SIZE`` bytes at ``CAP_BASE``. Each captured window is one record of whole 64-byte lines written
at ``CAP_PTR``, which advances by the record length and wraps to the base when the record would not fit before
the end of the ring. A record never wraps inside itself, and the tail of the ring that it skips is left as it
was.

.. list-table::
   :header-rows: 1

   * - Bytes of a record
     - Content
   * - 0 to 3
     - Window sequence number, counting every window since the last SEQ commit
   * - 4 to 5
     - Frame number of the window's frame, from its descriptor
   * - 6
     - Window index in its frame
   * - 7
     - Bits 1 to 0 the capture mode (1 input window, 2 output symbols), bit 2 the bank, bit 3 set when any
       sample or symbol of the record is erased
   * - 8 to 15
     - Zero
   * - 16 onwards
     - Samples or symbols in order, two bytes each (real part in the low byte, imaginary part in the high byte),
       ``K1`` T/2 samples for an input window and ``STEP`` symbols for an output window, padded with zeros to
       the next 64-byte line

A window that cannot be written before the next one is ready is not written. It is counted as a dropped capture,
the capture-dropped interrupt is raised, and the sequence number still counts it, so software sees the gap.
