bf_parse
========

``bf_parse`` is the front of the ingress pipeline. Each of the 17 receive
contexts has a header extractor that turns the frame's first bytes into a
header record (``hdr_t``). A two-level arbiter picks one record or
management beat every other cycle, and the stream identification stage looks
the frame up in two cuckoo tables and hands a ``frame_t`` beat to ``bf_fdb``
eight cycles after the grant.

Header extraction
-----------------

The extractor keeps the first twelve words (96 bytes) of a frame in a byte
buffer and decodes the buffer in the cycle after each word. Bytes that have
not arrived read as zero. The decode runs as follows, with ``t(o)`` the
16-bit value of bytes o and o+1:

1. The destination MAC is bytes 0 to 5 and the source MAC bytes 6 to 11.
2. If ``t(12)`` is 0x8100 or 0x88A8 there is a first tag. Its TCI at byte 14
   gives ``vid``, ``pcp`` and ``dei``. If ``t(16)`` is a TPID as well there is
   a second tag, which is only counted (``tag_count`` = 2).
3. If the type after the tags equals ``rtag_ethertype`` (reset 0xF1C1) there
   is an R-TAG: two reserved bytes, then the sequence number.
4. The type after that is ``ethertype``, and ``l2_len`` is its offset plus 2
   (14 to 28).
5. For EtherType 0x0800 with version 4 and IHL of at least 5 the frame is
   IPv4. The L4 header starts 4 x IHL bytes after ``l2_len``. It carries
   ports when the protocol is 6 or 17 and the fragment offset is 0.
6. For EtherType 0x86DD with version 6 the frame is IPv6. The L4 header
   starts 40 bytes after ``l2_len`` and carries ports when the next header is
   6 or 17. Extension headers are not walked.

The header-complete point is the offset just past the L4 ports of an IP frame
with ports, past the IP header of one without, and ``l2_len`` otherwise. For
an IP EtherType whose version (or IHL) is invalid it is ``l2_len`` + 1,
because that byte decided it. Each of these bytes lies before the point, so a
decode made once the point has been received can no longer change.

IP fields are filled only when the whole IP header has arrived, and the ports
only when they have arrived. A frame that ends early therefore gets
``ip_kind`` = ``IP_NONE`` or ``l4_valid`` = 0 with those fields zero.

A frame is a cut-through candidate when the ingress port has ``ct_enable``,
the context is an express context of a port, the frame has no R-TAG, and its
length exceeds the header-complete point. The candidate's record leaves once
the point has been received, without length and with ``ct_candidate`` set.
Every other frame sends its record at end of frame with ``at_eof``,
``len_valid``, ``len`` and ``good``. Lengths above 2,047 read as 2,047.

For example, an IPv4 TCP frame with one VLAN tag has ``l2_len`` 18 and its
point at 18 + 20 + 4 = 42. Byte 41 arrives in word 5 (bytes 40 to 47). The
decode runs in the next cycle and the record is registered once before its
queue, so a candidate's record is offered to the arbiter in the second cycle
after word 5.

``head`` and ``cap`` (and ``host`` on context 16) are latched at ``sop``. A
frame whose ``head_valid`` was low at ``sop`` sends no record.

Record queues
-------------

Each context has a queue of four records. It cannot overflow while every
frame, host frames included, has at least 64 bytes, for these reasons:

* A port delivers at most one frame per 84 byte times (64 bytes plus 20 bytes
  of preamble and gap), that is one per 21 core cycles for its two contexts
  together. The host stream takes one beat per two cycles, so a host frame of
  64 bytes and its header take 18 cycles.
* One frame gives one record. Two records of one context can come closer than
  21 cycles only as a pair (a record at end of frame, then the next frame's
  candidate record), never as a run, because the next pair needs a further
  frame time.
* The arbiter serves an express record within 16 cycles, since at most eight
  express contexts share the high level and grants are two cycles apart.
  Eight ports of minimum frames take at most 0.76 of the 156.25 M beats per
  second, the host at most 0.11 and management at most one beat in sixteen
  (0.0625) while records wait, so the arbiter keeps up with every context at
  its frame rate.

So at most two records wait on a context in steady state, and four leave room
for the arbitration jitter. The bound rests on the frame spacing. A flood of
runts (frames of a few bytes) on several ports can exceed the pipeline rate.
The queue's ``room`` then goes low, and the buffer writer refuses the next
frame of that context at its start, whole, and counts it in
``CNT_DROP_NO_CELL``, so no record is lost and no head cell leaks. ``room``
is computed from registers only. The writer registers it and applies it one
cycle later, as described in the bf_buf unit document. The checker
asserts that no record is ever pushed into a full queue, and the high-water
mark registers show the deepest level seen.

Arbiter
-------

The arbiter has 18 requesters: the 17 record queues and one merged
management request. Even contexts 0 to 14 form the high level, round robin
among themselves. The odd contexts, the host and management share the low
level, also round robin. The three management sources (``mgmt_host``,
``mgmt_fdb``, ``mgmt_frer``) are merged round robin.

Management beats may use any free grant. While records wait, they are
eligible only after 15 frame grants since the last management grant, and
then they go ahead of the low-level contexts (express records still go
first). A grant is followed by one idle cycle, so beats are at least two
cycles apart.

While the own table sweep runs or ``init_done`` is low, records still go
through but leave with ``drop`` = ``DROP_INIT`` and no lookup, and
``mgmt_host`` is not accepted. ``mgmt_fdb`` and ``mgmt_frer`` are.

Each management source enters through a skid buffer (``bf_skid``), so its
``ready`` is a register and neither its ``valid`` nor the configuration
reaches it through the arbiter. A beat taken while the arbiter is busy waits
in the skid buffer, and the source may offer its next beat, which waits for
``ready``. The host source is closed by a registered copy of the
initialization hold, so ``mgmt_host.ready`` rises one cycle after the hold
ends.

Stream identification
---------------------

The stage is a fixed pipeline. Cycle 0 is the grant.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - work
   * - 1
     - Beat registered. Capture mapping request on ``tsmap`` (context port,
       ``cap``). Arrival tick formed. Keys formed, CRC-32 of the MAC keys
       and the IP key.
   * - 2
     - Hashes registered. Destination MAC and IP reads of both ways. Stash
       compares. Management read or write of a way or stash entry.
   * - 3
     - Source MAC reads of both ways. Destination MAC and IP compares.
   * - 4
     - Source MAC compare. Management read data placed in the beat.
   * - 5
     - Receive time from ``tsmap`` (``TsMapLatency`` = 4 after the request).
       Precedence: IP, then source MAC, then destination MAC.
   * - 6 to 8
     - Delay. Counter event in cycle 7. ``beat_out`` in cycle 8.

The stage is split into modules that are laid out as blocks of their own.
``bf_parse_sid_lookup`` only connects its two parts.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - module
     - instance in ``bf_parse_sid``
     - contents
   * - ``bf_parse_sid_key``
     - ``u_key``
     - keys, hashes and the capture mapping request (cycles 1 and 2)
   * - ``bf_parse_sid_ways``
     - ``u_lookup.u_ways``
     - the four way RAMs, the management decode, the initialization sweep,
       the compares of the ways, the precedence, the delay and the counters
   * - ``bf_parse_sid_stash``
     - ``u_lookup.u_stash``
     - the stash registers of both tables and their compares

The stash part compares the three keys of a beat in cycle 2 and registers
the hits and handles, which join the way results in cycle 3. Its write strobe
comes from the decode in ``u_ways``, and the entry of a stash read goes back
to ``u_ways``, which registers it into the beat at the end of cycle 2.

The capture that the MAC hands over is the tick it sampled, a few core
cycles before the receive edge (bf_time unit document, Capture mapping). In
cycle 1 we add the receive capture delay (``RX_CAPTURE_DELAY``, which
``bf_time`` drives on ``tsmap.rx_delay``) to the capture of every port frame,
in quarter ticks, and the beat carries the sum on as ``frame.cap``. Its tick
is the arrival tick that the stream gates, the meters, CQF and ATS use, and
it is the tick part of the position from which the timestamp is mapped. The
timestamp request still carries the sampled capture, because the mapping adds
the delay itself. A host frame's capture is the core tick of its first data
beat and is passed on unchanged. For example, with the reset delay of 18
quarter ticks, a capture sampled at tick 1,000 with no fraction enters the
pipeline as tick 1,004 and two quarters.

The MAC ways are read twice per beat, in cycles 2 and 3. Beats are at least
two cycles apart, so the reads of one beat never meet those of the next. A
management write lands in cycle 2, the cycle of the first read. An earlier
beat has done both reads by then and sees the old entry, a later beat reads
after the write and sees the new one. The stash registers are written and
compared in the same cycle, with the same result.

The lookup keys, the entry layouts and the hashes are given in the Interface
document, section Table access. A handle leaves as ``sid_valid`` and ``sid``
and counts ``CNT_STREAM_MATCH`` (index = handle).

A CRC-32 is affine in the key bits, so we form each hash bit as one XOR tree
over a constant mask of the key bits, plus a constant. The masks are computed
at elaboration from the byte loop in ``bf_parse_pkg``. A tree over at most 320
key bits is nine XOR levels deep, where the byte loop itself synthesized into
a chain of one step per key bit.

Two ways that are half full do not always find a place for every key of a
random set, so we made the ways twice as deep as the 1,024 handles need and
put eight register entries next to each table for the keys that still find
no place. Insertion and cuckoo moves are host software.

Management beats of ``TBL_SID_MAC``, ``TBL_SID_IP`` and ``TBL_SID_STASH``
read or write a whole entry and set ``done``. An index out of range, another
operation, or a command during the sweep sets ``error``. Other tables pass
through untouched.

Initialization and counters
---------------------------

After reset the stage writes zero into one entry of all four ways per cycle,
``SID_WAY_DEPTH`` cycles in all, with ``init_busy`` high. The stash valid bits
are reset directly. A frame dropped for initialization counts
``CNT_DROP_INIT`` (index = port, or 8 for the host) in place of a match.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - target
     - what it checks
   * - ``make unit-parse_extract``
     - 3,000 random frames of every header kind (untagged, one and two tags,
       R-TAG, IPv4 with and without options and fragments, IPv6 with TCP, UDP
       and other next headers, invalid versions, frames cut anywhere in the
       header), on an express context and the host context, against the
       decoder in ``gen.py``. The whole record is compared, and in the first
       half the cycle in which it appears. The second half adds random
       backpressure on the queue.
   * - ``make unit-parse_sid``
     - The whole unit with 64-entry ways. ``gen.py`` places 110 MAC keys and
       100 IP keys with zlib's CRC-32 and a cuckoo walk (15 land in the
       stashes), writes them through ``mgmt_host``, reads a sample back, and
       sends 1,500 frames on all 17 contexts with per-port enables. It checks
       handles, precedence, receive time, the arrival capture (moved by a
       capture delay of 61 quarter ticks on port contexts, unchanged on the
       host context), the eight-cycle latency, the match
       and initialization counters, frames during initialization, beats of
       other tables from ``mgmt_fdb`` (passed through unchanged) and the
       registers. 24 rounds race a handle rewrite against lookups of the same
       key and check that every frame before the write in pipeline order has
       the old handle and every frame after it the new one. In each round the
       write waits until the first race frame has left the pipeline, and the
       last race frame waits until the write has left, so both outcomes occur
       whatever order the simulator runs the testbench's processes in. It
       also checks all 32 bits of both key hashes against zlib for the zero
       key, every key with one bit set and 50 random keys. The first two
       groups fix an affine hash completely.

Both tests passed at the time of writing. The bound checkers (record queue,
arbiter share and spacing, read slots, capture-mapping alignment) run in
them.

Limitations
-----------

* The extractor decodes its 96-byte buffer in one cycle, and the header muxes
  have not been through synthesis yet, so this path is the first suspect for
  timing.
* In a runt flood, frames refused for a full record queue are counted in
  ``CNT_DROP_NO_CELL`` together with frames that found no free cell.
* ``pstate`` and ``rx.active`` are not used.
