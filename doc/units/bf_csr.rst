bf_csr
======

``bf_csr`` is the register block of the bridge. It terminates the AXI4-Lite
port, keeps the global registers and the per-port configuration, turns table
commands into management beats, keeps every counter and drives the interrupt.
The register tables are in the Interface document, sections Global registers
and Counters.

Access engine
-------------

The write address and write data channels are accepted independently and
each is held in its own register, so AW may come before W or after it. A read
address is held the same way. One access engine serves one access at a time.
When a held write (both halves present) and a held read wait together, the
engine alternates between them. A new write is only started once the
previous write response has been taken, and the same holds for reads, so at
most one write and one read are in progress.

The engine decodes the window from address bits 19:16 and handles the access
as follows.

.. list-table::
   :header-rows: 1

   * - window
     - handling
     - cycles from start to response
   * - 0x0
     - decided in the global register block in one cycle
     - 3
   * - 0x1 to 0xA
     - request on ``regs[window - 1]``, held until ``ack``
     - 4 plus the cycles from ``req`` to ``ack``, or 67 when the unit does
       not answer
   * - 0xC to 0xE
     - counter read or clear through the counter bank
     - 7 when the bank is free, at most 75
   * - others
     - SLVERR
     - 3

The ready signals of the three address and data channels are low while
``rst`` is high, so nothing is accepted during reset, and an access in the
first cycle after it is taken normally. A unit that has not answered within
64 cycles of the request gets its request dropped, and the access ends with
SLVERR (read data 0). A unit must assert ``ack`` only while ``req`` is high.
The two low address bits are ignored, so every access is to a whole word.
Partial strobes are applied bytewise to the global registers, and a range
check applies to the merged value. The table command register takes only
whole words.

Global registers and configuration
----------------------------------

The per-port registers drive ``cfg.port_cfg`` directly, and
``cfg.global_cfg`` is registered once more. ``init_done`` in it is low while
the ``init_busy`` input is high or the counter sweep runs, which is also what
``INIT_STATUS`` shows.

The interrupt status collects ``irq_src`` bits 7:0 and, in bit 8, a lost
counter event. A status bit is set in every cycle its source is high and is
cleared by a write of 1. When the source is still high during the clearing
write, the bit stays set, so a level source cannot be lost. ``irq`` is the OR
of status and mask, registered.

Table commands
--------------

Software fills the twelve shadow words and then writes ``TABLE_CMD`` with go.
The command becomes one ``mgmt_t`` beat on ``mgmt_host``, with the shadow
words as data, and ``valid`` is held with a stable beat until ``ready``. The
command then waits for its completion on ``mgmt_done``. That port also carries
frame beats and the learn, aging and timer beats of other units, so we take
only a beat with ``mgmt_valid`` set and the same table, index and operation.
A completion with ``done`` copies the read data into the shadow words (for a
read) and sets done. A completion with ``error``, or with neither flag (no
stage owns the table), sets error. Shadow writes are refused while a command
is busy, so a read result never mixes with software data.

Because the command travels the pipeline as a beat, a table write meets the
frames that look up the same entry in pipeline order. A frame whose beat
entered the pipeline before the command's beat sees the old entry, and a
frame whose beat entered after it sees the new one. For example, when the
host rewrites the filter of handle 7 while frames of handle 7 arrive, each
frame gets exactly one of the two filters, decided by its arbiter slot.

Counters
--------

The counters live in 34 banks, each a ``bf_ram_1r1w`` of 64-bit words with
its own read-modify-write pipeline, and each bank takes one operation per
cycle. We split them so that no bank is shared by two units, except through
merge registers that cannot overflow.

.. list-table::
   :header-rows: 1

   * - banks
     - entries
     - codes
     - fed by
   * - 9 wire banks, one per port index
     - 32
     - 0 to 5, 7 to 10, 19 to 21, 23 to 25
     - queue of ``bf_mac``
   * - 9 forwarding banks, one per port index
     - 64
     - 6, 11 to 18, 22, 26 to 31 (entry = code), 48 to 55 (entry 32 to 39)
     - 22 merge registers per index, and any queue head with such a code
   * - 16 per-stream banks, one per code
     - 1,024
     - one of 32 to 47
     - queue of the one unit that reports the code

Each of the ten sources has a 16-entry queue for its wire and per-stream
events. A forwarding event of a code that its source owns goes to a merge
register instead, which adds it to what it holds. The owners are fixed by
the bridge's source numbering.

.. list-table::
   :header-rows: 1

   * - codes
     - owner
   * - 6, 14
     - ``bf_mac`` and ``bf_buf``
   * - 11, 12, 16
     - ``bf_fdb``
   * - 13, 48 to 55
     - ``bf_qm``
   * - 15, 18
     - ``bf_buf``
   * - 17
     - ``bf_parse`` and ``bf_fdb``
   * - 26 to 30
     - ``bf_edit``

A merge register is 24 bits wide and adds the amounts of all its owners in
one cycle (codes 6, 14 and 17 have two). Each forwarding bank has a scan
pointer over its 22 registers that moves one register per cycle and turns a non-zero register into one add of
its whole value, while the register restarts from that cycle's amounts. A
forwarding code from a unit that does not own it (only the unit tests send
one) takes the queue path and gets the bank in a cycle whose scanned register
is zero.

The merge registers and the scan pointer of one port index form the module
``bf_csr_cnt_merge``, placed once per index as ``g_merge[i].u_merge`` in
``bf_csr_counters``. The queues, the request matrix, the arbiters and the
host operation stay in ``bf_csr_counters``. The module takes the events as
they arrive and, as its only control input, the hold of its bank (sweep or
host operation). It gives the scanned register and its code, which depend on
its own registers only. The bank decides the send from that value and the
hold in the same way as the module does, so no combinational path runs
through the module. The module picks an event by owner, code and index
alone. That is the same choice as in ``bf_csr_counters``, because an owner's
event of a merge code and a legal index never goes to a queue.

A bank takes, in this order, its sweep, a host read or clear, the scanned
register (forwarding banks) and the queue head picked by a round-robin
arbiter. The host operation is held in a register. On a wire or per-stream
bank it waits for a cycle in which no head asks for the bank, or 64 cycles,
whichever comes first. On a forwarding bank it goes at once and the scan
pointer stands still for that cycle.

The bank pipeline reads in its first cycle, adds the low half in the second
and the high half in the third, where it also writes. The carry crosses a
register, so no add is wider than 32 bits. The two operations ahead of a read
have not written yet, so the pipeline forwards their results: the low half
and later the high half from the operation one ahead, or the whole word from
the one two ahead. Back-to-back events of one counter and two sources that
report the same counter in one cycle are therefore all counted.

Why no event is lost
~~~~~~~~~~~~~~~~~~~~

We look at the worst traffic the ports and the host can offer: minimum
frames at line rate on all eight ports (84 bytes of wire time, 21 core
cycles a frame), 64-byte host frames back to back (a header beat and eight
data beats, 9 cycles a frame), every frame multicast to all ports, express
frames that cut preemptable ones into 64-byte fragments, and every
per-stream code counted for every frame. The ingress pipeline takes one beat
every two cycles, so no more than 0.5 frames per cycle reach the per-stream
and forwarding codes. The events then arrive at these rates, in events per
core cycle.

.. list-table::
   :header-rows: 1

   * - events
     - worst rate
     - merged before the bank by
   * - receive of one port: frames, bytes or one error code, continuation
       mPackets, reassembly
     - 4 per 21 cycles (host index 2 per 9)
     - the MAC's registers, scanned every 234 cycles
   * - transmit of one port: frames, bytes, stomps, underruns, continuation
       mPackets, ``hold``
     - 4 per 21 cycles, plus ``hold`` (host index 2 per 10, frame records of
       a header, a timestamp and eight data beats)
     - the same
   * - ingress drops of one port (VLAN, no destination, learn, init, no
       cell, truncated, bad frame)
     - 2 per 21 cycles (host index 2 per 9)
     - the sources' own registers and the merge registers
   * - refused copies of one destination, multicast to all ports
     - 0.5, each counted twice (total and class)
     - 81 registers in ``bf_qm``
   * - edits of one port, both contexts back to back at 60 bytes
     - 2 frames per 8 cycles, two codes each
     - 40 registers in ``bf_edit``
   * - one per-stream code
     - 0.5
     - nothing, one event per beat

The merging is what keeps the banks below one operation per cycle. Without
it, the events of one port at line rate with every frame refused on every
port would come to well over one per cycle.

.. list-table::
   :header-rows: 1

   * - bank
     - worst event rate
     - worst burst
     - why it keeps up
   * - wire bank
     - 16 events per 234-cycle scan of ``bf_mac`` plus one per rise of
       ``hold``, and never two in one cycle
     - 52 consecutive cycles, during the scan of its index
     - one source at one event per cycle at most
   * - per-stream bank
     - one per pipeline beat, 0.5 per cycle
     - one event, never in two consecutive cycles
     - one source, at most every other cycle
   * - forwarding bank
     - 22 adds per 22 cycles, whatever the events
     - none, the registers absorb it
     - the scan is one operation per cycle by construction

Wire and per-stream banks. Every such bank has exactly one source. Its queue
head is therefore served in the cycle it shows up, except when the host takes
that cycle, and the host takes it only after waiting 64 cycles. A wire bank
is asked for in a run of cycles only while ``bf_mac`` scans the 26 codes of
its index. A ``hold`` turn of the same port can fill a zero pair of that
scan or, once it has waited a cycle, stop the scan for a cycle. ``hold`` of
one port rises at most every other cycle, so the stops add at most one cycle
for every two of the run, and the run is at most 52 cycles. A per-stream
bank is asked for at most every other cycle, because a code is counted at
most once per pipeline beat, and the two events that ``bf_frer`` sends for
one beat are of two codes. The host therefore finds a free cycle within 53
cycles and never has to take one, so a queue never holds more than the event
of the cycle and the one behind it.

During the sweep after reset, events for a bank wait. A wire bank is done
after 32 cycles. The MAC drops frames while the core is in reset, so it
counts only frames received whole after it, and a frame with its preamble
takes 72 bytes or 18 cycles. At most the 14 events of cycles 18 to 31 can
wait, and the 16-entry queue holds them. A per-stream
bank is done after 1,024 cycles, and the ingress drops every frame until the
table sweep of ``bf_fdb`` (4,096 entries) has ended, so no per-stream event
waits for it.

Forwarding banks. A merge register is visited every 22 cycles, plus one
cycle for each host operation in between. The access engine starts a counter
access at most every 7 cycles, so a visit comes at most 26 cycles after the
one before, and at most 90 cycles after reset (a 64-cycle sweep). Each
owner sends at most one event of 16-bit amount per cycle, so a register
holds at most 90 x 2 x 65,535 (about 11.8 million), below 2\ :sup:`24`.
The checker ``bf_csr_cnt_merge_chk`` fails when a merge register wraps.
Nothing is dropped, however fast the owners report. In practice the owners
merge their own events first: ``bf_qm`` keeps its refused copies per
destination and class and sends each of its 81 registers in turn, one every
cycle, and ``bf_edit`` does the same with 40 registers. Their amounts are a
few tens at most.

A queue that is full when an event arrives, or an event that finds neither a
queue nor a register, loses the event. It sets ``IRQ_STATUS`` bit 8, and the
checker ``bf_csr_counters_chk``, bound into every test that contains the
counters, fails on it.

Reads, clears and the sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read of a low word sends a read operation to the bank, returns bits 31:0
and keeps bits 63:32 in one shared register, which a read of any high word
returns. A write to either word sends a clear. On a wire or per-stream bank,
an event that waits for the bank when a read or clear arrives is counted
before it. On a forwarding bank the host goes first, and an amount still in
a merge register is added after it.

After reset every bank clears itself, one entry per cycle. The wire banks are
done after 32 cycles, the forwarding banks after 64 and the per-stream banks
after 1,024, and each bank
takes events again as soon as it is done. Events for a bank that is still
clearing wait in their queues or merge registers. Counter accesses from the host wait until all
banks are done, and ``INIT_STATUS`` shows busy until then.

Verification
------------

``make unit-csr_axil`` runs the testbench in ``dv/unit/csr_axil``. It drives
the AXI4-Lite port with random valid and ready timing and random AW and W
order, and models the registers, a register file per unit window, the
pipeline's handling of table commands and every counter. The results of the
last run are in the table below.

.. list-table::
   :header-rows: 1

   * - check
     - result
   * - register reset values, bytewise strobes, refused writes, unmapped
       addresses and windows, watchdog
     - pass
   * - concurrent reads and writes of independent registers
     - pass
   * - table commands with completions among unrelated beats, error and
       ownerless completions, refused commands
     - pass
   * - nine sources on shared counters, bursts of nine events on one
       counter, random counters (the class block at 0xC1000 included),
       per-port events during the sweep
     - pass
   * - 64-bit reads of a counter climbing past 2\ :sup:`32` while read
     - pass
   * - one event per cycle on one counter past 2\ :sup:`32`
     - pass
   * - reset during counter traffic, a read in the first cycle after it,
       reset values and cleared counters afterwards
     - pass

``make unit-csr_counters`` drives ``bf_csr_counters`` alone for 20,000
cycles per case, with every count checked after each case that must not
lose an event, and host reads as fast as the register engine makes them
(one every 7 cycles). The worst cases follow the table of the derivation
above: the MAC at one event per cycle in runs of 52 to one wire bank, every
owner of a forwarding code at one event per cycle with amounts up to 65,535,
and the per-stream sources at one event per beat and code. The last two
cases overload a per-stream bank on purpose, which no unit does, to show
where the flag rises. ``bf_csr_counters_chk`` is told to expect the loss in
those two only. The last run gave these results.

.. list-table::
   :header-rows: 1

   * - load
     - result
   * - one source at 15 events in 16 cycles to one per-stream bank, host
       reads of that bank
     - nothing lost, host wait at most 10 cycles
   * - the same on a wire bank
     - nothing lost, host wait at most 13 cycles
   * - two sources at one event in two cycles each on one per-stream bank
     - nothing lost
   * - MAC scan at one event per cycle, runs of 52 per index, host reads of
       the scanned banks
     - nothing lost, host wait at most 54 cycles
   * - every forwarding owner at one event per cycle, host reads of the
       forwarding bank of the busiest index
     - nothing lost, host wait at most 2 cycles
   * - per-stream sources at the pipeline rate, two codes per beat for FRER
     - nothing lost, host wait at most 3 cycles
   * - all of the above together
     - nothing lost, host wait at most 53 cycles
   * - overload: one source at one event per cycle, host reads of its bank
     - events lost, the first after 506 cycles (each read waits 64 cycles)
   * - overload: two sources at 1.5 events per cycle on one bank
     - events lost, the first after 15 cycles
