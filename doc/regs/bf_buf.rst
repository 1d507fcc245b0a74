.. list-table::
   :header-rows: 1
   :widths: 12 20 8 12 48

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x0000
     - ``FREE_CELLS``
     - RO
     - ``CELLS``
     - Cells that hold no frame data. Cells held by the receive contexts for
       their next frames count as free.
   * - 0x0004
     - ``CELLS_IN_USE``
     - RO
     - 0
     - Cells that hold frame data, from the cycle a context takes a cell for a
       frame until the frame's free is accepted. ``FREE_CELLS`` plus
       ``CELLS_IN_USE`` is always ``CELLS``.
   * - 0x0008
     - ``HIGH_WATER``
     - RW
     - 0
     - Highest value of ``CELLS_IN_USE`` since reset or the last write. A
       write of any value sets it to the current ``CELLS_IN_USE``. It follows
       ``CELLS_IN_USE`` one cycle later. The write acts when at least one
       byte is strobed, and a write with no strobed byte changes nothing.
   * - 0x000C
     - ``CELLS``
     - RO
     - 32768
     - Number of cells in the buffer (the ``CELLS`` parameter of the build).
   * - 0x0010
     - ``CT_START_CELLS``
     - RW
     - 1
     - Bits 2:0: number of cells of an open frame that must be written before
       a cut-through copy of it starts, 1 to 4. A write of another value
       answers ``err`` and changes nothing.
