.. list-table::
   :header-rows: 1
   :widths: 12 20 8 12 48

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x0000
     - ``ID``
     - RO
     - 0x42465453
     - Identification, "BFTS" in ASCII.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - Register map version, major in bits 31:16 and minor in bits 15:0.
   * - 0x0008
     - ``SCRATCH``
     - RW
     - 0
     - Scratch register with no effect.
   * - 0x000C
     - ``RTAG_ETHERTYPE``
     - RW
     - 0xF1C1
     - Bits 15:0: EtherType of the R-TAG, for decode and insertion.
   * - 0x0010
     - ``INIT_STATUS``
     - RO
     - 1
     - Bit 0: busy. Set while any unit or the counter block runs its
       initialization sweep after reset.
   * - 0x0014
     - ``HOST_PVID``
     - RW
     - 1
     - Bits 11:0: VLAN of untagged frames from the host.
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0: MAC. Bit 1: time. Bit 2: FRER. Bit 3: scheduler, a
       configuration change error. Bit 4: stream gates. Bit 8: a counter
       event was lost. A bit is set while its source is asserted and cleared
       by writing 1 once the source has dropped. Bits 7:5 are reserved.
   * - 0x0024
     - ``IRQ_MASK``
     - RW
     - 0
     - Bits 8:0: interrupt enables. ``irq`` is asserted while any bit is set
       in both ``IRQ_STATUS`` and ``IRQ_MASK``.
   * - 0x0100 + 4k
     - ``TABLE_DATA[k]``
     - RW
     - 0
     - Shadow data, k = 0 to 11. Word k holds bits 32k+31:32k of the 384-bit
       entry. Writes are refused while a command is busy. A read command that
       completes without error overwrites all twelve words.
   * - 0x0140
     - ``TABLE_CMD``
     - RW
     - 0
     - Bits 15:0: index. Bits 20:16: table (``table_e``). Bit 24: 1 for a write,
       0 for a read. Bit 31: go, reads as 0. Only whole-word writes are
       accepted. A write is refused while a command is busy, and a write with
       go is also refused while ``INIT_STATUS`` is busy or when the table is
       0, 13, 14, 15 or above 17.
   * - 0x0144
     - ``TABLE_STATUS``
     - RO
     - 0
     - Bit 0: busy. Bit 1: done. Bit 2: error (index out of range, or no
       stage owns the table). Done and error are cleared by the next go.
   * - 0x1000 + 0x20p
     - ``PORT_CTRL[p]``
     - RW
     - 0x00000003
     - Port p = 0 to 7. Bit 0: receive enable. Bit 1: transmit enable,
       which stops the port's transmission while low (Port configuration).
       Bit 2: cut-through enable. Bit 3: preemption enable. Bit 4: verify
       enable. Bits 6:5: additional fragment size. Bit 8: null stream
       identification. Bit 9: source MAC and VLAN stream identification.
       Bit 10: IP stream identification.
   * - 0x1004 + 0x20p
     - ``PORT_MAX_FRAME[p]``
     - RW
     - 1522
     - Bits 11:0: maximum frame length in bytes. Values below 64 or above
       2,000 are refused.
   * - 0x1008 + 0x20p
     - ``PORT_EXPRESS[p]``
     - RW
     - 0xFF
     - Bits 7:0: one bit per traffic class, set for an express class.
   * - 0x100C + 0x20p
     - ``PORT_VLAN[p]``
     - RW
     - 0x00000001
     - Bits 11:0: PVID. Bits 18:16: default PCP.

Writes with partial strobes change only the strobed bytes, and range checks
apply to the merged value.
