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
     - 7 when the bank is free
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

Each of the ten counter sources has an eight-entry queue. The event at the
head of a queue goes to the bank of its counter. There are 25 banks: one per
port index (0 to 8, 32 counters each, addressed by code) and one per
per-stream code (16 banks of 1,024 counters, addressed by handle). Every bank
is a ``bf_ram_1r1w`` of 64-bit words with its own read-modify-write pipeline,
and each cycle it takes one operation: the head event picked by a round-robin
arbiter among the sources that wait for it, or a host read or clear. The host
operation is held in a register and takes the first cycle in which no head
asks for its bank. After 16 cycles of waiting it goes first, so that a
saturated bank cannot hold an AXI4-Lite read for ever.

We let the host wait because a read that took its cycle at once would put a
source that sends one event per cycle to a polled bank one event behind per
read, and it would lose events after eight reads. With the wait, such a
source only falls behind when it leaves its bank no free cycle for 16 cycles.

The bank pipeline reads in its first cycle, adds the low half in the second
and the high half in the third, where it also writes. The carry crosses a
register, so no add is wider than 32 bits. The two operations ahead of a read
have not written yet, so the pipeline forwards their results: the low half
and later the high half from the operation one ahead, or the whole word from
the one two ahead. Back-to-back events of one counter and two sources that
report the same counter in one cycle are therefore all counted.

Why the banks keep up
~~~~~~~~~~~~~~~~~~~~~

A bank takes one operation per cycle, and we show that the events it gets
stay well below that.

* A per-port bank sees the events of one port. A minimum frame takes 84
  bytes of wire time, which is 21 core cycles at 10 Gb/s. A received frame
  gives at most four events (frames, bytes, one error and one drop), and so
  does a transmitted one, which makes 8 events in 21 cycles (0.38 per cycle).
  Admission drops counted for an egress port add at most one per pipeline
  beat (0.5 per cycle), so a port bank stays below 0.9 per cycle. The host
  index sees at most one 64-byte frame per 9 cycles on the 64-bit stream,
  about 0.45 per cycle with the same four events.
* A per-stream bank holds one code, and every code is counted at most once
  per frame. The pipeline takes at most one beat every two cycles, so the load
  is at most 0.5 per cycle. ``CNT_STREAM_SDU`` is counted either in the
  pipeline or later from the buffer stage, never both for one frame.

Short bursts (for example all ten sources on one counter in one cycle) wait
in the queues. A queue that is full when an event arrives loses it, sets
``IRQ_STATUS`` bit 8 and fails an assertion in simulation. ``make
unit-csr_counters`` drives one and two sources at the rates of the Interface
document and checks that loss begins only above one operation per cycle.

Reads, clears and the sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read of a low word sends a read operation to the bank, returns bits 31:0
and keeps bits 63:32 in one shared register, which a read of any high word
returns. A write to either word sends a clear. An event that waits for the
bank when a read or clear arrives is counted before it.

After reset every bank clears itself, one entry per cycle. The per-port banks
are done after 32 cycles and the per-stream banks after 1,024, and each bank
takes events again as soon as it is done. Events for a bank that is still
clearing wait in their queues. Counter accesses from the host wait until all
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
       counter, random counters, per-port events during the sweep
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
lose an event. The last run gave these results.

.. list-table::
   :header-rows: 1

   * - load on one bank
     - result
   * - one source at 15 events in 16 cycles, host reads of that bank
     - nothing lost, host wait at most 10 cycles
   * - the same on a per-port bank, spread over its codes
     - nothing lost
   * - two sources at one event in two cycles each
     - nothing lost
   * - one source at one event per cycle, host reads of that bank
     - events lost, the first after 170 cycles (each read waits 16 cycles)
   * - two sources at 1.5 events per cycle together
     - events lost, the first after 16 cycles

Not built yet
-------------

A counter event lost to a full queue is flagged but cannot be recovered.
The registers of the other units live in their own windows.
