Guardafui-ROB interface specification
=====================================

Guardafui-ROB turns descriptors into PCIe memory reads and turns the completions, which come back
in any order, into ordered byte streams. You hand it descriptors on an AXI4-Stream port. It cuts
each descriptor into reads of at most the function's maximum read request size (MRRS), reserves a
tag, a request slot and buffer space for each read, and sends the read to the PCIe controller's
transaction layer. Completions come back as a decoded header beside the data bus. The engine checks
each one against its tag, writes its payload into a tag-indexed reorder buffer and releases every
stream's reads in descriptor order on one AXI4-Stream output, against credits that the consumer
returns per stream.

This document gives everything that is visible at the ports and registers. The internal design is
described in the architecture document.

Builds
------

The block is built from one configuration struct (``gfr_cfg_t`` in ``gfr_pkg``), chosen by the
top-level parameter ``BUILD``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large (``BUILD`` = 0)
     - Small (``BUILD`` = 1)
     - Formal (``BUILD`` = 2)
   * - Data bus bytes (DB)
     - 128
     - 32
     - 32
   * - Tags and request slots
     - 512
     - 128
     - 8
   * - Buffer bytes
     - 131,072
     - 32,768
     - 2,048
   * - Block bytes
     - 256
     - 256
     - 256
   * - Streams
     - 64
     - 16
     - 2
   * - Functions
     - 16
     - 4
     - 2
   * - Descriptor queue depth per stream
     - 4
     - 4
     - 2
   * - Largest MRRS
     - 4,096
     - 4,096
     - 512

The formal build exists for proofs and is not shipped.

Clock and reset
---------------

The block has one clock, ``clk``, shared with the controller interface (575 MHz target), and one
active-low asynchronous reset, ``rst_n``, which is released synchronously inside the block.

The hardware reset is shared with the controller's transaction layer. Asserting it abandons every
outstanding read, and the controller restarts its non-posted credit limit from its initial value,
so no completion issued before the reset can arrive after it. A reset of the engine alone while the
controller stays live is not supported. To clear part of the engine under traffic, use a function
reset.

After ``rst_n`` is released the engine initializes its free lists and tables. While it does so,
and while ``rst_n`` is asserted, no port accepts a transfer: ``s_desc_tready``, ``cpl_ready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, ``rd_req_valid`` and
``m_axis_tvalid`` are low, and credit returns are ignored. ``GFR_STATUS.INIT_DONE`` reads as one
once initialization has ended. You can start sending descriptors and register accesses in the
first cycle in which the ready signals are high.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_desc_tvalid``, ``s_desc_tready``
     - in, out
     - 1
     - Descriptor handshake (AXI4-Stream)
   * - ``s_desc_tdata``
     - in
     - 128
     - Descriptor, one a beat (``gfr_desc_t``)
   * - ``desc_ret_valid``, ``desc_ret_stream``
     - out
     - 1, 6
     - Slot return, one pulse each time a descriptor leaves its stream's queue
   * - ``rd_req_valid``, ``rd_req_ready``
     - out, in
     - 1
     - Read request handshake
   * - ``rd_req``
     - out
     - 107
     - Read request (``gfr_rd_req_t``)
   * - ``np_credit_limit``
     - in
     - 8
     - Cumulative non-posted header credit limit from the controller
   * - ``cpl_valid``, ``cpl_ready``
     - in, out
     - 1
     - Completion beat handshake. ``cpl_ready`` is high from the end of initialization on and
       never drops
   * - ``cpl_hdr``
     - in
     - 61
     - Completion header (``gfr_cpl_hdr_t``), valid on the first beat of a completion
   * - ``cpl_data``
     - in
     - DB x 8
     - Completion payload. The first payload DW sits in bytes 3:0 of the first beat
   * - ``cpl_last``
     - in
     - 1
     - Last beat of the completion
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Output stream handshake (AXI4-Stream)
   * - ``m_axis_tdata``, ``m_axis_tkeep``
     - out
     - DB x 8, DB
     - Output data and byte enables
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a descriptor
   * - ``m_axis_tdest``
     - out
     - 6
     - Stream
   * - ``m_axis_tuser``
     - out
     - 12
     - Error code in bits 2:0, the descriptor's user field in bits 10:3, guard failure in bit 11
   * - ``credit_valid``, ``credit_stream``, ``credit_count``
     - in
     - 1, 6, 8
     - Consumer credit return, in output beats (1 to 255)
   * - ``s_axil_*``
     - in, out
     - 16-bit address, 32-bit data
     - AXI4-Lite control port
   * - ``irq_func``
     - out
     - functions
     - One level interrupt per function
   * - ``irq_global``
     - out
     - 1
     - Global level interrupt

Descriptors
-----------

A descriptor asks for ``length`` bytes starting at host address ``addr`` to be delivered, in
order, on stream ``stream``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - ``addr``
     - Host byte address, any alignment
   * - 95:64
     - ``length``
     - Bytes, 1 to 1,048,576
   * - 103:96
     - ``stream``
     - Output stream
   * - 111:104
     - ``func``
     - Function, which must be the stream's function (``GFR_ST_FUNC``)
   * - 112
     - ``irq_on_done``
     - Raise the function's descriptor-done interrupt when the last byte has left
   * - 113
     - ``pi_check``
     - Check the protection information of every block of the descriptor
   * - 114
     - ``pi_4k``
     - Interval of the checked blocks, 4,096 data bytes when set and 512 when clear. Ignored while
       ``pi_check`` is clear
   * - 119:115
     - reserved
     - Ignored
   * - 127:120
     - ``user``
     - Carried to TUSER on every beat of the descriptor

Each stream has a queue of four descriptors (two in the formal build). ``s_desc_tready`` is low
only while the queue of the stream that the current descriptor addresses is full, or during reset
and initialization. Each time a descriptor leaves its queue (because its last read has been cut,
because it was dropped as malformed, or because a function reset discarded it), the engine pulses
``desc_ret_valid`` with its stream. A producer that counts four slots per stream and sends only
into a free slot never sees ``s_desc_tready`` low. A descriptor whose stream is out of range takes
no slot, so it gets no slot-return pulse.

Read requests
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``tag``
     - 10
     - 256 plus the tag index, so no issued tag has bits 9:8 equal to zero
   * - ``addr``
     - 64
     - Byte address of the read
   * - ``length``
     - 13
     - Bytes, 1 to 4,096
   * - ``req_id``
     - 16
     - The function's requester ID (``GFR_FN_REQ_ID``)
   * - ``func``
     - 4
     - Function

The controller derives the DW length and the byte enables. A descriptor is cut at every address
that is a multiple of the function's MRRS and at its end, so a read never crosses a 4 KiB boundary
and only the first and last read of a descriptor can start or end unaligned.

A read leaves the engine through a request skid of two entries. The entry at the head of the skid
is presented on ``rd_req``, and ``rd_req_ready`` only takes it off the skid. A request counts as
presented from the first cycle in which ``rd_req_valid`` is high with it. It then stays on the
port, unchanged, until the cycle in which ``rd_req_ready`` is high, which is the cycle in which the
controller accepts it. A read that enters an empty skid is presented in the next cycle.

``np_credit_limit`` is the controller's cumulative non-posted header credit limit, counted modulo
256. The engine keeps an 8-bit ``consumed`` count of the reads that have entered the skid, which
restarts at zero with the hardware reset. A read is charged in the cycle it enters the skid, not
when it is presented or accepted. It can enter only while ``(L - consumed)`` modulo 256 lies
between 1 and 128, where ``L`` is the value of ``np_credit_limit`` in the previous cycle. Every
request on the port has therefore been charged against a limit that the controller had already
given, and the number of requests presented since the hardware reset never passes the limit. Up to
two requests can still be presented after the limit stops advancing, because they were charged
before. The limit must never move back, and infinite credits are not supported.

Completions
-----------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``tag``
     - 10
     - Tag of the request
   * - ``req_id``
     - 16
     - Requester ID of the request
   * - ``status``
     - 3
     - 000b SC, 001b UR, any other value is treated as CA
   * - ``poisoned``
     - 1
     - Poisoned payload (EP)
   * - ``byte_count``
     - 13
     - Bytes remaining in the request including this completion, 1 to 4,096 (no zero encoding)
   * - ``lower_addr``
     - 7
     - Low seven bits of the address of the first payload byte
   * - ``length_dw``
     - 11
     - Payload length in DW, 0 to 1,024 (no zero encoding)

A completion is one packet. The header is sampled on its first beat and ``cpl_last`` marks its
last. Completions for different tags may arrive in any order. Completions of one request must
arrive in address order, as PCIe requires, and the engine discards one that does not.

A non-final completion carries ``length_dw`` x 4 - ``lower_addr`` [1:0] payload bytes and must end
on a 64-byte boundary. The final completion of a request carries ``byte_count`` bytes.

Output streams
--------------

Every stream's bytes leave in descriptor order, exactly once. Byte ``k`` of a descriptor leaves in
lane ``k`` mod DB of the descriptor's beat ``k`` / DB. Every beat has all TKEEP bits set except the
last beat of a descriptor, which has TLAST and TKEEP set for its valid bytes from lane 0 up. Beats
of one descriptor are sent in order on its stream, but beats of other streams can be interleaved
between them.

TUSER bits 10:3 carry the descriptor's ``user`` field. Bit 11 marks a guard failure, as described
under the protection-information guard check, and is zero on every beat of a descriptor that is not
checked. Bits 2:0 carry the highest-priority error among the beat's valid bytes:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Bytes it marks
   * - 0
     - none
     - Good data
   * - 1
     - poison
     - Bytes of a poisoned completion, in 32-byte lanes of the buffer (the lane's poison bit)
   * - 2
     - UR
     - Bytes of a read from the offset of its UR completion on
   * - 3
     - CA
     - Bytes of a read from the offset of its CA completion on
   * - 4
     - abort
     - Bytes of a read or descriptor released by a stream abort
   * - 5
     - reset
     - The null beat that closes a stream part way through a descriptor at a function reset

Priority is abort, CA, UR, poison, from highest to lowest. Bytes that were never received (after
UR or CA, or after an abort) are driven as zero, so no stale buffer contents can leave. Poisoned
bytes are passed as received. Because poison is kept per 32-byte lane of the buffer, bytes that
share a lane with a poisoned completion's bytes are also marked, which can happen only at the
first and last lane of a read. Lanes are aligned to host addresses (bytes ``a`` and ``b`` of a read
share a lane when ``a`` / 32 equals ``b`` / 32). A later error does not clear poison, so a beat that
holds poisoned bytes received before an abort and zero bytes after it carries the abort code, and
a beat that holds only the poisoned bytes carries the poison code.

Consumer credits
----------------

Credits are counted in output beats per stream. The consumer returns them with ``credit_valid``,
``credit_stream`` and ``credit_count`` (1 to 255) whenever it frees space. The engine sends a beat
on a stream only against credits already returned, in grants as small as one beat, so a window of
one beat makes progress. A read whose bytes all go into the next read's first beat completes no
beat of its own and needs no credit. The per-stream count is 16 bits, so you must never have more
than 65,535 beats of credit outstanding on one stream. ``m_axis_tready`` may also be used for
backpressure, but it stalls every stream.

Normal operation
----------------

The engine picks among streams whose next read can be issued in round-robin order. A read is
issued only when everything it needs has been reserved: a request slot, a tag, one NP credit, and
buffer blocks for every host beat it touches. The engine places a read at a start beat below
the beats of one block, so a read of b host beats takes ceil((s + b) / k) blocks of k beats from
start beat s, and a read of MRRS bytes takes at most MRRS / 256 + 1 blocks. A read is eligible
only while its function holds fewer tags than its tag quota, the blocks that its function holds
and has reserved plus its own are at most the block quota, and the same holds for its stream and
the stream's block limit. A read that needs more blocks than its function's block quota is
eligible once the function holds and has reserved no blocks, and a read that needs more than its
stream's limit once the stream holds and has reserved none. Such a function or stream then has
one read at a time, and ``FN_BLKS_USED`` can pass the quota by that read. The checks count every
read that has started, including those still collecting blocks, so no quota or limit is passed by
reads that start in consecutive cycles. Reissues are sent ahead of new reads.

With ``rd_req_ready`` held high and everything available, the engine presents up to one read a
cycle across streams and at least one every two cycles from a single stream. Reads of one function
enter the skid in consecutive cycles only while the function has room for two reads of the largest
size at its MRRS: two tags under its tag quota, and 2 x (MRRS / 256 + 1) blocks under its block
quota. A function with less room than that issues at most one read every two cycles until its use
falls. The rule spaces new reads only. A reissue takes no new room under the quotas. It takes its
new tag only when NP credit and skid room are left for it, and enters the skid two cycles later,
also in the cycle after a read of its function. No new read is presented ahead of a waiting
reissue.

The engine keeps up to two tags, two request slots and two buffer blocks taken ahead from its
pools, so that a read never waits for a pool search. These prefetched entries belong to no function
until a read takes them. They are not counted in any function's ``FN_TAGS_USED`` or
``FN_BLKS_USED``, nor in any stream's blocks used, and no quota or limit is charged for them. A
prefetched tag is never one of the reissue reserve below. It is free to the completion checks,
like the tag of a read that has not yet entered the request skid, so a completion that carries
either is unexpected (cause 1). A read takes its tag and slot when it starts and
counts in ``FN_TAGS_USED`` from then on. Its function and stream are charged for all its
blocks in that cycle, and ``FN_BLKS_USED`` and the stream's blocks used count them from then on,
although the read then collects them one a cycle. A function reset and a quota commit leave the
prefetched entries where they are. The hardware reset empties the prefetch queues, and
initialization fills them again, so every use register reads zero when ``GFR_STATUS.INIT_DONE``
rises.

A stream is ready to release when the read at the head of its list is done and the stream has
credit. Ready streams are served by deficit round-robin, with deficits counted in output beats and
a quantum of four beats times the weight of the stream's function (``GFR_FN_*_WEIGHT``). A grant
covers at most the stream's credits, its deficit and the head read's remaining beats. A stream
keeps its turn, taking one grant after another across its reads, until its deficit is used up or
it stops being ready. A stream that stops being ready loses the deficit it has left, as usual in
deficit round-robin.

The weight is set per function but applies to each of its streams. Every ready stream of the
function receives the full quantum, so a function with two ready streams gets twice the output of
a function with one ready stream and the same weight. While a set of streams stays ready, each of
them receives exactly its quantum in every round. Function ``f`` then sends the fraction
``Q_f`` / ``Q`` of the output beats, where ``Q_f`` is the sum of the quanta of its ready streams
and ``Q`` the sum over all ready streams. Over any ``W`` consecutive output beats in which the set
of ready streams does not change, function ``f`` sends ``W`` x ``Q_f`` / ``Q`` beats with an error
below 2 x ``Q_f`` beats, because the window cuts at most one part round at each end, and within a
round each stream leads or lags its proportional part by less than its quantum.

A stream whose consumer credit runs out is no longer ready, so it drops out of the rotation. The
output it leaves is divided among the ready streams in proportion to their quanta. The other
functions keep their shares relative to one another, and its own function keeps only the quanta of
its streams that are still ready. A weight committed under traffic applies from the next quantum
that each stream receives, so the shares follow the new weights one round after the commit.

Latency. With a read at its stream's head, credit available and no other grant at the output, the
first beat of the read leaves within 16 cycles of the last beat of the completion that finishes it.
The target also holds with an accepted completion beat in every cycle, and while a stream abort or
a function reset ends the reads of other streams.

Throughput. On the large build, with 64 streams, 512-byte MRRS, completions of 128 bytes, a round
trip uniform over 300 to 900 cycles and completions offered at 0.85 beats a cycle, the output
carries at least 0.84 full beats a cycle.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Counter
     - Interrupt
   * - Completion tag below 256 or at or above 256 plus the tag count, or tag free
     - Discarded, header captured
     - ``CPL_UNEXPECTED`` (totals bank only)
     - global ``UNEXPECTED``
   * - Completion for a quarantined tag
     - Discarded. If the completion is well formed for its read, its payload bytes are subtracted
       from the tag's expected count
     - ``CPL_LATE`` against the tag's last function
     - none
   * - Requester ID differs from the tag's function's requester ID
     - Discarded, captured. The read is unaffected and may still complete or time out
     - ``CPL_WRONG_REQ``
     - global ``WRONG_REQ``
   * - Byte count differs from the bytes still expected, lower address differs from the expected
       address, payload larger than the byte count, DW length inconsistent with lower address and
       byte count, or a non-final completion not ending on a 64-byte boundary
     - Discarded, captured (cause 3 to 7). The read is unaffected
     - ``CPL_MISSIZED``
     - global ``MISSIZED``
   * - Status UR (or CA, for any status other than SC and UR) on an active tag
     - The read ends: bytes from the current offset on are never written, and the read becomes
       done with its error offset and code
     - ``CPL_UR`` or ``CPL_CA``
     - function ``UR`` or ``CA``
   * - Poisoned, status SC
     - Data written with its lanes' poison bits set, the read goes on
     - ``CPL_POISONED``
     - function ``POISON``
   * - Read timeout
     - Reissue once or abort, per the stream's policy (see below)
     - ``READ_TIMEOUT``, ``READ_REISSUED``, ``STREAM_ABORT``
     - function ``TIMEOUT``, and ``HALTED`` on abort
   * - Malformed descriptor
     - Dropped, captured, slot-return pulse still sent
     - ``DESC_MALFORMED`` (totals bank only)
     - global ``MALFORMED``
   * - Guard failure in a checked block
     - Data passed unchanged, TUSER bit 11 set on the beat with the block's PI field, captured
     - ``GUARD_FAIL``
     - function ``GUARD``

A descriptor is malformed when, checked in this order, its length is zero (cause 1), its length is
over 1 MiB (2), ``addr`` plus ``length`` exceeds 2^64 (3), ``pi_check`` is set and its length is
not a whole number of extended blocks of its interval (8), its stream is out of range (4), its
function is not the stream's function (5), the stream is in a function reset (7), or the stream or
its function is disabled (6). A function reset clears the enables, so the reset is checked before
them.

The completion checks are made in this order, and the first that fails gives the capture cause:
tag out of range or free (1), tag quarantined (not captured), requester ID (2), byte count (3),
lower address (4), payload larger than the byte count (5), DW length inconsistent (6), non-final
completion not ending on a 64-byte boundary (7). Cause 5 means that ``length_dw`` is more than
(``lower_addr`` [1:0] + ``byte_count`` + 3) / 4, and cause 6 that an SC completion has a
``length_dw`` of zero. A UR or CA completion needs only the first three checks to pass, and the
read must still expect bytes; a UR or CA for a read that has all its bytes is discarded as
mis-sized (cause 3).

Timeout, reissue and abort
--------------------------

Each active read has a deadline, in microsecond ticks. ``GFR_TICK_CYCLES`` gives the clock cycles in
a microsecond (575 after reset). The function's timeout, 10 to 64,000 microseconds, is taken when
the read is cut and stamped when the controller accepts the read's request, so a later commit does
not change the timeout of a read already cut. While the request waits in the skid, the read has no
deadline and never times out there, however long ``rd_req_ready`` stays low. A deadline expires no
earlier than programmed and at most two ticks late, as long as ``GFR_TICK_CYCLES`` is at least the
number of tags (512 in the large build, 128 in the small one), because the timer visits one tag a
cycle. This bound also holds with an accepted completion beat in every cycle. A new
``GFR_TICK_CYCLES`` value takes effect at the next tick. The deadline is disarmed when the read is
done, so a done read that waits for credit never times out.

When a read's deadline expires and bytes are still expected, the stream's policy applies.

- Reissue (policy 0). A read that has not been reissued gets a new tag, taken from a reserve of
  max(2, tags / 64) tags that new reads never use, and is sent again ahead of new reads. It keeps
  its slot and buffer blocks. The old tag is quarantined. The reissue's completions write the
  read's bytes again together with the poison bits of their lanes, so poison received on the
  expired tag does not survive clean data from the reissue. From the expiry until its new tag is
  taken, the read still counts against its function's tag quota, so no new read of a function at
  its quota is issued in that gap, although ``FN_TAGS_USED`` counts the new tag only once it is
  taken.
- Abort (policy 1), or a second expiry. The stream halts, the function's ``HALTED`` interrupt is
  raised and ``STREAM_ABORT`` counts. The expired read ends at the expiry itself, and every other
  read of the stream that still expects bytes ends in the sweep described below. Each ends with
  the abort code from its received offset, which is the number of bytes that the read's current
  tag has received in address order. An expiry that reissues a read starts this count again, so a
  read whose reissue still waits for its new tag ends from offset zero. The tags of these reads
  are quarantined, so completions for them are discarded and counted late. A read whose last
  completion was accepted before the abort leaves unmarked. Reissues of the stream that have not
  taken their new tag are cancelled and end the same way, and their old tags stay quarantined. A
  reissue takes its new tag only when it can enter the skid two cycles later, so one that took it
  by the first cycle of the halt is presented. Reads that were cut but have not entered
  the skid leave as zero bytes marked abort from their first byte. A read or reissue already in the
  skid is presented and accepted as usual, and its completions are discarded and counted late.

The reads of an aborted stream are ended one a cycle in cycles without a completion beat. While
reads of the stream wait to be ended, at least one is ended in every 9 cycles, also under an
accepted completion beat in every cycle, and a reissue cancel or a reset fence takes one of those
cycles ahead of them without waiting for the stream's ends. An abort that ends n reads (the reads
that still expect bytes and the cancelled reissues) therefore takes at most 9 x n cycles of ending,
plus a few cycles each time the engine's pick of waiting reads moves to another group of 16 tags,
as long as no function reset is ending reads at the same time, because a function reset's reads go
first. The reads of a reset function are ended one a cycle whatever the completions do, because
they make no end report, apart from the cycles that reissue cancels and reset fences take, at most
one in every 9.

While the stream is halted, its queued descriptors and any that arrive are still accepted. They are
cut at the function's MRRS into flush reads, which take a request slot but no tag, no buffer block,
no NP credit and no request. Flush reads follow the live MRRS like other reads, so once a commit
that changes it has taken effect, every flush read cut from then on uses the new value, also in a
descriptor already part way through. Each descriptor leaves at its full length as zero bytes with
every beat marked abort (code 4) and TLAST on its last beat, against consumer credits as usual. At
most two flush reads of a halted stream are held at a time, so a stalled consumer keeps at most two
request slots.

The stream stays halted (``ST_STATUS`` bit 0) until you write ``HALT_CLEAR``. The clear takes effect
once no read from before the abort is left, neither in the stream's list nor waiting to be sent, and
no descriptor waits in the stream's queue. Until then the stream stays halted, so every descriptor
accepted before the clear takes effect leaves flushed. To resume a stream, stop sending it
descriptors, write ``HALT_CLEAR`` and wait for ``ST_STATUS`` bit 0 to read zero. Descriptors that
follow are cut as normal reads and leave behind any flush reads still in the list. An abort that
comes while a clear waits, or in the same cycle, wins and cancels the clear, so you must write
``HALT_CLEAR`` again. A ``HALT_CLEAR`` of a stream that is not halted has no effect. A function
reset ends the halts of its streams.

A quarantined tag is charged to no function. It keeps the count of bytes it still expected. Each
late completion for it is discarded and counted, and its payload is subtracted from that count only
if the completion is well formed for its read. That is the case when all of these hold:

- The status is SC and the requester ID is the function's.
- The byte count is no larger than the read's length.
- The lower address equals the read's start address plus its length minus the byte count, modulo
  128.
- The payload passes the length checks of capture causes 5 and 6.
- A completion that is not final ends on a 64-byte boundary (capture cause 7).

These checks do not depend on the bytes counted so far, so the read's completions may arrive in any
order. A completion that fails them, a UR and a CA leave the count unchanged, so they never
shorten a quarantine. The same rule applies to completions for a read that an abort or a function
reset has ended before its tag is quarantined.

The tag returns to the pool when the count reaches zero or when its quarantine deadline expires. The
quarantine deadline is the larger of the function's timeout and ``GFR_QUAR_TIME_US`` after the
expiry. A tag can be quarantined while its request still waits in the skid, by an abort or a
function reset. Its quarantine then never ends before the request has been accepted, and its
deadline counts from the acceptance. You must set ``GFR_QUAR_TIME_US`` no shorter than the longest
delay a completion can see in your system, because a tag that leaves quarantine earlier could accept
an old completion as a new read's data.

Note that a completion that is well formed but repeats bytes already counted, such as an exact
duplicate, is subtracted again. It can take the count to zero while one of the read's own
completions is still on its way, and that completion can then be accepted as the data of a new
read that reuses the tag. The deadline does not help in this case, because the count has already
ended the quarantine. The engine relies on the completer never to send a completion twice.

The checks also pass a late completion whose byte count is larger than the true one by a multiple
of 128, up to the read's length, when its lower address is the true one, because the lower address
is compared modulo 128. Its payload is subtracted as if it were genuine, so such a malformed
completion can shorten the quarantine in the same way as a duplicate. Every other malformed late
completion leaves the count unchanged.

Live reconfiguration and function reset
---------------------------------------

A function's tag quota, block quota, MRRS, weight and timeout, and the block limit and expiry policy
of each of its streams, are written to shadow registers. They take effect when you write 1 to
``FN_CTRL.COMMIT``. While the commit is pending, the splitter starts no new read of the function,
and reads it has already started drain. The engine copies the settings into the live registers in
the first cycle in which the splitter holds no read of that function, and then clears the
commit-pending bit. Reads in the request skid are not counted as held, so up to two reads cut under
the old settings can still be presented after the commit. Reissues are not held. Other functions
are not paused. A quota lowered below the function's current use blocks its new reads until its
use falls below the quota. Nothing is evicted.

Writing 1 to ``FN_CTRL.RESET`` resets one function under traffic. Other functions and their
streams are not paused. The reset runs these steps, as seen at the ports.

#. The write clears the function's ``FN_CTRL.ENABLE`` and the ``ST_CTRL.ENABLE`` of each of its
   streams, and ``FN_STATUS`` bit 1 (reset busy) reads 1 until the reset ends. While the reset
   runs, these enables read zero and writes to them are ignored.
#. Descriptors for the function's streams are dropped as malformed (cause 7), each with its
   slot-return pulse, from the third cycle after the write's address and data handshake on, one
   cycle before the write is answered. A descriptor taken earlier is queued and then discarded
   with the function's queued descriptors, and none is dropped as disabled (cause 6). The function's streams are no longer cut or granted. Reads of the function
   that have already entered the request skid, at most two, stay there and are presented until
   accepted. Every other read of the function is cancelled, including a read that
   already holds a tag, a slot or blocks and a reissue that waits for NP credit. A cancelled read's
   tag returns to the pool without quarantine, because no request carried it, and its slot and
   blocks return to their pools, at the latest with the function's other resources in step 4. The
   ``consumed`` count is not charged for it.
#. Completions for the function's reads that still expect bytes are discarded and counted late
   (``CPL_LATE``), and their tags are quarantined. These reads raise no timeout and leave no data.
   This includes a read whose request waited in the skid at the write and is accepted after it,
   whenever that happens. Only a completion whose header beat arrives within 64 cycles of the
   write's response can still be accepted and counted as accepted; its data is dropped with its
   read. Every completion for the function's reads whose header beat arrives later is counted late.
#. Output beats already granted to the function's streams still leave, and the cancelled reads
   give back their tags, slots and blocks. Then the function's buffer blocks, its request slots
   and the tags of its done reads are freed in one cycle, and the done reads are dropped without
   leaving. Its queued descriptors are discarded with one
   slot-return pulse each, one a cycle. Consumer credits are kept. ``FN_BLKS_USED`` and
   ``FN_TAGS_USED`` then read zero, within 1,000 cycles of the register write with 64 reads
   outstanding, also with an accepted completion beat in every cycle.
#. The function raises ``RESET_DONE`` (``FN_IRQ_STATUS`` bit 5) and reset busy reads zero. Its
   streams are no longer halted. The function and its streams stay disabled until you enable them,
   and a write from the first cycle after the reset on takes effect.

A stream of the function that was part way through a descriptor on the output (a beat of it left
without TLAST) is closed with one null beat once the function's resources are freed: TKEEP all
zero, TLAST, TDEST the stream, error code 5, user field zero and data zero. The null beat waits for
one consumer credit and takes it, but it never waits behind another stream, and ``RESET_DONE``
does not wait for it. The stream stays disabled, even after you enable it again, until the output
stage has taken the null beat, which happens before the beat is transferred on the output. A
descriptor for the stream whose handshake comes in or after the cycle of that transfer, with the
stream and its function enabled, is taken. One that comes earlier may be taken or dropped with
cause 6. Beats of the stream's later descriptors always leave after the null beat.

A second ``FN_CTRL.RESET`` write while the function is in reset is ignored.

Protection-information guard check
----------------------------------

The engine can check T10 protection information (PI) on the bytes of a descriptor as they leave.
The host buffer of a checked descriptor holds extended blocks, each made of an interval of data
bytes and an 8-byte PI field. Blocks start at descriptor offset zero, whatever the host address,
and follow one another with no gap. Every field is big-endian.

.. list-table::
   :header-rows: 1

   * - Offset in the block
     - Bytes
     - Field
   * - 0 to N - 1
     - N (512 or 4,096)
     - Data
   * - N, N + 1
     - 2
     - Guard
   * - N + 2, N + 3
     - 2
     - Application tag
   * - N + 4 to N + 7
     - 4
     - Reference tag

An extended block is therefore 520 or 4,104 bytes long. You enable the check with the
descriptor's ``pi_check`` bit and choose N with its ``pi_4k`` bit, so every descriptor carries its
own format and no register write can change it in flight. The length of a checked descriptor must
be a whole number of extended blocks. One that is not is dropped as malformed with cause 8, with
its count, capture, interrupt and slot-return pulse, like any other malformed descriptor.

The guard is the CRC-16 of the block's N data bytes, taken in descriptor order with the most
significant bit of each byte first: polynomial 0x8BB7, initial value zero, no reflection of input
or output, and no final inversion (CRC-16/T10-DIF). The CRC of the nine ASCII bytes "123456789" is
0xD0DB, and the CRC of 512 bytes of 0xFF is 0xE6A1.

Checking
~~~~~~~~

Every byte leaves unchanged, PI included. The engine neither strips nor inserts PI, and it never
drops, holds or delays a beat for a check, so a checked descriptor is sent at the rate and with the
latency given under normal operation. For each block it computes the CRC of the data bytes as they
leave and compares it with the guard bytes that follow them. The application and reference tags
are not compared. When the two differ and the block is not skipped (see below), the engine reports
a guard failure:

- TUSER bit 11 is set on the beat that carries the block's PI field. Because every PI field starts
  at a descriptor offset that is a multiple of 8, it never straddles two beats on either build, and
  a beat holds at most one PI field. The bit is set on no other beat.
- The failure is counted in the ``GUARD_FAIL`` counter of the descriptor's function and of the
  totals bank.
- ``FN_IRQ_STATUS`` bit 8 (``GUARD``) of the descriptor's function is set.
- If the guard capture is armed, the failure is captured in ``GUARD_CAP_INFO``, ``GUARD_CAP_BLOCK``
  and ``GUARD_CAP_GUARD``, and the capture is disarmed.

The count, the status bit and the capture are updated when the beat with bit 11 is transferred on
the output, so a beat held by ``m_axis_tready`` is reported once, when it leaves.

A function reset clears neither the function's ``GUARD_FAIL`` counter nor its ``GUARD`` status
bit. The guard capture is armed when the hardware reset ends.

TUSER bit 11 and the error code in bits 2:0 are independent. A beat can carry bit 11 for the block
whose PI field it holds and an error code for bytes of the next block that start in the same beat.

Skipped blocks
~~~~~~~~~~~~~~

A block is skipped, which means that it never sets TUSER bit 11 and is neither counted, captured
nor reported by an interrupt, in these cases:

- Its application tag is 0xFFFF, the T10 escape.
- Any of its bytes, data or PI, is marked with a nonzero error code by the rules under output
  streams. This covers poisoned bytes, including bytes that only share a 32-byte lane with a
  poisoned completion's bytes, and bytes never received because of a UR, a CA or an abort, which
  leave as zero. Every block of a descriptor that leaves flushed after an abort is therefore
  skipped. The consumer already sees an error code for such a block.
- Its PI field never leaves. A descriptor that a function reset closes with a null beat ends before
  the PI field of its last block, and that block is not checked.

The check restarts at the first byte of every descriptor. A null beat, an abort or a function
reset leaves nothing behind for the stream's next descriptor.

Throughput with the check
~~~~~~~~~~~~~~~~~~~~~~~~~

A checked length is rarely a multiple of the bus width, so more of its output beats are partial.
On the large build, under the throughput conditions of normal operation and with every descriptor
checked, the output carries at least 0.84 full beats a cycle for descriptors of 16 blocks of 520
bytes (8,320 bytes) and for descriptors of 4 blocks of 4,104 bytes (16,416 bytes). For other
checked lengths the output can carry at most 0.85 x F / B full beats a cycle, where F is the
number of full output beats of a descriptor and B the number of completion beats that carry its
bytes.

Registers
---------

The control port is AXI4-Lite with a 16-bit byte address and 32-bit data. Write strobes are
honoured, and clamping applies to the value after the strobes have been merged. A read of an
unmapped address returns zero with SLVERR, a write to one is ignored with SLVERR, and a write to a
read-only register, or a refused write, is ignored with OKAY. The map has room for 16 functions and
64 streams. On a build with fewer, the banks of the missing functions and streams are unmapped, and
so are the counter banks and guard failure counters of banks from the build's number of functions
up to 15. The totals stay in bank 16 on every build. One read and one write are taken at a time. A
read answers four cycles after its address handshake (about six for a counter), and a write four
cycles after its address and data. Register offsets are defined in the C header
``include/gfr_regs.h``, which is the reference for software.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x47465242
     - Block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - Version
   * - 0x0008
     - ``BUILD``
     - RO
     - build
     - Bits 7:0 data bus bytes, 15:8 streams, 23:16 functions, 31:24 log2 of tags
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - Bit 0 initialization done
   * - 0x0010
     - ``TICK_CYCLES``
     - RW
     - 575
     - Clock cycles in a microsecond, bits 15:0
   * - 0x0014
     - ``QUAR_TIME_US``
     - RW
     - 64,000
     - Least quarantine time in microseconds, bits 15:0
   * - 0x0018
     - ``GLB_IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 unexpected completion, 1 wrong requester, 2 mis-sized or out of order, 3 malformed
       descriptor
   * - 0x001C
     - ``GLB_IRQ_ENABLE``
     - RW
     - 0
     - Enables of the status bits
   * - 0x0020
     - ``DESC_CAP_INFO``
     - RO, W1C bit 31
     - 0
     - Bit 31 valid, bits 3:0 cause of the first malformed descriptor
   * - 0x0024 to 0x0030
     - ``DESC_CAP_DATA0`` to ``3``
     - RO
     - 0
     - The captured descriptor, bits 31:0 first
   * - 0x0040
     - ``CPL_CAP_INFO``
     - RO, W1C bit 31
     - 0
     - Bit 31 valid, bits 3:0 cause of the first rejected completion
   * - 0x0044 to 0x0050
     - ``CPL_CAP_DATA0`` to ``3``
     - RO
     - 0
     - The captured header (``gfr_cpl_hdr_t``, zero-extended), bits 31:0 first
   * - 0x0060
     - ``GUARD_CAP_INFO``
     - RO, W1C bit 31
     - 0
     - Bit 31 valid, bit 24 ``pi_4k``, bits 23:16 the descriptor's ``user`` field, bits 11:8
       function, bits 5:0 stream of the first guard failure
   * - 0x0064
     - ``GUARD_CAP_BLOCK``
     - RO
     - 0
     - Bits 10:0 index of the failing block in its descriptor, from zero
   * - 0x0068
     - ``GUARD_CAP_GUARD``
     - RO
     - 0
     - Bits 15:0 the guard received in the PI field, bits 31:16 the guard expected, which is the
       CRC of the block's data bytes as they left

A capture holds the first error after it was armed. Writing 1 to bit 31 of its INFO register clears
it and arms it again.

Function registers
~~~~~~~~~~~~~~~~~~

Function ``f`` has a bank at 0x1000 + 0x80 x ``f``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``FN_CTRL``
     - RW, W1
     - 0
     - Bit 0 enable. Bit 1 commit (write 1, reads as commit pending). Bit 2 reset (write 1, reads
       as reset busy)
   * - 0x04
     - ``FN_STATUS``
     - RO
     - 0
     - Bit 0 commit pending, bit 1 reset busy
   * - 0x08
     - ``FN_REQ_ID``
     - RW
     - 0x0100 + f
     - Requester ID, bits 15:0. A write takes effect only while the function is disabled and has no
       tag in use; otherwise it is ignored and ``REQ_ID_REJECT`` is raised
   * - 0x0C
     - ``FN_TAGS_USED``
     - RO
     - 0
     - Tags held by the function's active reads
   * - 0x10
     - ``FN_BLKS_USED``
     - RO
     - 0
     - Buffer blocks held by the function
   * - 0x14
     - ``FN_SH_TAG_QUOTA``
     - RW
     - tags
     - Shadow tag quota, 1 to tags
   * - 0x18
     - ``FN_SH_BLK_QUOTA``
     - RW
     - blocks
     - Shadow block quota, 1 to blocks
   * - 0x1C
     - ``FN_SH_MRRS``
     - RW
     - 2
     - Shadow MRRS code, 128 << code bytes, up to the build's largest
   * - 0x20
     - ``FN_SH_WEIGHT``
     - RW
     - 1
     - Shadow DRR weight, 1 to 255
   * - 0x24
     - ``FN_SH_TIMEOUT_US``
     - RW
     - 1,000
     - Shadow timeout in microseconds, 10 to 64,000
   * - 0x28
     - ``FN_IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 UR, 1 CA, 2 poison, 3 timeout, 4 stream halted, 5 reset done, 6 descriptor done,
       7 requester ID write refused, 8 guard failure
   * - 0x2C
     - ``FN_IRQ_ENABLE``
     - RW
     - 0
     - Enables of the status bits
   * - 0x30 to 0x40
     - ``FN_LIVE_TAG_QUOTA``, ``FN_LIVE_BLK_QUOTA``, ``FN_LIVE_MRRS``, ``FN_LIVE_WEIGHT``,
       ``FN_LIVE_TIMEOUT_US``
     - RO
     - as shadow
     - Live values

A shadow write outside its range is clamped into it, the merged value compared as an unsigned
32-bit number (a weight of zero becomes one, a weight above 255 such as 0xFFFFFFFF becomes 255, and
a policy above 1 becomes 1). ``GFR_TICK_CYCLES`` and ``GFR_QUAR_TIME_US`` keep their low 16 bits and are
not clamped. While a function reset is in progress, ``FN_CTRL.ENABLE`` of the function and
``ST_CTRL.ENABLE`` of its streams read as zero and writes to them are ignored. A write with both
``RESET`` and ``ENABLE`` set starts the reset and leaves the function disabled.

Stream registers
~~~~~~~~~~~~~~~~

Stream ``s`` has a bank at 0x4000 + 0x20 x ``s``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``ST_CTRL``
     - RW, W1
     - 0
     - Bit 0 enable. Bit 1 halt clear (write 1)
   * - 0x04
     - ``ST_FUNC``
     - RW
     - s mod functions
     - Function of the stream. A write is refused while the stream is enabled, when the value is
       not a function of the build, or while the old or new function is in reset
   * - 0x08
     - ``ST_SH_LIMIT``
     - RW
     - blocks
     - Shadow block limit, 1 to blocks
   * - 0x0C
     - ``ST_SH_POLICY``
     - RW
     - 0
     - Shadow expiry policy, 0 reissue, 1 abort
   * - 0x10
     - ``ST_LIVE_LIMIT``
     - RO
     - as shadow
     - Live block limit
   * - 0x14
     - ``ST_LIVE_POLICY``
     - RO
     - as shadow
     - Live policy
   * - 0x18
     - ``ST_STATUS``
     - RO
     - 0
     - Bit 0 halted, bits 25:16 blocks used
   * - 0x1C
     - ``ST_CREDITS``
     - RO
     - 0
     - Consumer credits held, bits 15:0

A stream's shadow limit and policy are committed by the commit bit of its function.

Clearing ``ST_CTRL.ENABLE``, or ``FN_CTRL.ENABLE`` of the stream's function, pauses the stream and
drops nothing that it already holds. The splitter cuts no further read or flush read for it, part
way through a descriptor if need be, and its queued descriptors stay queued. Reads that the
splitter has already started are still sent, and every read already out completes, times out, is
reissued and is released as usual. While either enable is clear, new descriptors for the stream
are dropped with cause 6. When both are set again, the stream goes on where it stopped.

Before you write ``ST_FUNC``, let the stream drain, so that every descriptor it has accepted has
left the output. The outcome for descriptors of the old function still queued or part way through
at the write is not specified.

Statistics counters
~~~~~~~~~~~~~~~~~~~

Counter ``e`` of bank ``b`` is at 0x2000 + 0x40 x ``b`` + 4 x ``e``. Banks 0 to 15 count per
function and bank 16 counts totals. Counters are 32 bits, read-only and wrap.

Every descriptor taken at the intake counts in exactly one of counters 0 and 1 of the totals bank.
A malformed descriptor counts only in counter 1, and every other descriptor counts in counter 0 of
its function and of the totals.

Each completion counts in exactly one of counters 4 to 10: in the counter of the first
completion check under Errors that it fails, or in counter 4 when it passes them all. A poisoned
completion with status SC passes, so it counts in counter 4 and also in counter 11. A UR or CA
completion for an active tag counts only in counter 9 or 10.

Counters 2 and 3 count a read and a reissue when its request enters the request skid, so a read or
reissue cancelled before the skid counts in neither.

Counter 14 counts a read when the output stage has finished with it and frees its blocks, slot and
tag, which can come before its last bytes are transferred. Every read that the output
stage finishes counts, flush reads and reads ended by an abort before they entered the request
skid included. A done read whose last bytes wait in a partial beat also counts, even if a function
reset then discards those bytes. A read that a function reset cancels, or drops at its free step,
does not count. Counter 15 counts a descriptor when its beat with TLAST is transferred, flushed
descriptors included. A null beat counts in neither counter.

.. list-table::
   :header-rows: 1

   * - Index
     - Event
   * - 0
     - Descriptor accepted
   * - 1
     - Descriptor malformed (totals only)
   * - 2
     - Read issued
   * - 3
     - Read reissued
   * - 4
     - Completion accepted
   * - 5
     - Completion unexpected (totals only)
   * - 6
     - Completion from a wrong requester
   * - 7
     - Completion mis-sized or out of order
   * - 8
     - Late completion discarded
   * - 9
     - UR completion
   * - 10
     - CA completion
   * - 11
     - Poisoned completion
   * - 12
     - Read timeout
   * - 13
     - Stream abort
   * - 14
     - Read released by the output stage
   * - 15
     - Descriptor done, its TLAST beat transferred

The guard failure counter (``GUARD_FAIL``) of bank ``b`` is at 0x2800 + 4 x ``b``, with the same
banks, so function ``f`` has its counter at 0x2800 + 4 x ``f`` and the totals are at 0x2840. It is
32 bits, read-only and wraps, and a read does not clear it, like the counters above.

Interrupts
~~~~~~~~~~

``irq_func[f]`` is the OR of the function's ``FN_IRQ_STATUS`` bits that are enabled in
``FN_IRQ_ENABLE``, and ``irq_global`` is the OR of the enabled ``GLB_IRQ_STATUS`` bits. Both are
level signals. A descriptor-done interrupt is raised only for descriptors with ``irq_on_done`` set,
when their last beat has left.

Both lines are registered, so each follows its status and enable bits one cycle late. Take the
response of a write as the first cycle of ``s_axil_bvalid``. After the response to a write of
``FN_IRQ_ENABLE`` or ``GLB_IRQ_ENABLE``, the line has its new value from the next cycle on. A W1C
write clears its status bits in the cycle after its response, and the line falls two cycles after
the response, so it can stay high in the cycle of the response and the one that follows.

Requests that meet
------------------

Where two requests can meet on one tag, slot, stream, function or register in one cycle, the
outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Back-to-back completions for one tag, one a cycle
     - Each sees the previous one's update. Four one-beat completions of a 512-byte read in four
       cycles are all accepted
   * - An expiry and the final completion of one tag in the same cycle
     - The completion is taken first. The read is done, and the expiry is dropped
   * - An expiry and a late completion for a quarantined tag
     - The completion is discarded and counted. The expiry of the quarantine frees the tag
   * - A credit return and a grant for one stream in the same cycle
     - Both apply. The grant uses only credits returned in earlier cycles
   * - A commit and a read allocation of one function in the same cycle
     - The commit waits until the splitter holds no read of the function, so a read is issued
       entirely under the old or the new settings
   * - A register write and a hardware update of one interrupt status bit in the same cycle
     - The hardware set wins, so an event is never lost
   * - A write of 1 to a capture INFO bit 31 and a new error in the same cycle
     - The capture is cleared and armed, and the new error is captured
   * - A descriptor for a stream whose function is in reset
     - Dropped as malformed (cause 7), with its slot-return pulse
   * - A descriptor in the first cycle after a function reset ends
     - Dropped as malformed (cause 6), with its slot-return pulse, because the function and the
       stream stay disabled until you enable them
   * - A ``FN_CTRL.ENABLE`` or ``ST_CTRL.ENABLE`` write while the function is in reset
     - Ignored. The enable reads zero
   * - A read in the request skid when its function's reset starts
     - It stays in the skid and is presented until accepted. Its tag is quarantined, its
       completions are discarded and counted late, and its quarantine ends no earlier than its
       deadline counted from the acceptance
   * - A read that holds a tag, slot or blocks, but has not entered the skid, when its function's
       reset starts
     - Cancelled. Its tag returns to the pool without quarantine, and no request is presented
   * - A read whose request waits in the skid for longer than its function's timeout
     - No expiry. The deadline is stamped when the controller accepts the request
   * - A completion that finishes a read of a stream and the abort of that stream in one cycle
     - The order is free. The read leaves unmarked, or marked abort from its received offset
   * - A ``HALT_CLEAR`` and a new abort of one stream, in one cycle or while the clear waits
     - The abort wins and the clear is dropped. You must write ``HALT_CLEAR`` again
   * - A function reset and a halted stream of the function
     - The halt ends when the function's resources are freed, so the stream is not halted when
       ``RESET_DONE`` is raised
   * - Two descriptors for streams of one function in one cycle
     - Not possible, one descriptor a beat
   * - A quota write and the function's own reads
     - A shadow write has no effect until the commit
   * - A ``FN_REQ_ID`` write while the function is enabled or has tags in use
     - Ignored and reported with ``REQ_ID_REJECT``
   * - Guard failures of several blocks, on one stream or on several, before the capture is read
     - Each is counted and sets its function's ``GUARD`` bit. The capture holds the first to leave
       the output until you write 1 to ``GUARD_CAP_INFO`` bit 31

Model checking
--------------

Two Murphi models, run by ``make model``, check the rules above that concern tag ownership and the
completion pipeline. Each also runs in a variant with one rule removed and must then fail, so the
model shows why the rule is needed.

The message model of the tag lifecycle has three tags, two request slots, a request skid of two
entries and reads of two completions. A read takes its tag and slot, waits any number of steps
before the skid (for NP credit or a full skid), enters the skid and is taken from it by the
controller in any order. Completions are delivered in any order or lost. Reads time out, are
reissued once, abort, and are cut off by a function reset. It checks that a free tag never has a
completion in flight or a request in the skid, that a completion of an earlier read is never
accepted, and that a slot never has two active tags. It found that a quarantine must not end at
the request's final completion, because the final completion can overtake the first and the first
would then be accepted as a new read's data. It also found that a function reset must cancel
queued reissues, or a reissue can take a slot that was freed and given to another function.

With the skid, the model shows why a deadline must be armed only when the controller takes the
request. If the wheel could expire a tag whose request waits in the skid, the tag would be
quarantined with nothing in flight, leave quarantine and return to the pool while its request was
still to be sent. It also shows that a function reset must cancel a read that holds a tag and a
slot but has not entered the skid, because the slot is freed by the reset. A read already in the
skid is doomed like any other issued read, and its tag stays quarantined at least until its
request has been sent. The model leaves out NP credit, which only delays entry to the skid, and
the order of the skid, so the controller may take its entries in any order.

The cycle model of the checker, writer and scoreboard has one read of four one-beat completions,
two banks with write queues, and an expiry that can arrive at any cycle. It checks that a read is
done exactly once, never before its writes are performed, and that the bank queues never
overflow. It found that the compare stage needs the entry written in the previous cycle as well as
the one being written, and that a UR must reach the scoreboard through the writer behind the
writes that preceded it. The model leaves out the scoreboard's own forwarding, which has the same
structure as the checker's, lane masks and carry writes, and more than one tag.
