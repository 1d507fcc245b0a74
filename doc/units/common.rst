Shared primitives
=================

Every unit builds its RAMs, clock crossings, small FIFOs, arbiters and FCS
logic from the modules in ``rtl/common``. They are listed in
``rtl/common/common.f``. Their assertions live in bound checker modules in
``rtl/chk``, listed in ``rtl/chk/chk_common.f`` together with
``bf_common_binds.sv``, which binds each checker to every instance of its
module. All resets are synchronous and active high.

RAM wrappers
------------

``bf_ram_1r1w`` is a simple dual-port RAM with one write port and one
registered read port. Read data appears in the cycle after ``re`` and holds
its value while ``re`` is low. A read of the address that is written in the
same cycle returns the old contents. ``bf_ram_1p`` is the one-port version.
Its read is registered in the same way, and a write leaves ``rdata``
unchanged.

The simulation model fills the array with random words at time zero
(``$urandom``, under ``ifndef SYNTHESIS``). Nothing may rely on RAM contents
that the design has not written. A table that needs valid bits clears them
with its own sweep.

Both wrappers take a ``READ_LATENCY`` parameter. ``bf_ram_1p`` accepts 1 (the
default) or 2, ``bf_ram_1r1w`` 1 to 4. Every cycle past the first is one more
register behind the read, so the data appears ``READ_LATENCY`` cycles after
``re`` and still holds while ``re`` is low. The write is seen the same way at
every latency. A read returns every word written in an earlier cycle, and the
old word when the write is in the same cycle. For synthesis with
``BF_RAM_MACROS`` defined, an array of more than 4,096 bits is built by
``bf_ram_tiles`` from ASAP7 register file tiles with the same ports and
timing. The Synthesis and timing document, section RAMs, describes the
mapping and where the tiled array places the registers of a longer latency.

In the tiled array a write reaches the tiles two cycles after it is
presented, through a distribution tree of registers, so that no logic of the
caller drives a tile pin and no register drives more than a few dozen of
them. Rows of tiles form write groups of 16 rows divided by the number of
words packed to a line (at least one row). The write port ends in the first
stage after a compare of the group bits of ``waddr``.

.. list-table:: Write stages of ``bf_ram_tiles``
   :header-rows: 1

   * - stage
     - copies
     - contents
     - tile pins driven per register bit
   * - 1
     - one per write group
     - enable for its group, row in the group, line, word in the line
     - none (feeds stage 2)
   * - 1
     - one
     - enable, full address, data (also the bypass copy)
     - none (feeds stage 2)
   * - 2
     - one per tile row
     - enable for its row, line, word select
     - tile columns of the row (address), ``WIDTH`` (mask)
   * - 2
     - one per write group
     - data
     - rows of the group times words per line, at most 16
   * - 2
     - one
     - enable, full address, data (bypass only)
     - none

A read issued to the tiles would miss the writes still in these stages, so
it compares its address with the single bypass copy and takes the word of
the youngest match instead of the tile word. A read whose inputs pass the
read group registers (``READ_LATENCY`` 3 or 4 with ``GROUP_ROWS``) reaches
the tiles a cycle later and compares with stage 2 only. The ports therefore
keep the rule of the behavioural model exactly, which is what every caller
relies on:

.. list-table:: Read of one address around a write in cycle t
   :header-rows: 1

   * - read issued in cycle
     - ``rdata``, ``READ_LATENCY`` cycles later
   * - t - 1 or earlier
     - old word
   * - t
     - old word
   * - t + 1 or later
     - written word, until the next write

The enables and the first stage of the bypass copy load every cycle, and the
other copies load only with their own write. The stages have no reset,
because the wrappers have none. A register of enables holds a defined value from the first clock edge
at which the caller's ``we`` is defined, and a caller keeps ``we`` low
during its reset, so two edges of reset are enough to empty the stages.
The ``ram_tiles`` unit test compares the tiled array with the behavioural
model, also on reads one, two and three cycles after a write of the same
word.

.. list-table:: ``bf_ram_1r1w #(DEPTH = 1024, WIDTH = 32, READ_LATENCY = 1)``
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``we``
     - in
     - 1
     - write enable
   * - ``waddr``
     - in
     - ``$clog2(DEPTH)``
     - write address
   * - ``wdata``
     - in
     - ``WIDTH``
     - write data
   * - ``re``
     - in
     - 1
     - read enable
   * - ``raddr``
     - in
     - ``$clog2(DEPTH)``
     - read address
   * - ``rdata``
     - out
     - ``WIDTH``
     - read data, ``READ_LATENCY`` cycles after ``re``

.. list-table:: ``bf_ram_1p #(DEPTH = 1024, WIDTH = 32, READ_LATENCY = 1)``
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``en``
     - in
     - 1
     - access enable
   * - ``we``
     - in
     - 1
     - write when ``en`` is high, read otherwise
   * - ``addr``
     - in
     - ``$clog2(DEPTH)``
     - address
   * - ``wdata``
     - in
     - ``WIDTH``
     - write data
   * - ``rdata``
     - out
     - ``WIDTH``
     - read data, ``READ_LATENCY`` cycles after a read

The checkers assert that every address used is below ``DEPTH``. Because the
RAMs have no reset, the checks start after the first clock edge, by which
the synchronous resets of the logic driving ``we``, ``re`` and ``en`` have
taken effect. ``DEPTH`` must be at least 2.

Synchronizers
-------------

``bf_sync #(WIDTH = 1, STAGES = 2, RESET_VALUE = '0)`` is a chain of
``STAGES`` flops per bit, with ports ``clk``, ``rst``, ``d[WIDTH-1:0]`` and
``q[WIDTH-1:0]``. The bits are independent, so a multi-bit value may only
cross if at most one bit changes at a time (a Gray count) or if it is stable
long enough to be sampled twice. It is also the way a reset status crosses:
synchronize the other domain's reset level with ``RESET_VALUE`` set to the
value that is safe while the own domain is in reset.

``bf_sync_word #(WIDTH = 8, RESET_VALUE = '0)`` carries a whole word, such
as a configuration register, from ``src_clk`` to ``dst_clk`` with a toggle
handshake through ``bf_sync``. Its ports are ``src_clk``, ``src_rst``,
``src_data``, ``dst_clk``, ``dst_rst`` and ``dst_data``. ``dst_data`` only
ever holds ``RESET_VALUE`` or a value that ``src_data`` presented, and it
follows a change of ``src_data`` after at most two handshakes. A reset of one
side keeps both copies and the handshake state, and only a reset of both
sides returns ``dst_data`` to ``RESET_VALUE``. Each side waits 16 of its own
cycles after its reset, which covers clocks up to three times apart. The
MAC document describes its use and timing.

Defining ``BF_SYNC_RANDOM_DELAY`` in simulation makes every bit that changed
within 1 ns before a clock edge arrive new or old at random, as after
metastability. Bits of one word then arrive up to one cycle apart. The
``cdc_fifo`` unit test runs with it, and top-level tests should too.

``bf_sync_pulse`` carries single-cycle pulses from ``src_clk`` to
``dst_clk``. Each source pulse flips a toggle, the toggle crosses through
``bf_sync``, and each change gives one destination pulse, three to four
destination cycles later. Source pulses must be at least two destination
clock periods apart (four source cycles from the 312.5 MHz core to a
156.25 MHz XGMII clock), or two of them merge and both are lost.

.. list-table:: ``bf_sync_pulse``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``src_clk``, ``src_rst``
     - in
     - source clock and reset
   * - ``src_pulse``
     - in
     - one-cycle pulse in the source domain
   * - ``dst_clk``, ``dst_rst``
     - in
     - destination clock and reset
   * - ``dst_pulse``
     - out
     - one-cycle pulse in the destination domain

Pulses are not carried across a reset, and a reset of one side alone never
makes a pulse. A ``src_rst`` alone leaves the toggle as it is. Only a reset
of both sides clears it, and ``dst_rst`` reaches the source side through a
``bf_sync`` for that. After ``dst_rst`` the destination follows the toggle
without comparing for eight cycles, long enough for its synchronizer to load
the true level and for a clear from a joint reset to arrive, so a pulse in
that window is lost. The toggle has its first defined value only after a
reset of both sides, which is why the Interface document asks for all resets
together at power-up.

``bf_gray_sync #(WIDTH = 32)`` samples a Gray-coded counter (``gray_in``)
from another domain. It passes it through two flops of ``bf_sync``, converts
it to binary and registers the result on ``bin_out``, so the value is three
``clk`` cycles old. The input must change by at most one code step per
source clock. Then at any sampling edge at most one bit is in transition,
and whichever way that bit resolves, the flops hold either the code before
the step or the code after it. Each sample is therefore a count the source
really held, at most one step away from its value at that edge. The bits of
``gray_in`` must be routed with a skew below one source clock period.

Clock-crossing FIFO
-------------------

``bf_cdc_fifo`` is an asynchronous FIFO of ``2**DEPTH_LOG2`` entries of
``WIDTH`` bits. The writer keeps a binary and a Gray write pointer, the
reader likewise, and each side sees the other's Gray pointer through
``bf_sync``. The entries are flops. The read side is first-word fall-through:
``rd_data`` shows the oldest entry whenever ``rd_valid`` is high, and the
entry is taken in a cycle with ``rd_valid`` and ``rd_ready`` both high.
Otherwise ``rd_data`` is zero, so that it is known after reset although
neither the entries nor the read pointer are reset. A
write is taken in a cycle with ``wr_valid`` and ``wr_ready`` both high. Each
side has a level output counted from its own view (the write level includes
entries the reader has taken but not yet reported).

.. list-table:: ``bf_cdc_fifo #(WIDTH = 72, DEPTH_LOG2 = 4)``
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``wr_clk``, ``wr_rst``
     - in
     - 1
     - write clock and reset
   * - ``wr_valid``
     - in
     - 1
     - write request
   * - ``wr_ready``
     - out
     - 1
     - write taken this cycle if ``wr_valid``, low while full or inactive
   * - ``wr_data``
     - in
     - ``WIDTH``
     - write data
   * - ``wr_level``
     - out
     - ``DEPTH_LOG2 + 1``
     - entries in use as seen by the writer, 0 while inactive
   * - ``wr_active``
     - out
     - 1
     - write side usable
   * - ``rd_clk``, ``rd_rst``
     - in
     - 1
     - read clock and reset
   * - ``rd_valid``
     - out
     - 1
     - ``rd_data`` holds an entry, low while inactive
   * - ``rd_ready``
     - in
     - 1
     - reader takes the entry
   * - ``rd_data``
     - out
     - ``WIDTH``
     - oldest entry, zero while ``rd_valid`` is low
   * - ``rd_level``
     - out
     - ``DEPTH_LOG2 + 1``
     - entries in use as seen by the reader, 0 while inactive
   * - ``rd_active``
     - out
     - 1
     - read side usable

Reset handshake
~~~~~~~~~~~~~~~

A Gray-pointer FIFO is only consistent when both pointers restart together,
so a reset of either side flushes the whole FIFO through a request and
acknowledge round trip. No pointer is cleared by its own reset. A pointer is
cleared only while the other side is known to be holding, because a Gray
pointer that jumps from a value to zero can be sampled as any mixture of the
two.

The handshake uses three levels, each crossing through ``bf_sync``:
``flush_req`` from the writer, and ``flush_ack`` and ``restart`` from the
reader. The write side moves through ``WrSettle``, ``WrRequest``,
``WrRelease`` and ``WrRun``. The read side moves through ``RdSettle``,
``RdRestart``, ``RdHold`` and ``RdRun``. A side is active only in its run
state and only while its own reset is low.

.. list-table:: Write reset
   :header-rows: 1

   * - step
     - write side
     - read side
   * - 1
     - ``wr_rst``, then 16 settle cycles with ``flush_req`` low. Inactive.
     - Still active. It may drain entries written before the reset.
   * - 2
     - Raises ``flush_req`` (``WrRequest``).
     - Sees ``flush_req``, goes inactive, clears its pointer and raises
       ``flush_ack`` (``RdHold``).
   * - 3
     - Sees ``flush_ack``, clears its pointer and drops ``flush_req``
       (``WrRelease``).
     - Holds.
   * - 4
     - Waits.
     - Sees ``flush_req`` low and the write pointer at zero. Drops
       ``flush_ack`` and becomes active, empty (``RdRun``).
   * - 5
     - Sees ``flush_ack`` low and the read pointer at zero. Becomes active,
       empty (``WrRun``).
     - Active.

.. list-table:: Read reset
   :header-rows: 1

   * - step
     - write side
     - read side
   * - 1
     - Still active. Entries it writes now are flushed.
     - ``rd_rst``, then 16 settle cycles. Inactive, ``restart`` high,
       ``flush_ack`` low.
   * - 2
     - Sees ``restart``, goes inactive and raises ``flush_req``.
     - Waits in ``RdRestart`` for ``flush_req``.
   * - 3 to 5
     - As steps 2 to 5 of a write reset.
     - As steps 2 to 5 of a write reset. ``restart`` drops with the
       acknowledge.

The settle cycles make sure that a level left over from a handshake that the
reset interrupted is never taken as a fresh answer. They cover a round trip
of the synchronizers as long as the two clock periods are within a factor of
three of each other, which holds for every FIFO in the bridge (the core
clock is twice the XGMII clock). If the write side finds ``flush_ack`` high
after settling, the reader is already holding for an earlier request, so the
writer clears its pointer and finishes that flush instead of starting one.

The outcome for data is simple. Entries written before a reset may be read
out until the read side learns of the flush, and the rest are lost. Once
both sides are active again the FIFO is empty, and no entry from before the
flush ever comes out. The first write can be taken in the first cycle in
which ``wr_active`` is 1. The handshake ends within 64 periods of the slower
clock after the last reset of either side, a bound the unit test checks.

The checker ``bf_cdc_fifo_chk`` asserts that each side is inactive during
its own reset, that ``wr_ready``, ``rd_valid`` and both levels are zero
while inactive, that the levels never exceed the depth, that neither
pointer moves without a transfer or a flush, and that the head entry is
stable while the reader stalls.

Synchronous FIFO
----------------

``bf_fifo #(WIDTH = 32, DEPTH = 8)`` is a small FIFO in flops with the same
valid and ready handshakes and first-word fall-through read. ``wr_ready`` is
high when the FIFO is not full and ``rd_valid`` when it is not empty, and
both are low during ``rst``. A full FIFO does not take a write in a cycle in
which it is read, to keep ``wr_ready`` free of a path from ``rd_ready``.
``DEPTH`` need not be a power of two. The checker ``bf_fifo_chk`` keeps a
shadow copy of the contents and asserts the order of the data, the level and
the stability of the head entry.

.. list-table:: ``bf_fifo``
   :header-rows: 1

   * - port
     - direction
     - width
   * - ``clk``, ``rst``
     - in
     - 1
   * - ``wr_valid``, ``wr_ready``
     - in, out
     - 1
   * - ``wr_data``
     - in
     - ``WIDTH``
   * - ``rd_valid``, ``rd_ready``
     - out, in
     - 1
   * - ``rd_data``
     - out
     - ``WIDTH``
   * - ``level``
     - out
     - ``$clog2(DEPTH + 1)``

Ethernet CRC
------------

``bf_crc32_d64`` is combinational. It advances the Ethernet CRC-32 register
(reflected polynomial ``0xEDB88320``) over the first ``nbytes`` bytes of
``data``, where byte 0 of the wire sits in ``data[7:0]`` and lane k in
``data[8k+7:8k]``, as on XGMII. ``nbytes`` runs from 1 to 8, counted from
lane 0. A frame starts with ``crc_in`` at ``32'hFFFFFFFF`` and each word
feeds the previous ``crc_out`` back. The FCS is ``~crc_out`` after the last
byte, sent least significant byte first, which is the value Python's
``zlib.crc32`` returns for the same bytes. For example, the nine bytes
``"123456789"`` end with ``crc_out`` at ``32'h340BC6D9`` and an FCS of
``32'hCBF43926``.

The logic is one XOR network per byte count, each unrolled at elaboration
from the bit-serial definition, followed by an eight-way select.

.. list-table:: ``bf_crc32_d64``
   :header-rows: 1

   * - port
     - direction
     - width
   * - ``crc_in``
     - in
     - 32
   * - ``data``
     - in
     - 64
   * - ``nbytes``
     - in
     - 4
   * - ``crc_out``
     - out
     - 32

Arbiters
--------

``bf_rr_arb #(N = 4)`` grants the first requester at or after its priority
pointer, wrapping around. The grant is combinational from ``req`` and the
registered pointer, so it can change whenever ``req`` changes. The pointer
moves to the requester after the winner only in a cycle with ``accept``
high, so a grant that is not taken stays with the same requester. With every
requester asking and every grant taken, each requester wins exactly once in
every N grants.

``bf_arb_2level #(N = 17)`` holds two ``bf_rr_arb`` instances. Requesters
with ``high`` set go to the first and the rest to the second, and any high
request wins over every low one. Each level keeps its own pointer, which
moves only when that level's grant is accepted.

.. list-table:: ``bf_rr_arb`` and ``bf_arb_2level``
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - clock and reset
   * - ``req``
     - in
     - N
     - requests
   * - ``high``
     - in
     - N
     - ``bf_arb_2level`` only, requester is in the high level this cycle
   * - ``accept``
     - in
     - 1
     - the grant is taken this cycle
   * - ``grant``
     - out
     - N
     - one-hot grant, zero without requests
   * - ``grant_index``
     - out
     - ``$clog2(N)``
     - index of the granted requester
   * - ``grant_valid``
     - out
     - 1
     - some request is granted

N must be at least 2. The checkers assert a one-hot grant of a requester,
that the grant holds while not accepted and the requests do not change, and
for two levels that a high request always wins.

Verification
------------

Each test below is run by ``make unit-<name>`` and prints ``PASS <name>``.
Expected values come from models in the testbench or from Python's zlib.

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - ``ram``
     - 40,000 cycles of random reads and writes on a 48 x 45 ``bf_ram_1r1w``
       at read latencies 1 and 4 and a 32 x 16 ``bf_ram_1p`` against model
       arrays, a third of them with a read and a write of one address in one
       cycle
   * - ``ram_tiles``
     - 20,000 cycles of random reads and writes on fifteen ``bf_ram_tiles``
       arrays over the register file models, each against a behavioural
       ``bf_ram_1r1w`` (or ``bf_ram_1p``) of the same shape and read
       latency. The shapes cover the three tile kinds, packed narrow words,
       several tile columns, a depth that is not a multiple of the tile,
       latencies 1 to 4, row groups with and without their input registers
       (among them a short last group and the cell RAM's 527-bit word in
       groups of 16 rows) and one-port use. A quarter of the reads address
       the word written one, two or three cycles before, and each of those
       distances must be compared at least 200 times per shape
   * - ``fifo``
     - 60,000 cycles on depths 5 and 8 against queue models, with phases of
       heavy and light traffic and one-cycle resets in mid-traffic followed
       by a write in the first cycle after reset
   * - ``crc``
     - 400 random frames of 1 to 1,600 bytes (every length from 1 to 16 and
       1,600 among them), fed 8 bytes a word, against ``zlib.crc32``
   * - ``arb``
     - 40,000 cycles of random requests and accepts against pointer models
       for ``bf_rr_arb`` (N = 5) and ``bf_arb_2level`` (N = 17), and
       stretches with every requester asking that check every window of N
       grants
   * - ``cdc_fifo``
     - write and read clocks of 312.5 MHz and 156.25 MHz in both directions
       and 312.5 MHz on both, each with ±100 ppm and a phase offset, random
       backpressure and a sequence scoreboard. Per clock pair: a joint
       reset, then eight one-cycle write resets and eight one-cycle read
       resets in mid-traffic, each followed by a transfer attempt in the
       first cycle after the reset. Then 1,200 resets of random sides at
       random spacing, many landing in a running handshake. On the same
       clocks a ``bf_sync_pulse`` carries pulses at random spacing from the
       minimum up, from ten destination cycles after its reset (each must arrive
       once, within five destination cycles)
       and a ``bf_gray_sync`` samples a Gray counter (each sample must lie
       between the count six read cycles earlier and the current count). It
       runs with ``BF_SYNC_RANDOM_DELAY``
