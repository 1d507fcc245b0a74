bf_mac
======

``bf_mac`` holds the eight XGMII MACs, their clock-crossing FIFOs, the host
stream adapter, the merge of transmit captures toward ``bf_time``, the MAC
counters and the register window 1. Each port is one ``bf_mac_port`` with a
receive MAC (``bf_mac_rx``) in the XGMII receive domain, a transmit MAC
(``bf_mac_tx``) in the XGMII transmit domain, the IEEE 802.3br merge
sublayer around them, and the core side of its two receive and two transmit
contexts (``bf_mac_rx_core``, ``bf_mac_tx_core``). Context ``2p`` is the
express MAC of port ``p`` and context ``2p+1`` the preemptable MAC.

.. list-table::
   :header-rows: 1

   * - module
     - clock
     - job
   * - ``bf_mac_rx``
     - receive
     - lane 4 realignment, preamble check, FCS check and strip, length
       checks, receive capture, FIFO write
   * - ``bf_mac_rx_core``
     - core
     - FIFO read onto ``bf_rx_if``, truncation on reset, receive counters
   * - ``bf_mac_tx_core``
     - core
     - ``bf_tx_if`` into the FIFO, frame release count, drop while inactive
   * - ``bf_mac_tx``
     - transmit
     - frame start, preamble or SMD, FCS or mCRC, terminate, deficit idle
       count, underrun, transmit capture, choice between express,
       preemptable and verify mPackets, cutting and resuming preemptable
       frames
   * - ``bf_mac_merge_tx``
     - transmit
     - eight-word look-ahead of the preemptable FIFO that tells whether a
       fragment may end before the next word, and whether enough of the
       frame is in hand to start a fragment
   * - ``bf_mac_merge_rx``
     - receive
     - verify and respond detection, reassembly of SMD-S and SMD-C
       fragments into the preemptable receive FIFO
   * - ``bf_mac_verify``
     - transmit
     - verify handshake, verify timer, respond requests
   * - ``bf_mac_port``
     - all three
     - one port: the above, five ``bf_cdc_fifo``, the tick samplers and the
       crossings of the merge configuration and status
   * - ``bf_mac_host_rx``, ``bf_mac_host_tx``
     - core
     - AXI4-Stream to and from the host contexts
   * - ``bf_mac_cnt``
     - core
     - counter merge onto ``bf_cnt_if``
   * - ``bf_mac_regs``
     - core
     - register window 1, verify status events and ``irq``

With ``preempt_enable`` clear the port behaves as a plain MAC. Frames
written to ``tx[2p+1]`` are then sent whole after any waiting express frame,
with the normal SFD, and nothing is ever cut.

Receive path
------------

The receive MAC registers the XGMII word and keeps the previous one. A start
character (0xFB with its control bit) on lane 0 or lane 4 of the incoming
word sets the lane offset, and from the next cycle on the aligned word is
either the previous word (lane 0) or the upper half of the previous word
followed by the lower half of the current one (lane 4). The frame state
machine sees every frame with its start character on lane 0 of an aligned
word. Because the offset only changes at a start character, the idle lanes
that the realignment drops or repeats between frames are always idle.

The start word must carry six preamble bytes (0x55) and the SFD (0xD5) as
data. Otherwise the frame is dropped and counted as an XGMII error. The data
words follow. The first control character other than the error character
ends the frame. It must be the terminate character (0xFD), else the frame is
marked ``xgmii_error``. An error character (0xFE) inside the frame marks the
frame ``xgmii_error`` as well and is passed on as a data byte, so the FCS
check normally fails too.

The CRC register runs over every byte of the frame, FCS included, with
``bf_crc32_d64``, and a good frame leaves the register at the residue
0xDEBB20E3. The payload is delayed by one word. A full word is written to the
FIFO when the next full word arrives, so at the terminate the last four bytes
in hand are the FCS and are dropped. When the terminate word has more than
four data bytes, its remaining payload bytes are written in the following
cycle, which is always free because a new frame starts with a preamble word.
The status goes with the eop word:

.. list-table::
   :header-rows: 1

   * - status bit
     - set when (lengths count the bytes with FCS)
   * - ``fcs_bad``
     - the CRC register does not end at the residue
   * - ``xgmii_error``
     - an error character in the frame, or a control character other than
       terminate ends it
   * - ``runt``
     - fewer than 64 bytes
   * - ``oversize``
     - more than ``cfg.port_cfg[p].max_frame_len`` bytes
   * - ``truncated``
     - the frame was cut by a full or inactive FIFO, a disabled port, or a
       receive reset (set by the core side)

An oversize frame is ended at the first full word that takes its count past
the limit. The word before it is written as the eop, so the frame delivered
is at most ``max_frame_len`` bytes long, and the rest up to the terminate is
dropped. The eop carries ``oversize``, and ``xgmii_error`` as well when an
error character came in the frame up to and including the word that ended
it, so the frame counts as an XGMII error. A frame with no payload byte left
after the FCS is not delivered and is counted as a runt. ``max_frame_len``
reaches the receive domain as a whole word (see Configuration crossing), and
the receive MAC takes it at the start of each frame, so a write while the
frame arrives does not affect it.
``rx_enable`` is a single bit and crosses through ``bf_sync``. A port with
``rx_enable`` low takes no new frame, and a frame in progress when it falls
is ended as truncated.

The core side reads the FIFO whenever it has a word and presents it on
``bf_rx_if`` one cycle later. Because the core clock is twice the receive
clock, the FIFO never fills while both sides run, which the checker asserts.

Receive latency from the start character at the XGMII inputs to the sop on
``bf_rx_if`` is about four receive cycles (input register, realignment, the
one-word delay), plus the FIFO's two-stage synchronizer and the output
register of the core side.

Receive capture
---------------

``time_base.tick_gray`` is sampled in the receive domain with
``bf_gray_sync``. When a start character is seen in the input register, the
sampled tick is stored, and ``lane4`` is set for a start on lane 4, which
``bf_time`` turns into 3.2 ns (four byte lanes of 0.8 ns) after it has looked
up the PHC of the edge. ``frac`` is always 0. The capture travels with the sop word as
``cap``. The sampler is not reset by a port reset, so a frame in the first
cycle after a reset still gets a valid capture.

The capture carries a constant offset, which ``bf_time`` removes with the
per-port latency register. ``make unit-mac_rx`` compares the capture with the
core tick at the moment the testbench drives the word holding the start
character, corrected for the lane. The capture is 2 ticks (6.4 ns) earlier on
every frame, because the synchronizer and its output register make the
sampled tick three receive cycles old when the start is seen two receive
cycles after it was driven. The test also checks that frames starting on
lane 4 show the same mean offset as frames on lane 0 once the lane is taken
out. PHY latency comes on top and is not part of this figure.

Transmit path
-------------

The core side writes every ``bf_tx_if`` word into the express transmit FIFO
and counts frames released to the transmit side in a four-bit counter, which
crosses as Gray code through ``bf_gray_sync``. A store-and-forward frame is
released with its first word, because the reader feeds at 16 Gb/s. A
cut-through frame (``ct`` at sop) is released when its 12th word or its eop is
written, whichever comes first. The transmit side starts a frame only when the
frame at the head of its FIFO has been released, so the release count does
the job of a FIFO level threshold and also covers frames shorter than the
threshold.

The threshold of 12 words covers the slot jitter of a cut-through copy. Let
word ``i`` of a frame arrive at ingress at ``t0 + 6.4i`` ns. Its cell is
complete 6.4 ns times the words left in the cell later, the writer waits up to
one wheel revolution (32 ns) for its slot and the reader up to another 32 ns,
and the reader then hands the eight words of the cell over at one per core
cycle (3.2 ns). Word ``i`` at position ``j`` in its cell therefore enters the
transmit FIFO between ``44.8 - 3.2j`` and ``108.8 - 3.2j`` ns after its
arrival. The MAC needs word ``i`` 6.4 ns after its start plus 6.4 ns per word,
so it must start at least 102.4 ns after ``t0`` in the worst case. The 12th
word (word 11, position 3 of the second cell) cannot enter the FIFO before
``t0 + 96 + 9.6 = t0 + 105.6`` ns, so a start at the 12th word never
underruns. Eleven words would meet the bound exactly, so 12 keeps one word of
margin. The price is the wait for the second cell at ingress, about 51 ns
after the first cell, which fits the 90 ns that the cut-through budget leaves
for the start threshold, headers and arbiter wait.

The express context holds at most 24 words in its FIFO (``ExpressAheadWords``
in ``bf_mac_port``). Its core side drops ``ready`` at that level, so the reader
behind it stops asking for read slots and leaves them to the preemptable
context of the port. The limit is twice the cut-through threshold and covers
the refill time of the reader (one revolution of 32 ns and the read), so a
copy on the express context never runs dry because of it.

The transmit side builds each frame lane-0 aligned: a preamble word, the data
words, a last word with the FCS and the terminate behind the last data byte,
and when those do not fit, a tail word. The FCS is ``~crc``, or ``crc`` itself
(a stomped FCS) when ``stomp`` is set at eop. A half-word shifter places the
frame on lane 0 or lane 4 of the output register.

The gap after a frame follows the deficit idle count. With ``n`` data bytes
in the last word, the terminate lands four bytes into a new half word when
``n mod 4`` is not zero. The gap of 12 bytes is shortened by ``n mod 4`` bytes
while the deficit (0 to 3) allows it, and stretched to the next lane 0 or
lane 4 otherwise, so every gap is between 9 and 15 bytes and the average is
12. The next start comes ``floor((offset + q) / 2)`` words after the last data
word, on lane ``4 * ((offset + q) mod 2)``, where ``q = floor(n / 4) + 4`` plus
one for a stretched gap. A frame that is not ready at that point starts on
lane 0 of the first word where it is ready, and the deficit is cleared.
``make unit-mac_tx`` sends 100 back-to-back frames of 64, 65, 69, 127 and
1,518 bytes and measures 100.005 % of the line rate over the run in transmit
byte times (the target is at least 99.9 %), with every gap between 9 and 15
bytes.

When the FIFO is empty inside a frame (an underrun, or the FIFO becoming
inactive), the last word is built as if one byte were left: an error
character, the CRC so far as a stomped FCS and the terminate. The rest of that
frame is read and discarded when it arrives, and ``CNT_TX_UNDERRUN`` is
counted.

``xgmii_txd`` and ``xgmii_txc`` come straight from the output register of
``bf_mac_tx``, with no logic between the flop and the port. The SDC asks for
a maximum output delay of 2,000 ps and a minimum of -200 ps on these ports
(Synthesis and timing, Constraints). The Interface document gives no XGMII
pin timing, so these figures are the flow's and not the specification's. A
minimum of -200 ps means the data must not change until 200 ps after the
clock edge, which is more than the clock-to-output delay of a flop. Before
placement the outputs therefore fail hold by 112 ps at the slow corner and
157 ps at the fast corner. We rely on the hold repair of the layout flow,
which inserts delay buffers on these nets, and do not add delay in the RTL.

Transmit capture
----------------

For a frame with ``ts_request`` set at sop, the transmit side stores the tick
sampled in its domain at the cycle it starts the frame, plus one tick for
lane 4, with the frame's tag. At the end of every frame, one result word
(sent or underrun, stomped, byte count, capture and tag) goes through a
four-entry ``bf_cdc_fifo`` to the core. The core side pops it, counts it, and
offers the capture to a round-robin merge of the eight ports, which drives
``txcap`` one cycle later. A capture that loses the merge waits in its FIFO.
``make unit-mac_tx`` finds the capture 8 ticks (25.6 ns) earlier than the
core tick at which the start character appears on ``xgmii_txd`` (three
transmit cycles of sampler age and one of output register), with the same
mean for lane 0 and lane 4 starts.

Resets
------

Every FIFO crossing carries the reset handshake of ``bf_cdc_fifo``, and the
logic on each side follows the FIFO's active flags.

.. list-table::
   :header-rows: 1

   * - reset
     - receive side
     - transmit side
   * - receive reset of port p
     - The receive MAC ignores its input during reset and takes a frame only
       when its start character comes while the FIFO is active again. The
       core side closes an open frame with a truncated eop (one filler byte)
       as soon as either side of its FIFO is inactive, and ``rx[2p].active``
       falls one cycle after that eop. ``rx[2p].active`` rises again only
       when both sides of the FIFO run (the write side's flag crosses through
       ``bf_sync``), so every frame whose start character arrives after that
       is received.
     - verification restarts (Merge sublayer)
   * - transmit reset of port p
     - unaffected
     - The MAC drives idle. ``tx[2p].active`` and
       ``pstate.state[p].tx_active`` are low until the FIFO handshake is
       done. Meanwhile the core side takes and drops every word (ready
       high), and it keeps dropping the frame that was in flight until its
       eop, also after the FIFO is active again.

       Each context counts the frames it writes to the FIFO and the final
       results that come back for them (``sent`` or ``underrun``, with the
       ``preemptable`` bit naming the context). When the FIFO is active
       again, whatever is still outstanding was discarded and is added to
       ``CNT_DROP_TX_RESET``, as is every frame whose first word is dropped
       while the FIFO is inactive. The transmit MAC writes a result only
       with the terminate character, up to two cycles after the last word
       (the tail and the lane 4 half), so a frame cut by the reset has no
       result.
   * - core reset
     - The receive MACs find their FIFOs inactive and drop frames. A frame in
       progress is abandoned without writing.
     - The transmit MACs see ``open`` fall and send idle. A frame on the wire
       is ended like an underrun.

``CNT_DROP_TX_RESET`` is exact only if every result that the transmit MAC
wrote before a transmit reset is read on the core side before the frame FIFO
of its context is active again, because the core side adds what is still
outstanding in that cycle and a later result would pay for a new frame. A
result crosses the result FIFO in at most two transmit cycles and three core
cycles and waits at most eight core cycles on the capture merge, about 48 ns
in all. The frame FIFO turns active again, and the result FIFO is flushed, no
earlier than 16 transmit cycles (102.4 ns) after the reset ends, when the
transmit side has settled. The bound checker of ``bf_mac_port`` counts the
results written and read per context and asserts that they are equal in the
cycle in which the frame FIFO turns active again
(``a_results_before_handshake``). A core reset flushes the result FIFO, so
the counts are realigned until its read side is active again, and a
transmit reset that begins before that is not checked.

The transmit side cannot rely on its FIFO's active flag alone after a core
reset. The write side of ``bf_cdc_fifo`` waits 16 settle cycles before it asks
for the flush, and until the request arrives the read side stays active and
still shows the words written before the reset. The core side's release count
has been reset to zero meanwhile, so it no longer matches the transmit side's
count of started frames, and an old frame at the head of the FIFO would look
released. We therefore send a second level, ``open``, from the core side of
each transmit context. It is a register of the write side's active flag, so
it falls at the first core edge of a reset and rises only after the flush is
complete on both sides. The transmit MAC reads it through ``bf_sync`` and
starts a frame only while it is high, ends a frame in progress like an
underrun when it falls, and holds its started count at zero while it is low.
The release count crosses through ``bf_gray_sync``, whose output register
makes it one transmit cycle slower than ``open``, so the zeroed count is never
seen before ``open`` is seen low.

The crossing itself takes time. A byte written before a core reset can still
be placed on XGMII up to three transmit cycles (19.2 ns) after the first core
edge with the reset high: two cycles of synchronizer and one more for the
upper half of a lane 4 word. An old frame can start up to two cycles (12.8 ns)
after that edge, so after a core reset of four cycles or more no old frame
starts once the reset has ended. After a shorter reset an old frame can still
start just after it, and it is cut with an error character at once. A
synchronizer that resolves late adds one transmit cycle to these figures in
silicon. From then on nothing written before the reset is sent, and frames
written after it go out whole.

Frames whose start character arrives during the FIFO handshake after a
receive reset are dropped and not counted. With the current ``bf_cdc_fifo``
the handshake ends about 26 receive cycles after the reset, so a frame in
the first cycle after a receive reset is dropped, which ``make unit-mac_rx``
shows. The test accepts either outcome for that frame, but a frame that
arrives must be whole and correct.

Configuration crossing
----------------------

The port configuration lives in ``bf_csr`` in the core domain, but the
length limit and the merge configuration are used in the XGMII domains. A
plain ``bf_sync`` per bit would let a write while the port runs arrive with
some bits new and some old for one cycle. Going from 1,536 (0x600) to 1,535
(0x5FF), for example, the receive MAC could see 1,024 and cut a good frame
as oversize, and a write of ``PORT_CTRL`` that sets preemption and
verification together could enable preemption without verification for a
cycle. We therefore carry each word whole with ``bf_sync_word``, one for the
receive side and one for the transmit side of each port.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - destination
     - taken by
   * - ``max_frame_len``
     - 12
     - ``xgmii_rx_clk``
     - ``bf_mac_rx`` at the start character, ``bf_mac_merge_rx`` at SMD-S
   * - ``tx_enable``, ``preempt_enable``, ``verify_enable``,
       ``add_frag_size``, ``verify_time``
     - 25
     - ``xgmii_tx_clk``
     - ``bf_mac_verify`` continuously (the timer at each verify sent),
       ``bf_mac_tx`` at the start of each preemptable frame for the minimum
       fragment

``bf_sync_word`` copies its input into a holding register and flips a
request toggle. The toggle crosses through ``bf_sync``, and the destination
then loads the holding register, which has been stable for at least the two
synchronizer cycles, and answers with its own toggle. Until the answer is
back the holding register does not move. A write that comes meanwhile is
not lost: the source compares its input with the holding register and sends
again as soon as the answer arrives, so the copy skips intermediate values
but always ends with the last one. The worst case is a write just after a
request went out. One round trip plus one more request then takes about 64
ns (10 XGMII cycles), inside the 16 cycles that the Interface document gives
for a new value to take effect.

Resets need care because the two toggles live in different domains. A
reset of one side alone keeps the toggles, the holding register and the
copy. The synchronizers of the toggles have no reset, so a request or
answer in flight is still seen after the reset and the handshake simply
completes. The side in reset neither sends nor loads, and after its reset
it waits 16 cycles before it does. A core reset therefore leaves the XGMII
copies as they were until ``bf_csr`` presents its reset values, which are
then sent like any write. Only a reset of both sides (the power-up reset)
clears the toggles and sets both registers to the reset values
(``MaxFrameLenReset``, and ``VERIFY_TIME`` reset with ``tx_enable`` set and
the other enables clear).
Each side sees the other's reset through a synchronizer of its own, so
they clear at slightly different times. The 16 settle cycles cover a round
trip of the synchronizers for clocks up to three times apart, so a
toggle cleared on the other side is never taken for a fresh request or
answer while the holding register moves.

The checker of ``bf_mac_port`` records every value that the core side
presents and asserts at every XGMII clock that each copy is one of them or
the reset value. ``bf_sync_word_chk`` asserts that the holding register is
stable while a request is open. ``make unit-mac_rx`` writes the limit about
280 times while 160 frames arrive, with lengths around the limits and a
receive reset in the middle, and checks each frame against the values that
its start time allows. ``make unit-mac_preempt`` writes ``add_frag_size``
between 1 and 2 about 90 times under preemptable traffic and checks every
fragment against the minimum of the frame's own value. ``make
unit-mac_tx_core_reset`` writes both words about 180 times across its 15
core resets and 15 transmit resets, with values whose bits all differ
(0x7FFFF and 0x80000 for the verify time), and checks at the end that both
copies hold the last value written. The three tests run with
``BF_SYNC_RANDOM_DELAY``. With the former bit-by-bit crossing both fail
(a 1,022-byte frame cut as oversize under a limit of 1,535, and a 132-byte
fragment of a frame that started with ``add_frag_size`` 2).

Merge sublayer
--------------

Transmit. ``bf_mac_tx`` picks the next mPacket when it is idle, in this
order: a respond, a verify, an express frame, the rest of a cut preemptable
frame, a new preemptable frame. ``hold`` (through ``bf_sync``) keeps the last
two back while preemption is active. A preemptable frame that starts while
preemption is active gets SMD-S with the frame count, which rotates 0 to 3
over such frames, and it may be cut. Otherwise it goes with the express SFD
and is never cut. A cut is made before a word, only while preemption is
active and an express frame is ready or ``hold`` is high, only when the
fragment already holds at least ``(1 + add_frag_size) * 64 - 4`` frame
bytes (with the ``add_frag_size`` in
force when the frame started), and only when at least 60
frame bytes are left. The fragment then ends with the mCRC and a terminate
and no data byte. We keep its CRC register, byte count and capture, and the
continuation starts with five preamble bytes, SMD-C with the same frame count
and the fragment count code (0 for the first continuation, then 1, 2, 3,
0 and so on). Cuts fall on 8-byte boundaries because the FIFO words are 8
bytes wide.

A cut made while ``hold`` is high sets ``held_rest``, which stays set across
further cuts until the result of the frame's last fragment leaves, in the
cycle that launches its terminate. It crosses to the core through
``bf_sync`` and goes to the scheduler in ``bf_pstate_if``, which then
selects no preemptable frame on the port. A transmit reset or an inactive
preemptable FIFO clears it with the frame.

Each context also tells the scheduler whether it is idle
(``pstate.state[p].tx_idle``), which the selector needs before it moves a
class between contexts. The core side of the context clears the bit, from a
register, while ``bf_edit`` reports part of a frame inside (``busy`` in
``bf_tx_if``), while a frame is being written, and while a frame written to
the FIFO has no final result back (the outstanding count of the transmit
reset case above). A cut fragment gives no final result, so a rest that
waits between fragments keeps its context busy, and no signal of the
transmit domain has to cross for it. While the FIFO is inactive the bit is
set, because nothing in it will reach the wire. Once preemption is inactive
no fragment is cut, so a preemptable frame on the wire ends whole and a rest
goes in one continuation. ``bf_mac_tx_chk`` asserts that no cut is made while
preemption is inactive.

While the transmit copy of ``tx_enable`` is low, ``bf_mac_tx`` starts no express frame, no preemptable frame and no
continuation, and with preemption active it treats the low enable as
``hold``, so a preemptable frame on the wire is cut at its next cut point.
A verify or a respond still goes out, which keeps the verify handshake
alive while the port is stopped. ``held_rest`` also rises while the enable
is low and a preemptable frame waits between fragments, which covers a rest
that an express frame cut off just before the stop. The scheduler would
otherwise take that rest for the short count of its backlog. Frames that
reach the transmit FIFOs meanwhile wait there, and the core side is held
off by the FIFO levels as usual. The enable comes through ``bf_sync_word``
rather than a synchronizer of its own, which keeps it in the Interface
bounds of the other transmit copies (16 transmit cycles). ``bf_mac_tx_chk``
asserts that nothing but a verify or respond starts while it is low.

The mCRC is the FCS of the frame bytes sent so far with the last two bytes
on the wire inverted, which is the CRC value XORed with 0x0000FFFF when x31
is taken as the top bit. In our byte order (FCS byte 0 in bits 7 to 0) it is
``~crc ^ 32'hFFFF0000``. A CRC register run over a fragment and its mCRC
ends at 0x609D321C instead of 0xDEBB20E3.

To know whether 60 bytes are left, ``bf_mac_merge_tx`` holds up to eight
words of the preemptable FIFO and adds up the bytes from its head to the
first eop. Without an eop in view eight words are enough. The look-ahead
refills no faster than it is drained, so a preemptable frame that may be cut
only starts when eight words or its eop are in view. Back to back frames
keep the view full, and only the first frame after an idle period waits for
it (at most eight transmit cycles once the words are in the FIFO).

For example, a 128-byte preemptable frame (124 frame bytes) with an express
frame waiting is cut after 64 bytes, leaving 60. A 127-byte frame would
leave 59, so the express frame waits until it has ended.

The two egress readers of a port share one read slot per revolution, express
first, so while an express copy is read the preemptable FIFO gets no refill.
Without care this starves a preemptable fragment on the wire. Say a
continuation starts with eight words in hand and an express copy is dequeued
right after: the express reader takes every slot until its FIFO limit, about
five revolutions (25 transmit cycles), while the fragment needs a word every
transmit cycle until it reaches its next cut point (up to 14 words from the
moment the express frame is released) and eight more in view to make the cut.
We therefore start or resume a fragment that may be cut only when the frame's
eop is in hand or at least 32 words (``PreemptStartWords``) are in the FIFO and
the look-ahead together. The FIFO read level gives the words in the FIFO. For
the eop, the core side counts frame ends written into the preemptable FIFO and
sends the count as Gray code, and ``bf_mac_merge_tx`` compares it with the ends
it has taken out. The count crosses one stage slower than the FIFO's write
pointer, so an end that it shows is already readable, and a count that lags
behind is seen as a negative difference and ignored. The price is a later
start of a long preemptable frame after an idle period (at most 32 words at
16 Gb/s, about 130 ns).

Verify. ``bf_mac_verify`` runs in the transmit domain. With
``preempt_enable`` and ``verify_enable`` set, it sends a verify mPacket (SMD-V,
60 zero bytes, mCRC), waits the verify time for a respond and tries up to
three times. Preemption is active after a respond has arrived, and the
handshake ends as failed after the third time-out, with preemption off
until ``preempt_enable`` or ``verify_enable`` is cleared and set again, the
transmit side is reset, or the receive side restarts it (below). With
``verify_enable`` clear, preemption is active
as soon as ``preempt_enable`` is set. Every good verify received is answered
with a respond, whatever the configuration. The verify time is the register
``VERIFY_TIME`` in units of 64 transmit cycles (409.6 ns), reset 24,414
(10.0 ms). ``pstate.state[p].preempt_active`` and the port status register
show the state through ``bf_sync``. Two bits of the status can change in one
transmit cycle (verifying to succeeded is 1 to 2), and the synchronizers may
resolve them one core cycle apart, so the core side takes a new value only
after it has seen it in two cycles in a row. Each change it takes pulses
``verify_changed``, which sets the port's bit in ``PREEMPT_EVENT``.

The receive side restarts verification through ``link_up`` of
``bf_mac_merge_rx``, which is low during a receive reset, for four receive
cycles after it and while a link fault is seen. The four cycles make even a
one-cycle reset long enough to be caught by the transmit clock. ``link_up``
crosses through ``bf_sync``, and while it is low ``bf_mac_verify`` stays in
its send state with the attempt count cleared and asks for no verify. We do
not take the receive FIFO's active flag for this, because a core reset drops
it too and must leave the verify state alone. The synchronizer resets low, so
after a transmit reset the first verify waits two more transmit cycles for
the receive side.

``bf_mac_merge_rx`` looks for fault ordered sets on lanes 0 and 4 of the
aligned words. The realignment moves words by half a word only, so a set
stays on one of these lanes and the count of words between sets is that of
the wire. A word with a set clears a gap counter and adds its sets (one or
two) to a count that saturates at four. The fourth raises the fault, and 64
words without a set clear the count and the fault. The status reaches 1 at
most four transmit cycles after ``link_up`` falls, which is at the reset's
first edge or four receive cycles after the port samples the word with the
fourth set, so 25.6 ns and 51.2 ns against the 32 ns and 64 ns of the
Interface document.

Receive. ``bf_mac_merge_rx`` sees the aligned words of the receive MAC, which
itself ignores every mPacket other than SMD-E without counting it, as long as
its first five preamble bytes are right. Verify
and respond mPackets are accepted with exactly 60 zero bytes and a good
mCRC, and each gives one pulse to the transmit domain. SMD-S and SMD-C
mPackets are reassembled into the preemptable receive FIFO. The last four
bytes of a fragment are always held back, so the CRC register runs over
frame bytes only and can be carried into the next fragment, and at the
terminate the held bytes are compared with the FCS and with the mCRC of
that register. A byte packer turns fragments of any length into full words,
and full words are written one word late so that the last one can carry the
eop. A frame whose last fragment needs more bytes than the packer holds is
finished in the two cycles after the terminate, which are always free.

These two tail cycles also carry short frames. When no word of the frame has
been written yet, which can only be so for fewer than 16 frame bytes, the
first tail word carries the sop. A frame without a single frame byte has no
word at all, so the cycle after its terminate sends an ``event_only`` word
with ``runt`` set, and ``bf_mac_rx_core`` counts it as it counts the runt
events of the receive MAC. The checker asserts that this word never meets a
write.

The receive MAC ends an oversize express frame at the first full word that
takes its count past ``max_frame_len``. With the cut point ``C = 8 x
floor(max_frame_len / 8)`` it therefore passes on ``C`` bytes of a frame that
has at least ``C + 4`` frame bytes, and the whole frame otherwise.
``bf_mac_merge_rx`` stores ``C`` at SMD-S and, in every cycle of a fragment,
compares the frame bytes released by the four-byte hold with ``C + 4``. Bytes
that leave the hold are known to be frame bytes and not mCRC or FCS. Once
they reach ``C + 4``, the last word to pass on is either the pending word or
the word completed in that cycle. In the first case the pending word is
written as the eop with ``oversize``. In the second the pending word goes out
as usual and the completed word follows as the eop through the tail path.
The frame is then closed like a discarded one, so the rest of its fragment
and its later continuations are ignored, and ``bf_mac_rx_core`` counts the
eop in ``CNT_RX_OVERSIZE``. A fragment that ends bad in the cycle that
reaches ``C + 4`` counts as an assembly error instead, because the bytes of
that cycle are then not known to be frame bytes. A frame that ends before
``C + 4`` is checked at its FCS as before. ``frame_bytes`` never passes
``C + 12``, so a babbling partner cannot wrap it.

A continuation is taken only while a frame is open, with its frame count and
the expected fragment count. A continuation with another count, a fragment
ending with neither a good mCRC nor a good FCS, an error character, or a new
SMD-S while a frame is open counts one ``CNT_RX_ASSEMBLY_ERR`` for the frame.
An mPacket ends at its first control character, so an error character in it
is a bad end, and the lanes after a terminate are not looked at, as in
``bf_mac_rx``.
The rest of that frame (continuations with its frame count) is then ignored up
to the next SMD-S, and what was already written is closed with a truncated eop
marked ``discarded``. The preemptable receive context is store-and-forward in
the core (the header extractor never makes a cut-through candidate there), so
such a frame is dropped there, and ``bf_mac_rx_core`` does not count a
discarded eop again. Any other continuation without an open frame, and a start
word with an SMD that matches no code, count ``CNT_RX_SMD_ERROR``.

The reassembly results (continuation taken, frame reassembled, assembly error,
SMD error) travel to the core in the ``merge`` field of the words of the
preemptable FIFO. A result rides on the word written in its cycle, or goes as
a word of its own (``event_only`` with a good status) when none is written.
We chose this over pulse synchronizers because a receive reset then drops the
results together with the frame they belong to, and no toggle left over from
before the reset can make a false count. The checker asserts that no result
ever waits for a write.

Clock-crossing FIFO depths
--------------------------

Each port has four data FIFOs, one per context and direction, and a small
result FIFO (four entries) beside them. ``bf_cdc_fifo`` uses Gray pointers,
so a depth is a power of two. Each depth is the smallest power of two that
covers the most words its rule can ever put in the FIFO. The FIFOs are flop
arrays, so together they hold 8 x (2 x 8 x 116 + 2 x 32 x 89) = 60,416 bits,
where they held 209,920 bits at 64 words each.

.. list-table::
   :header-rows: 1

   * - FIFO
     - word
     - depth
     - most words in it
     - rule that bounds it
   * - receive, express
     - 116 bits (``rx_word_t``)
     - 8 (``RX_FIFO_DEPTH_LOG2`` 3)
     - 6
     - the core side reads every word it sees
   * - receive, preemptable
     - 116 bits
     - 8
     - 6
     - same
   * - transmit, express
     - 89 bits (``tx_word_t``)
     - 32 (``TX_FIFO_DEPTH_LOG2`` 5)
     - 24
     - ``ExpressAheadWords`` on the write side
   * - transmit, preemptable
     - 89 bits
     - 32
     - 32
     - ``PreemptStartWords`` less the look-ahead needs 24

Receive. The receive side writes at most one word per receive cycle, and the
core side reads a word in the cycle it sees it (``fifo_ready`` is only low in
core reset, when the FIFO is inactive anyway). Take a word written at a
receive clock edge. Its write pointer passes the two-flop synchronizer of the
core side within three core cycles, the word is read in that cycle, the read
pointer moves one core cycle later (9.6 ns after the write), and it passes
the two flops of the receive side within three receive cycles. The write
side therefore sees the slot free again at most 28.8 ns, under five receive
cycles, after the write, and never counts more than six words, the current
one included. The core clock is twice the receive clock, so the ±100 ppm
offsets do not add up over a frame. Eight words leave two words of margin,
and the checker still asserts that the FIFO never fills while both sides
run.

Transmit, express. The core side stops taking words when the level it sees
reaches 24 (Transmit path). That level counts words that the transmit side
has already read until their pointer crosses back, so it is never below the
true fill, and the FIFO never holds more than 24 words. The release of a
cut-through frame at its 12th word (Transmit path) fits below that, and 32 is
the next power of two. The write side never sees the FIFO full.

Transmit, preemptable. A fragment that may be cut starts or resumes only when
the frame's eop is in hand or the FIFO read level and the eight-word
look-ahead of ``bf_mac_merge_tx`` together reach 32 words (Merge sublayer).
With a full look-ahead the read level must reach 24, so the depth must be at
least 24, and 32 is the next power of two. A deeper FIFO does not start a
fragment earlier or give it more words, because the start only waits for the
32 words. The 32 words in hand cover the express reads that can stop the
refill of a running fragment (Merge sublayer), so a fragment never runs dry
at this depth either. Nor does the depth slow the refill of a full FIFO. From
the transmit side taking a word to new words arriving there, the loop is the
read pointer crossing (9.6 ns), the slot wait and cell read (12 core cycles,
38.4 ns), the eight words of the cell (25.6 ns) and the write pointer
crossing (19.2 ns), about 93 ns or 15 transmit cycles, while 32 words last
32.

A FIFO that is shallower than these figures shows as a stall of the write
side on the receive path (a frame cut as truncated) or as a preemptable frame
that never starts, and ``make unit-mac_preempt``, ``make unit-mac_top`` and
the top-level preemption tests run at these depths.

Host stream adapter
-------------------

``bf_mac_host_rx`` takes the host header beat and stores its fields as
``host_meta_t``. Every following beat becomes one word of the host context
``rx[16]``, with the header fields and a capture of ``time_base.tick`` at
sop. It takes at most one beat every two cycles (``s_axis_tready`` is low in
the cycle after a beat), so the host context stays within 10 Gb/s. The frame
bytes come without FCS, so the limits are 60 bytes (below it ``runt``) and
``MaxFrameLenLimit`` minus four (above it ``oversize``, the frame cut at the
beat that reaches the limit and the rest dropped). A last beat with
``tkeep`` 0 counts as one byte, and a header beat with ``tlast`` is dropped.

``bf_mac_host_tx`` sends frame records from ``tx[16]`` and timestamp records
from ``txts`` on ``m_axis``. At a record boundary a waiting timestamp record
goes first unless the last record was one, so neither kind starves. The
output register holds a beat while ``m_axis_tready`` is low, and the
adapter's frame and timestamp ready follow it within the cycle. Its frame
ready also depends on the sop of the word offered, because a word without
sop outside a record is dropped at once. So that neither ``m_axis_tready``
nor ``tx[16].valid`` reaches ``tx[16].ready`` in the same cycle, ``bf_mac``
puts a skid buffer (``bf_skid``) in front of the frame input of
``bf_mac_host_tx``. ``tx[16].ready`` is then a flop that is set while the
spare register is empty. An empty skid buffer passes the word straight
through, so frame records gain no cycle.

The adapter counts a frame record in ``CNT_TX_FRAMES`` of index 8 and its
frame bytes in ``CNT_TX_BYTES``, from a register set in the cycle in which the
record's last beat is taken, so ``m_axis_tready`` reaches no counter adder.
Timestamp records count nothing.

``txts.ready`` stays a combinational function of ``m_axis_tready``. The
Interface document has a timestamp record leave its two-step queue in the
cycle in which its first beat is taken, and the queue's level and drops
depend on that cycle. A skid buffer would take a record from the queue while
its first beat still waits on ``m_axis``, so with ``m_axis_tready`` low a
port would keep five timestamps instead of four. The path is four gates
long, but ``make synth`` times each unit alone with half a core period on
each side of a unit port, and any logic between a unit input and a unit
output fails that budget.

Counters
--------

Every (index, code) pair of the MAC has a 16-bit accumulator. Port ``p``
uses index ``p`` and the host uses index 8. Each cycle every accumulator adds
its increment, and a scan pointer visits one pair per cycle and sends its
value as one ``bf_cnt_if`` event when it is not zero, restarting the
accumulator from that cycle's increment. There is no queue that could fill.
The 26 codes up to ``CNT_TX_HOLD`` are kept (the host-drop code 22 stays zero
here), so a pair is visited every 234 cycles (749 ns), in which a port
receives or sends at most 936 bytes plus one frame of at most 2,047 bytes. No
accumulator can wrap and no count is lost even with minimum frames at line
rate on every port. A count reaches ``bf_csr`` at most 234 cycles after its
frame ended, plus one cycle for each forced hold turn below.

Hold keeps rising while software reads ``CNT_TX_HOLD``, and a rise must
reach that count within 64 cycles, so a waiting hold count (the lowest port
first) takes any cycle whose scanned pair is zero, and after waiting one
cycle it takes the scan's cycle, which then stands still. Without hold the
scan runs exactly as above. ``make unit-mac_cnt_hold`` measures at most 22
cycles from a rise to its event with every pair busy.

The hold turn must not wait for the scanned total to be read and compared
with zero before the visited total is read, because two 234-to-1
multiplexers of 16-bit totals in series do not fit one core cycle. Each accumulator therefore
has a flag that is set exactly while it is not zero. It is set by any
non-zero increment and cleared with the accumulator when a visit finds no
increment. The accumulators never wrap, so the flag matches the total. The
turn is decided from the flags of the scanned pair and of the hold pairs,
while the scanned total and the lowest waiting hold total are read in
parallel, and the turn picks one of the two in the last step.
``bf_mac_cnt_chk`` asserts that every flag equals its accumulator's
non-zero test.

.. list-table::
   :header-rows: 1

   * - code
     - counted
   * - ``CNT_RX_FRAMES``, ``CNT_RX_BYTES``
     - good frames, bytes with FCS (host frames without FCS)
   * - ``CNT_RX_TRUNCATED``, ``CNT_RX_XGMII_ERROR``, ``CNT_RX_OVERSIZE``,
       ``CNT_RX_RUNT``, ``CNT_RX_FCS_ERROR``
     - a bad frame counts once, under the first of these in this order that
       its status shows. A preamble or SFD error counts as XGMII error.
   * - ``CNT_TX_FRAMES``, ``CNT_TX_BYTES``
     - frames sent to the end, stomped ones included, bytes with FCS
   * - ``CNT_TX_STOMPED``
     - frames sent with a stomped FCS because ``stomp`` was set
   * - ``CNT_TX_UNDERRUN``
     - frames ended by an underrun (not in ``CNT_TX_FRAMES``)
   * - ``CNT_TX_FRAGMENTS``
     - continuation mPackets sent, counted at their end from the transmit
       result
   * - ``CNT_RX_FRAGMENTS``, ``CNT_RX_ASSEMBLY_OK``, ``CNT_RX_ASSEMBLY_ERR``,
       ``CNT_RX_SMD_ERROR``
     - reassembly results from the ``merge`` field of the preemptable
       receive words, as defined in the Interface document
   * - ``CNT_TX_HOLD``
     - rising edges of ``hold`` at the port's input, in the core domain

Host-bound frames, timestamp records, verify and respond mPackets are not
counted.

Interrupt
---------

``irq`` is a register of the OR of the eight ``PREEMPT_EVENT`` bits, including
the bits set and cleared in the same cycle, so a change that meets a clear of
its bit keeps ``irq`` high. ``bf_csr`` shows it as ``IRQ_STATUS`` bit 0.

Verification
------------

.. list-table::
   :header-rows: 1

   * - target
     - covers
   * - ``make unit-mac_rx``
     - one port at -100 ppm: 89 frames from 24 to 2,000 bytes on lanes 0 and 4
       with gaps of 5 to 16 bytes, FCS errors, error characters, runts,
       oversize, oversize with an error character ahead of the cut (counted
       as an XGMII error) and behind it (oversize), a bad preamble, a receive
       reset in mid-frame and a frame in the first cycle after it, every
       word, status, capture and counter against a testbench model with a
       bit-serial CRC
   * - ``make unit-mac_tx``
     - one port at -100 ppm: line rate and gaps, stomped frames, cut-through
       frames above and below the threshold, an underrun, a transmit reset in
       mid-frame and a frame at the first active cycle after it, every byte
       and FCS against a bit-serial CRC, captures and counters
   * - ``make unit-mac_tx_core_reset``
     - one port with traffic both ways at line rate and 15 core resets of 1
       to 5 cycles in mid-frame, in the preamble and in the gap: no byte of a
       frame written before a reset on XGMII later than the bound above, cut
       frames ending with an error character and a stomped FCS, frames
       written after the reset sent whole, no word of a frame whose start
       character came before a reset on ``rx[0]`` after it, and every frame
       that started after ``rx[0].active`` rose received whole
   * - ``make unit-mac_cnt_hold``
     - ``bf_mac_cnt`` alone for 40,000 cycles with every code of every
       index counting at random and hold rising on the eight ports: every
       increment is sent exactly once, and every hold rise within 40 cycles
       (22 measured)
   * - ``make unit-mac_hold``
     - one port at -100 ppm, 90 rounds of a 1,500-byte preemptable frame cut
       by hold once or twice, some with an express frame during hold, and
       express cuts without hold. The transmit clock drifts across every
       phase of ``hold``. For each rise and fall the word that acts on it
       (the cut, or the start of the continuation) must be launched at the
       third transmit edge after the core edge, or the fourth when the first
       edge comes within 1 ns of it, and 12.8 to 25.6 ns after it. The run
       measures 12.86 to 20.17 ns, with 9 of 270 changes at the fourth edge.
       ``held_rest`` must rise within 6.4 ns of the sampled terminate of the
       first cut, stay up across the second, fall between 3.2 ns before and
       6.4 ns after the terminate of the last fragment (measured -3.14 to
       +0.96 ns), and never rise for an express cut.
   * - ``make unit-mac_tx_enable``
     - one port at -100 ppm with preemption active, 60 rounds. In two of
       three rounds the enable falls 10 to 100 transmit cycles into a
       1,500-byte preemptable frame, and in the third into a 1,200-byte
       express frame. One to three express frames and a 200-byte
       preemptable frame are queued at the fall. In every sixth round a
       64-byte express frame cuts the preemptable frame first and the enable
       falls while it is on the wire. No mPacket may start at
       the 16th transmit edge after the fall or later, the preemptable frame
       must be cut with ``held_rest`` raised, and the express frame must end
       whole. After 300 to 900 transmit cycles the enable rises. The first
       mPacket must start by the 17th edge, every express frame must be
       sent, the fragments of the cut frame must add up to its 1,500 bytes
       and be followed by the 200-byte frame, and ``held_rest`` must fall.
       The run measures the first start 5 to 6 edges after the rise. With
       ``held_rest`` raised only by a cut under the stop, the rounds with an
       express cut first fail.
   * - ``make unit-mac_preempt``
     - one port with a link partner in the testbench on both sides, which
       checks and builds mPackets from the 802.3br rules with its own CRC.
       Transmit: no SMD-S or SMD-C before the partner's respond with traffic
       from reset (case 7), a frame cut by two express frames with fragment
       counts 0 and 1 (case 6), the 127 and 128-byte corner, a sweep of
       frames of 116 to 136 frame bytes with an express frame waiting from
       their start (cut after 64 bytes only when 60 or more are left), 40
       saturated preemptable frames with 60 express frames at random times,
       additional
       fragment size 1, hold, preemption disabled under a 1,500-byte
       preemptable frame with an express frame waiting (the frame ends whole,
       and ``tx_idle[1]`` stays low until it has) and again under a rest held
       by hold (the rest goes in one continuation although an express frame
       waits), a respond to a verify from the partner, a lost
       verify after a transmit reset (case 8), three verifies and failure
       without an answer, and verification disabled. Every fragment size,
       frame count, fragment count, mCRC and FCS and every frame byte are
       checked, as are ``CNT_TX_FRAGMENTS``, ``CNT_TX_FRAMES``,
       ``CNT_TX_HOLD`` and the absence of underruns. A transmit reset while a
       frame waits between fragments and one inside a fragment drop that
       frame, and the next SMD-S carries frame count 0. The verify status is
       checked after every reported change against the sequence the cases
       give (1 2, then 0 1 2 after each of two disables of preemption and
       three resets, 0 1 3, and 0 when verification is disabled). Receive:
       36 preemptable frames in up to five fragments cut at any byte, with
       express frames between fragments,
       and one wrong fragment count, one bad mCRC, one wrong frame count and
       one more wrong fragment count. Then directed cases: a continuation with
       no open frame, two unknown SMDs, an SMD-S while a frame is open, a
       frame of seven mPackets (the fragment count wraps), and a receive reset
       between fragments and one inside a fragment, each followed by the
       frame's continuation. Every frame on ``rx[0]`` and ``rx[1]`` is checked
       byte for byte, and ``CNT_RX_FRAGMENTS``, ``CNT_RX_ASSEMBLY_OK``,
       ``CNT_RX_ASSEMBLY_ERR``, ``CNT_RX_SMD_ERROR``, ``CNT_RX_TRUNCATED`` and
       ``CNT_RX_XGMII_ERROR`` against the cases
   * - ``make unit-mac_reassembly_limits``
     - one port, receive only: every length from ``C - 12`` to the limit
       plus 12 under limits of 1,522, 1,520, 64, 100 and 2,000, each as an
       express frame and as a preemptable frame whole and in two to four
       fragments, fragment ends from ``C - 5`` to ``C + 11``, long frames
       in up to seven fragments, runts of 0 to 63 frame bytes in one to
       three fragments (empty fragments included), 150 random frames, and
       oversize frames with an error character ahead of the word that ends
       them (an XGMII error on the express context, an assembly error on the
       preemptable one) or behind it (oversize on both), and frames of 64 to
       127 bytes with error characters in the lanes after every terminate,
       whole and in two or three fragments (good on both contexts).
       Every frame passed to ``rx[0]`` and ``rx[1]`` (bytes and status) and
       every receive counter are checked against a model of the length
       rules. Before the fix it fails on the first oversize preemptable
       frame (1,524 bytes passed on under a limit of 1,522), and with the
       runts first on a frame of one byte.
   * - ``make unit-mac_reset_outputs``
     - every block of the unit but the ``bf_mac`` top, and the receive and
       transmit clock-crossing FIFOs at the port's sizes, each in eight
       copies from their own random initial state. As in the gate-level
       reset check, the inputs other than clocks and resets stay 0, and each
       reset is released after 16 cycles of its clock. From the next falling
       edge on, for 256 transmit cycles, every output must agree between the
       copies. An output that differs depends on state that reset leaves
       alone, so it would be unknown in a gate-level run from X.
   * - ``make unit-mac_verify_restart``
     - one port with a partner that answers verifies: receive resets of 1
       and 300 cycles, a local fault on both lanes, a remote fault on lane
       4, sets 64 words apart and two words with two sets each (faults),
       sets 65 words apart, three sets on one or two lanes and other
       sequence ordered sets (no fault), a receive reset while a verify
       waits for its respond, one after a failed verification, a reset and
       a fault with verification disabled, and a core reset. Each restart
       must show status 1 within the bound of the Interface document plus 8
       core cycles, send no verify before the link is back and one within
       160 ns after it. It measures 27.3 to 33.1 ns for resets, 53.2 to
       57.6 ns for faults and 38.5 to 48.2 ns to the verify. Before the fix
       it fails at the first receive reset.
   * - ``make unit-mac_host``
     - host frames with ``tvalid`` gaps (runt and oversize included), frame
       and timestamp records with ``m_axis_tready`` stalls, and the counter
       increments of both directions against the frames and records sent.
       A frame record must count in the cycle after its last beat is taken.
   * - ``make unit-mac_top``
     - the ``bf_mac`` top with eight ports on their own clocks: one frame
       each way per port, a second frame on port 5 of 1,600 bytes with an
       error character as byte 100 (``CNT_RX_XGMII_ERROR``, not
       ``CNT_RX_OVERSIZE``), six frame records and three timestamp records
       to the host with ``m_axis_tready`` stalls (host ``CNT_TX_FRAMES`` and
       ``CNT_TX_BYTES``), the transmit captures through the merge, the
       counter events, ``pstate`` and the register window, then verification
       on port 3 against a silent partner with ``VERIFY_TIME`` 1: ``irq`` and
       ``PREEMPT_EVENT`` at the start and at the failure after three
       verifies, the clears, and the port status

Every test but the top test uses the port or host modules directly. The top
test is built without the two merge sublayer checkers, because Verilator
5.052 generates C++ that does not compile for them in the eight-port
``bf_mac``. The top test
sends only one frame each way per port (two into port 5) and six frame
records to the host, so the capture merge and the counter merge see no heavy
contention there. The receive test waits for
``rx[2p].active`` before its first frame and before the frames that follow
the reset.

Not built yet
-------------

* A start character in the same XGMII word as the previous frame's terminate
  (a gap below the five bytes that a receiver must accept) is not handled.
* The unit tests do not cover ``rx_enable`` going low or a full receive FIFO.
* The unit tests do not cover a core reset while a preemptable frame waits
  between fragments (the frame is then lost), an underrun of a preemptable
  frame, or ``preempt_enable`` falling while a frame is on the wire.
* The SMD and fragment count codes were compared with the values of IEEE
  802.3 clause 99 and match. The five-byte preamble of a continuation and the
  bit order of the mCRC still follow our own reading, which the link partner
  of ``make unit-mac_preempt`` shares, so that test cannot find a misreading
  of those two points.
* The express read-ahead limit and the preemptable start threshold were
  derived by hand from the slot timing above and are exercised only by the
  unit tests, which feed both transmit contexts directly. Their effect with
  the real readers is seen only at the top level.
