Decimation (``dec``, block ``0x0400``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The decimation block has one configuration word in the FRONT commit group and no control or status words.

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
     - 2:0
     - ``DEC_STAGES``
     - 0
     - RW
     - FRONT
     - Number of halfband stages in use, 0 to 4. Each stage halves the sample rate. A commit with a larger
       value is refused (FRONT code 1).
