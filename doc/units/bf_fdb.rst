bf_fdb
======

``bf_fdb`` is the VLAN and MAC lookup stage of the ingress pipeline. It
classifies each frame to a VLAN, filters it on ingress, finds its destination
set from the static stream entries, the MAC table or the VLAN's members, and
decides whether its source address must be learnt. Learning and aging
rewrite the MAC table through management beats that come back through the
pipeline, so they are ordered with the lookups.

Pipeline
--------

A beat enters in cycle 0 and leaves ``beat_out`` in cycle 6.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - work
   * - 0
     - VLAN entry read at the frame's VID, static stream entry read at its
       handle. Management reads and writes of ``TBL_VLAN`` and
       ``TBL_STATIC``.
   * - 1
     - Ingress check. CRC-32 of (FID, destination MAC) and (FID, source MAC).
   * - 2
     - Destination bucket read (or the bucket of a learn, aging or
       ``TBL_MAC`` beat).
   * - 3
     - Source bucket read. Destination compare. The new bucket of a learn,
       aging or ``TBL_MAC`` write is formed.
   * - 4
     - Bucket write. Source compare. Multicast set read. ``TBL_MCAST``
       reads and writes.
   * - 5
     - Destination set, drops, priority and learn decision. Counter events.
   * - 6
     - Output. The learn queues take the decision.

The VID is the first tag's VID, or the port's PVID for untagged and
priority-tagged frames (``host_pvid`` for the host), and is written into
``frame.vid``. A frame whose VLAN is invalid, or whose ingress port (bit 8
for the host) is not a member, gets ``DROP_VLAN`` and counts
``CNT_DROP_VLAN``. Otherwise the destination set is the port set of the
frame's static stream entry when ``sid_valid`` and the entry is valid, else
the port or multicast set of a destination MAC hit under the VLAN's FID, else
the VLAN's member set. It is then ANDed with the member set and the ingress
port is removed. An empty set gives ``DROP_NO_DEST`` and counts
``CNT_DROP_NO_DEST``. The frame also gets ``fid``, ``untag`` (the VLAN's
untagged set) and ``prio``, which is the tag's PCP, or the port's
``default_pcp`` for an untagged port frame (written into ``pcp`` as well),
or 0 for an untagged host frame. Host frames with ``host.direct`` skip all
of this and get ``dest`` = ``host.ports`` and ``prio`` = ``host.tclass``.
Frames that arrive dropped leave unchanged.

Bucket read-modify-write
------------------------

A bucket holds four entries in one 296-bit RAM word. Learn, aging and
``TBL_MAC`` beats read the bucket in cycle 2 and write the whole word back in
cycle 4. A beat two cycles behind reads the same bucket in that cycle 4, and
the RAM then returns the old word, so we register the written word and return
it instead. A beat three or more cycles behind reads after the write. A
frame that looks up an address right behind the learn of that address
therefore finds it, and two learns of one bucket in a row both land.

Learning
--------

In cycle 5 a frame asks for a learn when it passed the ingress check, its
VLAN has learning enabled, its source MAC is unicast, it is not known to be
bad, and the source lookup found no entry, or a dynamic entry with another
port, a multicast destination or the age flag set. A static entry is never
learnt over. The port is 0 to 7, or 8 for the host.

A request of a frame with ``at_eof`` goes into a shared queue of sixteen. A
request of a frame without it waits in one of the two slots of its context
until the writer's release on ``eof`` shows the frame's head cell, or, for a
frame that ended before the buffer stage, the stage's end notice on
``eof_notice``. A good result makes it ready, a bad one discards it. Every
frame without ``at_eof`` gets exactly one of the two, but the notice of a
short cut-through frame can come after the next record of its context has
passed cycle 6, which is why a context has two slots. The older ready slot
leaves first. A request is dropped and counted (``CNT_LEARN_DROP``) when the
shared queue is full, or when both slots of its context are taken, waiting
or ready but not yet sent.

Requests leave one at a time on ``mgmt_req`` as ``TBL_LEARN`` beats, round
robin over the slots and the shared queue. A pending aging visit and a
waiting request take turns, because at a short interval a visit is pending
again in the cycle after the last one left, and a fixed priority for aging
would keep every request out.
When a learn beat comes back through the pipeline, cycle 3 looks for (FID,
MAC) in its bucket:

* a dynamic entry is refreshed (age flag cleared) and given the new port,
  which counts as a move when the port changed,
* a static entry is left alone,
* a new address goes into the lowest free way,
* a full bucket drops the request and counts ``CNT_LEARN_DROP``.

Aging
-----

With ``FDB_AGE_INTERVAL`` at N, a ``TBL_AGE`` beat for the next bucket is due
every N local ticks, buckets in order. The pacer restarts its count when a
visit becomes pending, and the next visit cannot become pending before the
last one has left, so a late visit delays the rest of the pass and visits
never bunch up. A visit becomes pending in the cycle after the last one left
at the earliest, so at N of 1 or 2 visits are two cycles apart at best. The
beat sets the age flag of every dynamic entry in its bucket and removes those
that had it already. An entry that is learnt again in between loses its
flag, so an address without traffic is removed one to two passes after its
last frame. Static entries never age.

Initialization
--------------

After reset one entry of each table is cleared per cycle, 4,096 cycles at
full size, with ``init_busy`` high. Frames in that time leave with
``DROP_INIT`` (counted), management beats of the unit's tables get
``error``, and neither learn nor aging requests are sent.

Counters
--------

A frame beat can count once in cycle 5 (``CNT_DROP_VLAN``,
``CNT_DROP_NO_DEST``, ``CNT_DROP_INIT``, or ``CNT_LEARN_DROP`` of a full
bucket), and the learn queues count in cycle 6 with an amount of up to 2.
Beats are at least two cycles apart, so the two never fall in one cycle.

Verification
------------

``make unit-fdb_learn`` runs ``dv/unit/fdb_learn`` with 16 buckets, so
buckets fill often. The testbench stands in for the arbiter and the buffer
stage: it takes ``mgmt_req`` beats with random gaps, injects them into
``beat_in`` in turn with frames, and sends releases (good, bad or none) for
frames without ``at_eof``. Its model keeps the VLAN, MAC, static and
multicast tables with its own table-driven CRC-32, updates them in pipeline
order and compares every output beat whole. It covers 6,000 random frames
over all contexts (tags, priority tags, unknown VLANs, broadcast, multicast,
static MAC and stream entries, direct host frames, frames dropped upstream),
VLAN filtering and flooding, learning, moves and full buckets, aging from
the middle of the run and at interval 2 in its last quarter (at least 20
new addresses learnt there), a frame looking up an address right behind its learn
(the read-modify-write bypass), end notices 20 to 80 cycles after the
record so that the next record of the context comes first, and the full
shared learn queue. The learn requests, the counters and the statistics
registers are checked against the model, which frees a slot when its
request is loaded into the output register. The last run checked 8,251
frames, with 1,359 addresses learnt, 1,451 moves, 1,297 removed by aging,
2,231 lookups right behind a learn and 309 requests waiting behind another
of their context.

``make unit-fdb_age_interval`` runs the pacer and the request port alone. It
counts aging visits in windows of 2,000 cycles for intervals from 1 to
2\ :sup:`32` - 1, and sends twelve learn requests at intervals 1 to 4 while
the port takes a beat every cycle, every second cycle or every sixteenth
cycle, and at interval 20 with a beat every 32 cycles. Every request must
leave in order, and aging must go on between them.

Limitations
-----------

* The timing of ``mgmt_req`` against the arbiter is not covered here,
  because the testbench stands in for it.
* The CRC-32 of (FID, MAC) and the bucket compares share cycles 1, 3 and 4
  with other logic. ``bf_fdb`` meets setup at the slow corner in
  ``make synth`` (Synthesis and timing document, Results), before placement.
