Guardafui-ROB architecture
==========================

Guardafui-ROB is built as a chain of pipelined units that pass one-cycle messages. A read is cut
and reserved by the splitter, checked by the completion checker, written into a banked buffer by
the buffer writer, counted by the scoreboard and released in stream order by the release
sequencer and the egress packer. Every table that two units would otherwise share is split by
owner or duplicated, so no RAM macro needs more than one read and one write port. This document
describes the design as it stands in ``rtl/``. What you see at the ports and registers is
specified in the Guardafui-ROB interface specification, and the synthesis results are in
Synthesis and timing.

Units
-----

Arrays marked RAM sit in a ``gfr_ram_1r1w`` or ``gfr_ram_sp`` wrapper and map to macros in the large
build. The scoreboard's progress array sits in a ``gfr_ram_2r2w`` wrapper, which builds it from
four ``gfr_ram_1r1w`` copies. Their sizes and tiling are listed under `Arrays`_.

.. list-table::
   :header-rows: 1
   :widths: 17 35 28 20

   * - Unit
     - Job
     - State it owns
     - Arrays
   * - ``gfr_desc_intake``
     - Checks each descriptor, queues it per stream, sends slot returns
     - Queue pointers, counts and owed returns per stream (flops)
     - Queue (RAM)
   * - ``gfr_req_splitter``
     - Steps the picked stream's next read and wires the splitter's parts together
     - Up to three pre-cut descriptors per stream with their next read, load and cut-again
       flags (flops)
     - None
   * - ``gfr_split_pick``
     - Decides which streams are eligible and picks one a cycle by round robin
     - Round-robin pointer, pick stage P1 (flops)
     - None
   * - ``gfr_split_count``
     - Counts flush reads and busy reads per stream for the flush limit and the halt clear
     - Flush count and busy count per stream (flops)
     - None
   * - ``gfr_split_room``
     - Quota, limit and tag headroom for the pick, reservations not yet in the pools' counts,
       the safe point for commits and resets
     - Registered headroom and settings per function and stream, in-flight reservations, held
       reads per function (flops)
     - None
   * - ``gfr_split_cut``
     - Works out the address and beat counts of each picked read, makes the first cut of each
       descriptor and cuts a read again after an MRRS change
     - Cut stages, store entry pointer per stream, pending cut again (flops)
     - Descriptor store (RAM)
   * - ``gfr_split_issue``
     - Reserves slot, tag and blocks, collects blocks, sends requests, turns dead reads into
       flush broadcasts
     - Cut queue, collector, ready queue, output register and its broadcast copies, NP count,
       start-beat LFSR (flops)
     - None
   * - ``gfr_split_reissue``
     - Keeps the request record, takes a new tag for each reissue, cancels or drops reissues of
       halted streams and reset functions
     - Pending bit per slot, reissue step, reissues held per function (flops)
     - Request record (RAM)
   * - ``gfr_tag_mgr``, ``gfr_buf_alloc``
     - Tag, slot and block pools, tag reserve, counts per function and stream, bulk free of a
       reset function
     - Free bitmaps, prefetch queues, owner and map bit per slot, charge bit and owner per tag,
       owner per block (flops)
     - Issue map, reissue map (RAM)
   * - ``gfr_cpl_check``
     - Input stage and outputs of the completion checker
     - Input registers, forwarding match bits, output registers (flops)
     - Completion context, progress (RAM)
   * - ``gfr_check_verdict``
     - Check stage: ranks the checks, works out the new progress, builds the writer item
     - Progress write and past registers, held writer item (flops)
     - None
   * - ``gfr_check_tags``
     - Tag state and its update order, reset and abort dooms, sweep requests
     - Active, quarantined, fresh, received, doomed and abort bits, function and stream per tag
       (flops)
     - None
   * - ``gfr_check_events``
     - Takes reissue cancels, function resets, swept tags and timer events, one a cycle, and
       decides them
     - Pending reset per function, pending cancel per slot, event stage, halted bits (flops)
     - Event context, cancel function banks (RAM)
   * - ``gfr_buf_writer``
     - Rotates data to host lanes, writes banks, reports every completion and event in order
       once written, up to two a cycle, holds checker events while its report queue nears full
       and admits them while it is nearly empty
     - Carry, report queue, write tracking per bank (flops)
     - Block map copy (RAM)
   * - ``gfr_buffer``, ``gfr_bank``
     - Write queue, arbiter and one macro per 32-byte lane in each bank
     - Write queues, poison bit per row and lane (flops)
     - Buffer lanes (RAM)
   * - ``gfr_scoreboard``
     - Counts bytes still expected per read on two report lanes, sends up to two dones a cycle
     - Fresh bit, pending flush bit and live-value bit per slot, forwarding registers of both
       lanes (flops)
     - Read length with a copy per lane, progress in four copies (RAM)
   * - ``gfr_release_list``
     - Keeps each stream's reads in order, takes both done lanes and counts the reads that are
       not flush reads
     - Four-entry window, tails and counts per stream, done, early, flush, tag and abort bit per
       slot (flops)
     - Link (RAM)
   * - ``gfr_release_seq``, ``gfr_release_pick``, ``gfr_release_credits``
     - Counts credits, grants by deficit round-robin, sends null beats, frees slots and tags
     - Credits, deficits, current turn, request bits and owed null beat per stream, candidate
       and turn mask (flops)
     - None
   * - ``gfr_egress``, ``gfr_egress_intake``, ``gfr_egress_pack``
     - Reads granted beats, aligns them to the descriptor, marks errors, emits, frees reads
     - Next host beat and open flag per stream, job and output queues, busy count per function,
       done lane per slot (flops)
     - Slot info with its own block map, read outcome per done lane, residue (RAM)
   * - ``gfr_timeout``
     - Microsecond time base and a timer wheel over every tag
     - Armed and quarantine bits, hand, expiry queue (flops)
     - Active and quarantine deadlines (RAM)
   * - ``gfr_reconfig``
     - Commits shadow settings, sequences function resets, holds stream halts
     - Live settings, reset step per function, halt and waiting clear bits (flops)
     - None
   * - ``gfr_regs``, ``gfr_regs_read``, ``gfr_stats``, ``gfr_irq``
     - Registers and their read pipeline, event counters, interrupts
     - Registers, 32-bit counters, status bits (flops)
     - None

``gfr_top`` holds the instances, the reset synchronizer and the register that ANDs every unit's
``init_done``. The library in ``rtl/lib`` holds the show-ahead flop FIFO ``gfr_fifo``, the
round-robin arbiter ``gfr_rr_arb``, the RAM wrappers and ``gfr_rst_sync``.
``gfr_free_pool`` and ``gfr_pick_tree`` are shared by several units.

How a read flows
----------------

#. The intake checks a descriptor and writes it into its stream's region of the queue RAM.
#. The splitter holds up to three descriptors of each stream, each with its next read already
   cut in flops. It picks one eligible stream a cycle, and four stages later the read, with its
   address, host beats and output beats, enters the cut queue.
#. At the queue head the read takes a prefetched slot and tag, charges its blocks to its function
   and stream, collects prefetched blocks one a cycle and enters the request skid while NP credit
   allows. The ``issue`` broadcast, fired as the read enters the skid, writes the per-read tables
   of the checker, writer, scoreboard, release sequencer, egress and timer wheel.
#. The checker reads the tag's context and progress on a completion's first beat and decides one
   cycle later, with the updates of the two previous cycles forwarded. The completion that
   finishes a read also sends the early notice and disarms the deadline.
#. The writer rotates each accepted beat by the lower address with bits 1:0 cleared, merges the
   carry of the previous beat, sends up to two lane-masked writes a cycle, and reports a
   completion's bytes once all its writes have been performed, up to two reports a cycle.
#. The scoreboard sends ``done`` on the lane of the report that brings the read's remaining count
   to zero.
#. The release sequencer, which made the stream its candidate on the early notice, grants in the
   cycle of ``done`` when the read is at the head and the stream has credit.
#. The egress reads the granted host beats, merges them with the stream's residue, rotates them to
   descriptor alignment and emits full beats. Its ``eg_done`` returns the read's blocks and,
   through the release sequencer, its slot and tag.

Unit pipelines
--------------

Descriptor intake
~~~~~~~~~~~~~~~~~

The first cycle accepts the beat. The second compares length, stream range, stream function,
enables and reset state, and adds the low 32 address bits to the length. The third ranks the
causes and either writes the queue RAM or drops and captures the descriptor. The reset cause is
ranked above a disabled stream, because the reset write clears the enables. A pop moves the read
pointer at once and reads the RAM one cycle later, so the descriptor returns two cycles after the
pop, and its slot return is sent in the cycle of the pop. ``s_desc_tready`` falls only for a
stream whose count of accepted descriptors not yet returned is at the queue depth. Slot returns
owed by drops and discards are picked by a two-level tree, one a cycle, in cycles without a pop.

Request splitter
~~~~~~~~~~~~~~~~

=========  ================================================================================
Stage      Work
=========  ================================================================================
Pick       Kind and eligibility of every stream from flops, then a round-robin grant
P1         Select the stream's pre-cut read, write the next read's blocks and last flag,
           read the descriptor store, forward the read's charge to the headroom, pop the
           next descriptor
P2         Descriptor data arrives, offset of the read in its descriptor, write the next
           read's length and the bytes after it
P3         Add the offset to the low 21 address bits, increment the high bits
P4         Pick the high bits by the carry, host beats and output beats, push into the cut
           queue (8 entries)
=========  ================================================================================

``gfr_split_pick`` holds the pick and P1, ``gfr_req_splitter`` the per-stream progress that P1
steps, ``gfr_split_cut`` P2 to P4, the first-cut stages and the descriptor store, and
``gfr_split_room`` the headroom. Each stream holds up to three
descriptors, the current one first, and descriptors on their way from the queue count against the
three. Each of them has its next read already cut (length, bytes left after it, blocks, last flag
and the MRRS code it was cut with), so a pick needs no arithmetic on the stream's address. The store
has four entries per stream, used in turn, so a load never meets an entry still in use. A descriptor
returned from the queue is written into the store and passes two first-cut stages that cut its first
read to the next MRRS boundary. The function's MRRS is read with the stream when the descriptor or
the cut again enters these stages, and the cut records the code it used. When the current
descriptor's last read is picked, the next one moves up, and a first cut that arrives in that cycle
goes straight into the freed place, so a run of one-read descriptors keeps its pace.

The step to the next read is split over two stages to keep the 64-way select of the P1 stream off
the arithmetic. P1 writes the next read's block count and last flag, which the pick needs in the
following cycle. P2 writes its length and the bytes after it from registers. The stream cannot
reach P1 again before P2 has written, because it is not picked in the cycle after its own pick.

A pick is one of three kinds:

- A pop, for a stream that holds no descriptor and has room and a queued descriptor.
- A cut again, for a stream whose pre-cut read was cut with an MRRS other than its function's.
  It reads the store, passes P2 and P3 for its offset and address and then the first-cut stages,
  which cut it to the new boundary. One cut again is in flight at a time.
- A read, for every other stream with a pre-cut read. The pick also pops the next descriptor
  when the stream has room or the read is its descriptor's last.

Every kind needs the design's ``init_done``, the stream enabled and its function live (enabled, not
in reset, not held for a commit in this cycle or the last). A commit changes a function's quotas and
MRRS only while the function is held, so the extra cycle of hold keeps the pick off headroom
worked out from the old settings without comparing the live ones. A stream is not
picked in the cycle after its own pick, while its progress is updated, so one stream is picked at
most every other cycle, and streams of one function can be picked in consecutive cycles. A read
also needs a free slot and room in the cut queue, counting the reads in P1 to P4. A read of a
stream that is not halted needs the block headroom of its function and stream, the tag quota, NP
credit and a tag, and a block limit unchanged in the last cycle. The headroom of each function and
stream reaches the pick from registers that cover every read picked up to the last cycle. Each
stream's function is registered beside its index as a one-hot select, by which the stream reads
its function's live flag and headroom, so no function index is decoded on the way into the pick. A
function's block headroom is kept as a thermometer (bit k set while more than k blocks are free),
with a tag flag for one more read and a flag for two reads of the largest size at the function's
MRRS (MRRS / 256 + 1 blocks each, and two tags). The counts behind them are kept less the
reservations that the pools take over in the current cycle, so the headroom is worked out from
registers alone. It is worked out both without and with the charge of the read in P1, and the
match of the P1 function picks which one is loaded, so that match stays out of the count
arithmetic. During the pick the read in P1 is not yet in the registers. A stream whose function
differs from the P1 function reads its headroom bit as usual. A stream of the P1 function is picked
only on the flag for two of the largest reads, which covers the P1 read and its own without an add
on the pick path, so a function near its quota is picked at most every other cycle. The stream in
P1 cannot be picked, so its own limit needs no forwarding. The round-robin turn of the pick is a
mask of the streams above the last one picked, loaded one cycle late from the registered pick in
P1 to keep it off the pick path. The grant takes the lowest eligible stream inside the mask, or the
lowest of all when none is inside, through prefix ORs, so its depth grows with the logarithm of the
stream count. A read's reservation is kept
until two cycles after it takes its slot, when the pools' counts have taken it over. A read
cancelled at the queue head gives its reservation back two cycles later, from the registered
cancel, which keeps the lookup of the head's function off the count adders.

A halted stream is cut into flush reads instead. A flush read needs a slot and room in the cut
queue only, is not charged, and carries no blocks. It is picked only while fewer than two of the
stream's flush reads are held, counted from the pick until ``slot_free`` returns their slot with
the flush bit. The streams of a quiesced function drop every descriptor they hold, and those still
on their way, and the free step of the reset clears their flush counts.

``gfr_split_issue`` keeps a two-entry prefetch queue (``gfr_split_prefetch``) for each of tags,
slots and blocks. A queue fetches from its pool (``tag_fetch``, ``slot_fetch``, ``blk_fetch``)
whenever the pool offers an entry and the queue held fewer than two in the last cycle, so the fetch
is a gate on registers, and the pools' offers are registers loaded from their next counts. A
prefetched entry belongs to no function. The head of the cut queue takes the heads of the slot and
tag prefetch queues (``alloc_valid`` with ``alloc_slot_idx`` and ``alloc_tag_idx``), charges its
blocks (``charge_valid``) and writes its request record (address, length, timeout, stream,
function) in one cycle, on the queues' counts alone. A flush read takes a slot only, with
``alloc_tag`` low, and charges nothing. A read at the head whose function is in reset is dropped
there (cancelled) and takes nothing. One collector then takes one block a cycle from the block
prefetch queue (``blk_take`` with ``blk_take_idx``). It takes the last block only when the two-entry
ready queue has room, so the next read starts in the same cycle and a read of b blocks holds the
collector for b cycles. If the read's function enters reset while it collects, the collector stops
taking blocks one cycle later and the read leaves for the ready queue with the blocks it has, to be
converted there. It then carries the number of blocks it took in place of its block count, so its
row's later entries, which name block 0, never reach the pool. Those blocks are returned by the
free step. A read popped from the ready queue into the output register takes its start beat there,
as described under `Buffer bank policy`_.

The output register prefers a reissue over the ready queue. It sends into a two-entry request skid
while the skid held fewer than two reads in the last cycle and ``np_credit_limit - consumed``, with
the limit registered one cycle, is between 1 and 128 modulo 256. The ``issue`` broadcast fires, and
``consumed`` counts, as the read enters the skid, so the broadcast's valid is worked out from
registers and the controller's ready only pops the skid. The skid's head drives ``rd_req``.

The pick spaces the reads of a function near its quotas, but the cut queue, the collector and the
ready queue can close that gap again, for instance when two reads of the function wait behind a
4 KiB read that collects 16 blocks. A new read loaded into the output register in the cycle in
which a new read of the same function enters the skid therefore waits one cycle, unless the
registered flag for two of the function's largest reads is set. Two reads of one function then
enter the skid in consecutive cycles only while the function has room for two of its largest
reads, counted over every read picked. Reissues are not held and do not hold the read behind them,
because they take no new quota. One
cycle after the controller accepts a request, the splitter reports its tag and timeout to the timer
wheel on ``accept_valid``, which stamps the deadline.

Reads that cannot be sent leave the output register as flush broadcasts, without a request and
without NP credit:

- A flush read.
- A converted cut, a read that holds its tag and blocks and reaches the output register when its
  stream is halted or its function is in reset, or is waiting there for NP credit or skid room when
  that happens. It is broadcast with ``flush`` and ``has_tag`` set and keeps its tag and blocks
  until its release or the reset frees them. A converted cut is counted with its stream's flush
  reads from its broadcast.
- A dead reissue, a reissue whose function is in reset, broadcast with ``reissue`` and ``flush``
  set.

A read in the skid is sent whatever happens to its function or stream, and stays on ``rd_req`` until
it is accepted.

The output register has one copy for each unit that takes the ``issue`` broadcast (checker, writer,
scoreboard, release sequencer, egress and timer wheel), indexed by the ``ISSUE_TO_*`` constants of
the package. Every copy is loaded in the same cycle from the same logic and fires with the
splitter's own register, so every unit sees an issue in the same cycle. The copies keep the slot and
tag fields, which feed per-slot decodes and RAM addresses, from being one net of thousands of loads
across the die. They carry the ``keep`` attribute, so synthesis does not merge them, and unread
fields of a copy are kept too.

Reissues are kept in ``gfr_split_reissue`` as one pending bit per slot, picked by a two-level tree
with groups of 16, and take these steps: read the record (two cycles), wait at the tag step until
NP credit and skid room are kept for it, take any free tag (``realloc_valid``), load the output
register and enter the skid two cycles after the take. New reads are held out of the output
register from the record read on, so a waiting reissue goes ahead of them. At the tag step a reissue whose function is
in reset is dropped, because the reset frees its slot. A reissue whose stream is halted is dropped
too and handed back to the checker on ``ri_cancel``, which ends the read with the abort code. A
reissue takes its tag only when it can go on into the skid, so only one that took its tag by the
first cycle of the halt is sent, and the checker dooms it at issue. A halted stream's reissue never
waits while it holds a new tag, because the tag manager has no path to take back a tag that no
request carried outside a function reset.

The drop at the queue head and the drop at the reissue tag step read copies of ``func_quiesce`` and
``stream_halted`` registered at the splitter's input. The live flags come from the reconfiguration
controller late in the cycle and could not reach the valids to the pools in the same cycle. A read
or reissue can therefore take its slot, tag and blocks in the first cycle of a reset or a halt, as
it could have done one cycle earlier. The live flags still decide the flush at the ready head and
in the output register, so a read or reissue of a function in reset is broadcast as a flush and
never enters the request skid, and its function is busy from the next cycle on, when the
reconfiguration controller first reads ``issue_func_busy``. A reissue that takes its tag in the
first cycle of its stream's halt is sent, like one that took it a cycle before. The queued-reissue term of the busy flags also reads the registered quiesce.

The per-stream counts below are kept in ``gfr_split_count``, from the splitter's own copy of the
broadcast. ``split_stream_busy`` is raised for a stream while it has a read picked and not yet broadcast with a
tag or cancelled, or a reissue queued and not yet broadcast or dropped. A cancel is counted one
cycle late, which keeps the lookup of the queue head's function off the per-stream counts. The halt
clear waits on it. The function's busy flag, which commits and resets wait on, covers a read in P1,
every read held from its pick to its broadcast or cancel, and, under a reset, queued reissues.

Tag manager and block allocator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tags, slots and blocks each sit in a ``gfr_free_pool``. It holds a free bitmap, a first-level
summary per group of 16 entries registered every cycle, and a second-level pick that skips the
group picked in the previous cycle, whose summary is one pick stale. The pick adds one entry a
cycle to a four-entry queue, and the splitter's fetches come from the queue head, so no fetch
waits on a search. The pool also gives its next count, from which its user registers what it
offers (``tag_avail``, ``slot_avail``, ``realloc_avail``, ``blk_avail``), so every offer leaves a
register. The tag pool has a second head for reissues. A fetch for new reads needs more than
max(2, tags / 64) free tags and two queued, and a reissue needs one queued tag. A fetched entry is
in use in its pool and owned by no function. An allocation names a prefetched slot always and a
prefetched tag only when ``alloc_tag`` is set, so a flush read leaves its tag prefetched.

A freed slot's tag is found through the slot-to-tag maps. The issue map is written at allocation
and the reissue map at reallocation, and a bit per slot says which holds the current tag. Both are
read in the cycle of ``slot_free`` when its ``free_tag`` bit is set. The tag goes to the checker
as ``tag_release`` one cycle later and back to the pool one cycle after that. Quarantine,
quarantine end and function free are registered on entry and keep their order. Tag counts per
function follow a charge bit and an owner per tag, set at allocation. A quarantine always names a
tag that is still charged, to the function that the checker sends with it (``a_quar_owner``), so
the counts take that function and never select the tag's own charge bit or owner. Each slot also records the
function that allocated it, and an owned bit, set at allocation and cleared when the slot returns,
keeps a prefetched slot whose stale owner names a function out of that function's free. Each block
likewise has an owner and an owned bit, set when a read takes it from the splitter's queue.

At a function free the tag manager returns, in one cycle, every slot that the function owns and
every tag still charged to it. Prefetched slots and tags stay out. A tag that the checker
quarantines in the same cycle stays out too, because its quarantine takes it over. The count of free tags rises by the function's tag
count.

A fetch decodes into every entry of its pool. Each pool therefore registers its takes before it
writes the in-use map, and ORs the registered take into the map's
output, so the map reads as before. It compacts its prefetch queue for each pattern of takes from
registers, and the takes only select one. The tag manager also registers the allocation before it writes
the slot's owner and clears its reissue bit, and a function free, a slot free or a reissue in the
next cycle takes the owner and the bit from the registered allocation.

The block allocator registers charges and frees on entry with their count updates decoded. A
finished read's row returns the blocks that its block count names in one cycle, and a function free
returns every block the function owns in one cycle, never a prefetched one. A freed block must be
owned by the freeing read's function, which an assertion checks and the ``blocks`` proof proves
for users that free only what they hold. A function free clears the counts before a charge of the same cycle.

Completion checker
~~~~~~~~~~~~~~~~~~

=========  ================================================================================
Stage      Work
=========  ================================================================================
Input      Map the wire tag to an index, read completion context (slot, function, length,
           low address bits) and progress on the first beat
Check      Tag state from flops, pick the progress value, decode status and sizes, rank the
           checks, work out the new progress, build the writer item
Output     Register ``cw``, ``early``, ``arm``, events and capture, write progress
=========  ================================================================================

``gfr_cpl_check`` holds the input stage, the two tag RAMs and the output registers,
``gfr_check_verdict`` the check stage, ``gfr_check_tags`` the tag state and ``gfr_check_events``
the event path. The tag RAMs' read data is used in the check stage without a register. Same-tag
forwarding covers the two updates that the RAM read cannot see: the write register, which holds
the update of the completion checked one cycle earlier, and the past register, which holds the one
before. Both matches are found in the input stage by comparing tag indices. The fresh bit, set at
issue and cleared by the first accepted completion, selects the read length instead of the RAM
value, so issue never writes the progress RAM. A flush broadcast that holds a tag writes the
completion context too, so that a completion for its tag is counted against its function.

A completion for a quarantined or doomed tag takes the late verdict ahead of every other check. It
still writes the progress RAM, but the count drops by its payload only when it passes the status,
requester ID, lower address, payload size and length checks of an accepted completion, with its
byte count held to the read's length instead of the bytes still expected. The read's late
completions therefore count in any order. Otherwise the old count is written back and no
quarantine end is sent. The test reuses the comparisons of the accept checks and acts on the
select of the progress mux, off the path from the progress RAM read data through the subtraction.

Tag state is kept in flops as these bits per tag, with the tag's function and stream written at
issue:

==============  ====================================================================
Bit             Meaning
==============  ====================================================================
Active          Issued and not yet released or quarantined
Quarantined     Waiting for late bytes or its quarantine deadline
Fresh           No completion accepted since issue
Received        All bytes accepted, set at issue for a flush broadcast with a tag
Doomed          Still waiting for bytes when a reset or an abort came. Its
                completions are discarded as late until the sweep quarantines it
Abort           Set at issue, except for a read doomed at issue by a reset, and
                cleared by a reset doom. A doomed tag with this bit set ends its
                read with the abort code
==============  ====================================================================

A reset doom marks every active tag of the function that has not received all its bytes. An abort
doom marks every such tag of the stream that is not doomed already. A reset doom wins over an
abort doom and clears the abort bit, because the reset frees the read's slot and no end item may
reach the slot after that. The doom request of the event stage is registered and applied in the
next cycle from the tag state registers, so the compare of every tag's function or stream never
waits for the completion verdict or the event context read. A tag issued in the cycle of the
request is left out, because in event order its issue follows the doom, and it is doomed at issue
instead. Every read of the function issued from the doom's cycle to its free step is doomed at
issue unless it is a flush broadcast, which expects no bytes. Such a read entered the request skid
in the cycle of the doom, so the doom never waits for the splitter to drain. In the cycle in which the
doom is applied, both read ports already see the tags it hits as doomed, with the abort bit as the
doom leaves it, so a completion or an event in that cycle is handled as if the doom had been
applied with its event:

- A completion for a hit tag is discarded and counted late, even one that would finish the read.
- An expiry of another tag of an aborted stream is handled as the sweep would handle it, so the
  stream is not aborted twice and a reissue-policy stream does not reissue it.
- A sweep of an abort-doomed tag hit by a reset doom makes no end item.

Within a cycle the bits are updated in the order doom, completion, event, release, function free,
issue. A function free clears the active bit of the function's tags, which at that point are the
tags of its done reads. Two doom requests are never made in one cycle, because each comes from one
event. The sweep sees the new doomed tags one cycle after the doom is applied, and ``sweep_busy``
counts a reset doom still to be applied as work left.

Events enter their own input stage in ``gfr_check_events``. One is taken a cycle, in this order:
a reset doom, a reissue cancel, a reset fence, a swept tag, a timer event. A function reset is
taken as two events. The doom makes no writer item, so it is taken in the cycle after the reset
event arrives, and the fence follows in a later item slot, behind every item of a completion
accepted before the doom. A swept tag or a timer event reads
the event context (slot, function, stream, reissued) when it is taken, and a cancel reads the
function of its slot from the cancel function banks. These hold one bank for each member place of
a pick group, and every bank is read at the picked group when the cancel is taken. The event stage
then selects the member by the registered slot, so the member pick, which settles late, never
reaches a RAM address or a pending bit. Cancels wait as one pending bit per slot, and a taken
cancel's bit is cleared from the event stage's registered slot in the cycle after its take. The
cancel tree and both sweep trees register each group's member pick beside the group pick, so the
requests reach only registers and the index is a select of registers. Each group works out its
next pick for the case in which its pick stays and for the case in which it is taken (the taken
member left out and the turn moved past it), and a flag registered from the take selects one in
the next cycle. The group is also registered one-hot beside its index, so the late take reaches
each group's flag through one gate and the pick is selected by the one-hot group. A tree keeps its
rate of one pick a cycle and its latency from request to pick.
A registered pick whose request has dropped without a take is not offered. Dooms and fences
wait as one pending bit per function each. Cancels go ahead of the fence, so that none of a
function in reset is left waiting at its free step. The sweep picks the doomed tags that are still active
with two two-level trees, one for reset dooms and one for abort dooms. Each tree loads its pick
into a register when that register is empty or being taken, and the event stage takes the swept
tag from the register, so the pick never reaches the event context address. The picks leave out
the tags in both registers and in the event stage, so a tag is never held twice. The timer can
still take a tag in the cycle in which it is loaded, and the sweep then finds it quarantined and
does nothing. A sweep from the reset register makes no item, so it also does nothing if the tag
has since been issued again and doomed by an abort, and leaves that tag to the abort tree. An
abort-doomed tag is taken only while the reset register is empty, so a function reset waits for
another function's abort only in a cycle in which its next tag is still being loaded. A cancel of a
function whose reset doom has been taken makes no item, because the free step will reuse its
slot; the mark is cleared at the function's free. ``tmo_ready`` is high only when
nothing ahead of the timer is waiting. With at most one cancel per slot and one doom per tag, a
timer event waits at most 2 x tags + functions cycles in which events can be taken, which
``a_tmo_wait_bound`` checks.

==============  =================================================================================
Event           Outcome
==============  =================================================================================
Expiry          For an active tag without all its bytes: quarantine, and by the stream's policy
                either a ``CW_RESET`` item and a reissue request, or an abort. An abort (policy
                abort, or a read already reissued) sends a ``CW_END`` item with the abort code,
                halts the stream and dooms its other tags. A doomed tag is handled as the sweep
                would handle it
Sweep           For an active doomed tag without all its bytes: quarantine, and a ``CW_END`` item
                with the abort code for an abort doom
Cancel          A ``CW_END`` item with the abort code for the cancelled reissue's slot
Quarantine end  Free the tag if it is still quarantined
Reset doom      Doom of the function's tags, with no item
Reset fence     A ``CW_FENCE`` item for the function
==============  =================================================================================

Events are decided alongside the check stage and see a completion of that cycle for the same tag
first. Their outcomes leave one cycle after the event stage, beside that cycle's completion items.
The writer item of an event goes on its own port, ``cwe``, and in one cycle the ``cw`` item is older
than the ``cwe`` item, so an event never waits for a free completion cycle and still follows the
data of earlier completions. An end item (``CW_END``) leaves on ``cwe`` at once, like a reset or a
fence item, so no item waits at the checker's output. While the writer raises ``rpt_hold``, no event
that makes a writer item is taken (a cancel, a reset fence, an abort-doomed tag or a timer expiry).
Reset dooms, reset-doomed tags and quarantine ends make no item and still pass. Completions are
never held.

An event that makes a writer item is taken only in an item slot. A cycle is a slot when no
completion beat is accepted in it and the writer's ``rpt_low`` is high. When no slot has been given
for 8 cycles (``SHARE_CYCLES``), the next cycle is a slot anyway, so an item event waits at most 8
cycles in which the queue is not held, which ``a_item_share`` checks. Under a completion beat in
every cycle an item event is therefore taken in one cycle in every 9. ``a_slot_takes_no_item`` checks that
no item event is taken outside a slot, and ``a_item_beside_completion`` that an event item leaves
beside a completion item only from a forced slot. In a free slot the event item enters the report
queue where the missing completion would have entered. In a forced slot it enters behind the
completion item of its cycle, and the writer releases both in one cycle on its two report lanes, so
an event item does not delay a completion's report while the banks keep pace.

Every event item, an abort's end item (``CW_END``) included, leaves on ``cwe`` in the cycle after
its event stage, with the quarantine and the other outputs of its event. Items therefore reach the
writer in the order in which their events and completions are decided, and the writer keeps that
order. No item of a function follows the function's fence before its free step. The fence is
decided no earlier than the cycle in which the reset doom reaches the tag table, and from that
cycle every event finds the function's waiting reads doomed without the abort kind, so a sweep or
an expiry of them makes no end item, a cancel of the function is dropped, and a completion for one
of its doomed tags is discarded. ``a_nothing_after_fence`` checks that no new item of the function
leaves on ``cw`` or ``cwe`` from its fence to its free step.

The checker keeps its own copy of the halt bits. A bit is set by the checker's abort in the cycle
it is decided and drops when ``gfr_reconfig`` clears the halt. A read with a tag that is issued for
a halted stream, the abort of the same cycle included, is doomed at issue with the abort kind.
``sweep_busy`` tells, one cycle behind the tag table, which functions still have doomed tags left
to sweep. When a quarantine and a completion's disarm want the deadline port in the same cycle,
the quarantine wins. The read's deadline then expires later and the checker drops that expiry,
because the tag has all its bytes, is free or was issued again.

Buffer writer
~~~~~~~~~~~~~

=========  ================================================================================
Stage      Work
=========  ================================================================================
Input      Read the block row on the first beat, rotate by the DW offset inside a 32-byte
           lane
S1         Rotate by whole lanes, merge the previous beat's carry below the rotation point,
           work out addresses and lane masks of the beat and of its spill
Output     Register up to two writes on ``bwr[0..1]``, and show their banks to the buffer on
           ``bwr_next_valid`` and ``bwr_next_bank`` in the cycle before
=========  ================================================================================

The block map copy holds the start beat beside each row. On a completion's first beat the writer
adds it to the host beat from ``host_off``, and later beats take the next position from a register.
The spill is written only with a completion's last beat. Each write is recorded with the id of its
report entry in a four-entry tracking queue of its bank. The report queue holds 64 entries in
checker order and takes the ``cw`` item and the ``cwe`` item of one cycle, the event behind. Every
item takes an entry: a completion's bytes, an end (UR or CA from ``cw``, the abort code from
``cwe``, which carries no bytes because the scoreboard ends the read at its own count), a reset or a
fence. An entry is ready once it is closed and no bank still holds a write of it, counting a write
performed in the same cycle. The head leaves on lane 0 of ``rpt`` when it is ready, and the entry
behind it leaves in the same cycle when it is ready too, with these exceptions:

- Two completion entries of one slot leave as one lane-0 report, their bytes summed and their
  poison flags ORed. This is the common case of consecutive one-beat completions of one read.
- Any other pair that names one slot leaves a cycle apart, so the two lanes of a cycle never name
  the same slot. A fence names none and pairs with anything but a fence.
- Two fences leave a cycle apart, because ``fence_done`` carries one.

Otherwise the entry behind the head leaves on lane 1, which is younger than lane 0 and valid only
with it. Each fence that leaves is reported on ``fence_done``.

The release reads no entry index on its way to the registers. Each entry records at its push how it
pairs with the entry ahead of it, and each position of a bank's tracking queue keeps two flags:
whether its write belongs to the head, and whether it belongs to the entry behind the head. These
flags, the closed flags of the two oldest entries, their pair code and copies of the two entries
themselves are worked out one cycle ahead for each number of entries that can leave (none, one or
two), and the release selects one set as it decides. The next head and the entry behind it are
taken from the two copies or from the two entries further on in the queue, with an entry pushed in
the same cycle taken from the push, so the report lanes and ``fence_done`` are formed from
registers alone. The merged byte count is added from the copies on the way into the lane-0
register. The indices of the three entries behind the head have registers of their own, updated
with the head, so no single index register drives every select of the queue. ``a_release_flags``, ``a_release_entries`` and ``a_track_flags`` check the flags and
copies against the entries and ids they stand for, and ``a_leave_written`` checks that no entry
leaves with a write still tracked.

The writer raises ``rpt_hold`` while the next cycle's count is at or above 50 entries, 14 below the
depth. The margin covers what still arrives once the hold is up:

- 3 events taken before the hold, in the checker's event stage, on ``cwe`` and in the rotate
  stage.
- 10 completion entries. No completion starts while another is open, so every completion entry
  behind the head arrived after the head closed, and a closed head is ready within 10 cycles (its
  last write is performed within 8 cycles of entering its bank's queue, and the done follows a
  cycle later). From then on at least one entry leaves in every cycle, while completions arrive
  at most one a cycle.
- 1 entry for the two pushes of the cycle in which the count passes the mark.

Only event pushes, which the hold stops, can outrun one entry leaving a cycle, so the second lane
does not change the margin, and a pair held a cycle apart by the rules above costs nothing that a
single lane would not. The queue therefore never holds more than its 64 entries, which
``a_report_bound`` checks. The hold runs of ``unit_writer_hold`` and ``unit_writer_hold_small``
reach 55 and 54 entries.

The writer raises ``rpt_low`` while the next cycle's count is at or below 2 entries. It gives the
checker its event item slots, so event items only fill a queue that is draining, and a backlog left
by slow writes is not extended by a sweep.

Combining scoreboard
~~~~~~~~~~~~~~~~~~~~

The scoreboard has two identical lanes, one for each report lane of the writer, and lane 1 is the
younger. A report reads the length and progress arrays on its lane. One cycle later the lane's
score stage applies it and loads the lane's ``done`` register, so ``done[i]`` comes from lane i.
Each lane scores every kind of report. A bytes report takes its bytes off the count. An end report
(UR, CA or abort) makes the read done with its error code and an error offset of its length minus
the bytes still expected, so an aborted read ends at the bytes it has received. A reset report
touches no array and marks the slot fresh again, so the fresh bit hides every older update still in
the forwarding registers or the arrays. A fence changes no slot.

The fresh bit of a slot is set at issue and cleared by its first bytes report. While it is set, the
read length stands in for the progress, so progress is written only by reports and length only by
issue. The score stage uses the RAM read data without a register, and the fresh bit, a select over
every slot, settles later than the macros answer. Each lane therefore subtracts the report's bytes
both from the read length and from the prior progress, and the fresh bit selects one of the two
results at the end.

Same-slot forwarding has the checker's shape. A lane's write register holds the update that its
score stage made one cycle earlier, and its past register the one before, and the RAM read sees
neither. Each lane compares its slot in the input stage with the write and past registers of both
lanes, so a report sees every update still in flight on either lane, and the youngest match is
forwarded. The two reports of one cycle never name the same slot, so the two score stages never
update one slot together, and the two dones of one cycle never name the same slot either.

The progress array takes two reads and two writes a cycle. ``gfr_ram_2r2w`` builds it from four
copies of a 1R1W array, one for each pair of a write lane and a read lane, and a live-value table
of one bit per slot, in flops, that names the lane that wrote each slot last. Each lane writes its
two copies, each read port reads one copy of each lane, and the table picks the word. The read slot
arrives late from the writer, so only its low four bits are used before the read register, to pick
one entry of each group of 16 slots, and the group is picked after the register, beside the copies'
read data. Both halves sample the table in the read's cycle, so a read of a slot being written
returns the old word, as a macro does. The length array is written only at issue and has one copy
for each lane.

The scoreboard registers its copy of the issue broadcast, and every use of it is one cycle after the
issue: a new read writes the length RAM, marks its slot fresh and records its function from that
register, so no per-slot decode hangs on the broadcast. This is safe because no report names a slot
in its issue cycle or the cycle after (``a_report_after_issue``). Every report comes from the
writer after the checker has taken a completion or an event for the read's tag, and the checker
learns of the tag from the same broadcast, so its two stages and the writer's write path keep the
first report several cycles later. A reissue keeps the slot's length and is restarted by its reset
report. A slot freed without a done is marked fresh again at its next issue.

A flush broadcast, with or without a tag, sets a pending bit for its slot, and a dead reissue is
ignored. The pending bits are picked by a two-level tree. A flush done carries the abort code at
offset 0 and leaves on lane 0 unless a scored ``done`` holds that lane in the same cycle, else on
lane 1. It waits while both lanes carry scored dones. One bit per slot means the wait can never
overflow, however many streams are halted. The scoreboard keeps the function of each slot in flops,
and the function free drops the function's pending flush dones in one cycle, holding the flush pick
in that cycle, so no done reaches a slot after it has been freed and issued again. A flush read
still in the issue register at the free step is dropped with them.

Release sequencer
~~~~~~~~~~~~~~~~~

``gfr_release_list`` keeps each stream's four oldest reads in a ring of flops, with their
remaining output beats and their done and early bits. While a stream's list fits in its ring, an
issued read goes straight into it. Later reads wait in the link RAM, and each link, written at the
slot of the read before the tail, names the read two places after that slot.

The issue is registered before it reaches the lists, because the request handshake settles late in
the cycle and the per-stream counts that an append updates are too far from the port. A read is
therefore appended one cycle after its issue. An early notice in that cycle is taken into the new
ring entry, and ``stream_reads_left`` already counts the registered append, so neither shows the
extra cycle. A done cannot arrive in that cycle, because it follows a completion of the read. A read
issued in the cycle of its function's reset is dropped with the rest of the list.

The scoreboard sends up to two ``done`` messages a cycle, on two lanes, and the two of one cycle
always name different slots. Both lanes are registered before they reach the lists, and each sets
the done and abort bits of its own slot. Every ring place compares its slot with both registered
dones. The match marks the place done in the next cycle, and the match at the place that the head
shows goes to the grant as ``head_done_seen``, so a read whose done was registered in this cycle is
granted at once, whichever lane carried it. The grant selects one ready bit per stream after these
compares, so the second lane adds no compare behind the stream select. The registered dones are
kept in one copy for each group of eight streams, because one register that fed the compares of
all 256 ring places put the grant over the clock. A read that lands from the link RAM is marked
done from its slot's done bit or from a registered done of that cycle on either lane.

The grant is registered before it reaches the rings, because applying it to every stream in the
cycle of the decision is too slow for the clock. The rings and counts take the grant one cycle
later, and the head outputs and ``stream_reads_left`` already show it in that cycle. The granted
stream's head moves to the next ring slot when its read left, or shows the beats left over when it
did not, so the arbiter sees every grant in the cycle after it. The ring place that each head shows
is kept as a one-hot register, loaded with the grant of the cycle applied, so the head outputs
select the ring by that register and the registered grant only decides the valid flag and the
beats left over.

When the registered grant takes the head out of a full ring and reads wait in the RAM, the read
that is to land in the freed ring slot is fetched through the link of the read two places ahead of
the head, which is in the ring or on the fetch return of that cycle. The registered grant addresses
the RAM directly, and the fetch lands three cycles after the grant, before the ring drains, so a
stream whose reads are done is granted one read a cycle however long its list is. A per-stream
count of reads that are not flush reads drives ``stream_reads_left``.

``gfr_release_seq`` holds the arbiter below. Its request and candidate stages, with the null beat
offered ahead of each list, are placed in ``gfr_release_pick``, and the credit counters and owed
null beats in ``gfr_release_credits``. The sizing, the turn registers and the grant stay in
``gfr_release_seq``.

===========  ==============================================================================
Stage        Work
===========  ==============================================================================
Request      Register per stream whether it is ready with a done head, and whether its head
             has an early notice
Candidate    Pick the first requesting stream in one rotation over all streams from the
             turn, done heads first, leaving out the current stream and the candidate.
             Load it into the candidate register with its quantum (function weight
             times 4 beats) if it is still ready in this cycle. When no stream waits, load
             the current stream instead as it hands over its turn
Grant        Serve the current stream while its deficit lasts and its head is done, or else
             the candidate. Grant the smallest of credits, deficit and the head's remaining
             beats (zero for a read that completes no beat), register ``grant``
===========  ==============================================================================

The candidate pick is one round-robin over every stream. Its turn is kept as a mask of the
streams at or after the stream that follows the last one loaded into the candidate register. The
pick takes the first request inside the mask, else the first request of all, and both come from
prefix ORs over the 64 streams, so the depth grows with the log of the stream count and every
stream gets exactly one turn per rotation. The mask after each pick is registered in every cycle,
and a flag registered from the load selects it in the next cycle, because the load is decided late
in the grant choice. A pick whose stream is no longer ready in the cycle of the load is dropped
rather than replaced by a later stream, so no stream is served out of its turn. The dropped cycle
is rare, because the registered requests are one cycle old and the streams that changed in that
cycle are mostly the current stream and the candidate, which the pick leaves out.

Credits are taken at grant. The sizing works out the credits that each grant leaves, and the granted
stream takes them from a register in the cycle after the grant. Until then the arbiter and
``stream_credits`` see them through a bypass, which holds a result and needs no subtraction in front
of the next sizing. A grant always goes to the stream that is current in the next cycle, so the
current stream takes the bypass whenever the last cycle made a grant, and the candidate never needs
it. The deficit is taken in the cycle after the grant too, from registered copies of the budget and
the granted beats. Credit returns are registered with their stream decoded. Unused deficit is
dropped when a stream's turn ends, so every turn starts from one quantum.

When the current stream has spent its deficit and is still ready, it starts a new quantum in place
only if no candidate is ready and no other stream had a done head in the last cycle, so a lone
stream never waits for the candidate pipeline and a stream never takes a second quantum while
another waits for its turn. When the candidate takes the turn and no other stream waits, the
stream that hands over its turn is loaded as the next candidate in the same cycle, if it is still
ready, and the turn stays where it is. Two ready streams whose every turn is a single grant
are therefore granted one read a cycle (``unit_release_rate``). Without the rejoin, the pick alone,
which leaves out both of them, gave 64 grants in 95 cycles in ``unit_release_rate_small``.

A stream of a function under reset is not granted, and the reset decode is registered one cycle
after ``func_free_valid``. A halted stream is granted as usual, because its reads come done with
the abort code.

The function free drops the lists, counts and current turn of the function's streams and keeps
their credits. Each of them whose ``stream_open`` is set then owes a null beat, shown on
``stream_closing``. Such a stream offers its null beat to the arbiter instead of a read, as a done
one-beat read that needs one credit and neither the function's enable nor a deficit. It is granted
with ``close`` set, takes one credit and is not a turn. A stream without credit is not ready, so
it holds back no other stream. A close-queued bit per stream is set in the cycle after the close
grant, from the registered take, and kept until the egress takes it. A free step owes a new null
beat only while none is queued or just granted, so a second reset of the function never sends a
second one. In the cycle after the close grant the owed bit is still set, and only the candidate
pick must skip the stream, because it is neither the current stream nor the candidate then.
``stream_closing`` covers both the owed and the queued null beat.

``eg_done`` is registered into ``slot_free``, with the read's stream and flush bit. ``free_tag``
is low for a read that came done with the abort code and is not a flush read, because its tag is
quarantined, and for a flush read without a tag. A converted cut frees its tag. Reissue
broadcasts, dead reissues included, never enter a list.

Egress packer
~~~~~~~~~~~~~

=========  ================================================================================
Stage      Work
=========  ================================================================================
Take       Accept the grant while the job queue has room, read slot info and outcome
Lookup     Build the job (host beats to read, received byte bound, lag, lone-beat and
           residue flags), push it into the job queue (4 entries). While the queue is
           empty, the job's first token can be taken here instead
Sequence   One token a cycle from the head job: a bank read of one host beat, of host beats
           0 and 1 together for an unaligned first read, or a residue flush at descriptor
           end. An unaligned descriptor of one host beat leaves in one token that reads
           the beat and flushes it. The token waits for its bank grants and for output room. While a write
           holds the head's bank, a one-token job second in the queue can go instead
Mask       Masks of received bytes, error parts below and above the descriptor offset,
           TKEEP and TLAST, read the stream's residue
Mix        Bank data arrives. Zero bytes not received, merge the residue above the offset
           with the new beat below it, work out the error code and the bytes that carry
           one, write the new residue, register the mixed beat
Queue      Rotate by whole 8-byte groups, push into the output queue (4 entries), or pass
           the beat on while the queue is empty. First guard stage on the same beat
Output     Rotate by the remaining 0 to 7 bytes into the output register. Second guard
           stage as the beat leaves
=========  ================================================================================

``gfr_egress_intake`` holds the take and lookup stages with the slot info and outcome RAMs,
``gfr_egress`` the job queue and the sequence stage, and ``gfr_egress_pack`` the mask, mix, queue
and output stages with the residue RAM. The lookup adds the read's start beat to the first
host beat of the job and addresses it, and the pair address is that of position s + 1, which can be
in the next block. The sequencer keeps the position of its next host beat beside the host beat, so
the next bank address is prepared from registers, away from the late bank grant. A mixed beat that
finds the output queue empty and the output register free goes straight on to the output register,
which takes it in the same cycle as the queue would have, so the mixed beat register adds no
latency. Otherwise it is pushed, and it always finds room because the sequence stage reserves a
place in the queue or the output register for every beat in flight.

The intake takes both done lanes in every cycle, with any error code on either, and writes each done
read's error code and offset into the read outcome array. The two dones of one cycle always name
different slots. Each lane writes an outcome RAM of its own, and a flop per slot names the lane that
wrote the slot last. The intake reads both RAMs at the grant and picks one in the lookup cycle by
that flop. The grant's slot also drives the RAM macros' addresses, which leaves no time in the
grant cycle for a select over every slot, so the grant cycle only decodes the slot into two
one-hot halves and the lookup cycle selects the flop through them. Every fact that depends on the
outcome (received byte bound, bank reads to skip, single flags) is worked out for both lanes, and
the lane picks among them last. The count of host beats that hold received bytes needs no add of
the whole offset: the slot info keeps it for a read without error, and each outcome copy keeps
the host beats below its error offset and the next two counts, of which the low bits of the
offset and of the read's start pick one.

Like the scoreboard, the intake registers its copy of the issue broadcast and writes the slot info
RAM from that register one cycle after the issue, so the slot decode of the write never hangs on
the broadcast. This is safe because a slot is granted only after its done, several cycles after
its issue, so no grant reads a slot in its issue cycle or the cycle after
(``a_grant_after_issue``).

The job queue is a shift register, so that its second job can leave ahead of the head. Beside each
job it keeps a flag, worked out as the job is pushed, that the job leaves in a single token that
reads one host beat and is not the lone beat of a one-beat unaligned descriptor. When a write holds
the bank of the head's next host beat (``brd_busy``), the sequencer takes the second job instead,
provided its flag is set, it belongs to another stream, its own bank is free and the output has
room. The flag keeps the compares of host beats off that late decision. The head keeps its sequencer
state and goes on in a later cycle. Jobs of one stream never pass each other, so the residue, the
open flags and the output order of each stream are unchanged, and a bank conflict does not cost an
output cycle while another stream's one-beat job is queued.

A job's first token is taken in its lookup cycle, while the job queue is empty, in two cases. A
first read that holds only the first host beat of its descriptor, at a nonzero offset, and that
another read of the descriptor follows, leaves as its single lag token, which writes the residue.
The next grant looked up, if it is of the same stream, then leaves host beat 0 as a single token
that emits the descriptor's first beat, and the rest of its job is queued from host beat 1. When
the first read finishes after the second, the release sequencer grants the two in consecutive
cycles, and through the queue the second grant's token would follow the lag token a cycle later
and miss the latency target by that cycle. Host beat 0 of a first read sits at the start beat of
the read's first block, so its bank address is taken from the slot info without the lookup's
arithmetic. Because the bank request and the push are decided in the lookup cycle, the intake
keeps the facts they need as single bits: the slot info marks a lag read, a lag read of one host
beat that does not end its descriptor, a read with blocks, a read of one host beat that needs no
flush, a read that needs a flush and the lone beat of a one-beat unaligned descriptor, and the
read outcome marks a read that received nothing. The grant cycle registers the stream's next host
beat beside the lookup, with the write of the lookup in that cycle forwarded, and the grant's beat
sums and compares. The job queue's flag is made both for the job as it is and for its rest after
an early take, and the take picks one. Every bank that the head job does not read carries the
address of the lookup's host beat 0, so only the valid bits wait for the decision.

Residue forwarding covers a grant that follows one of the same stream. The residue RAM is read in
the mask stage, one cycle ahead of the mix, and misses a residue written by the mix stage in that
cycle, so a live register keeps the last residue written and replaces the RAM data on a match.
The match of the read's stream with the stream written is registered with the read, because its
select drives every residue bit. ``eg_done`` leaves three cycles after the token that ends the
read, when every bank read of the read has been granted.

A read without blocks (a flush read) reads nothing of the buffer, whatever its outcome says, and
leaves as zeros marked with the abort code. A close grant becomes a job of one null beat, taken
as a single token when the output has room: TKEEP zero, TLAST set, data and user field zero and the
reset code. It clears the stream's residue, so the stream's next descriptor starts clean, and it
makes no ``eg_done`` and no ``desc_done`` event.

``stream_open`` has one bit per stream. It is set when a token emits a beat that is not the last of
its descriptor and cleared by the last one, as the token enters the mask stage, or when a close
grant is taken.
The bit follows the token rather than the output, so it is already exact when the function's grants
have finished, even while beats wait in the output queue behind a low ``m_axis_tready``. The egress
also counts the grants of each function from their take to the token that ends them, and the
beats of each function from their token until they leave the port, null beats aside in both.
Either count above zero sets the function's ``eg_func_busy``.

Guard check
~~~~~~~~~~~

``gfr_eg_guard`` checks the T10 guard of checked descriptors on the beats that the egress
releases. It is instanced in ``gfr_egress_pack`` and works on the mixed beat in the queue stage,
so it sees every beat of a stream once and in order, whatever the output queue does.

The descriptor's ``pi`` bits (check and interval) travel with the read like the user field: in
the stream queue entry, through the splitter's cut stages into the issue broadcast, into the
egress slot info RAM, and with the job and token into the pack. The intake tests a checked length
for whole extended blocks without a divider. Both block sizes are 8 times an odd number
(520 = 8 x 65, 4,104 = 8 x 513), and 64 is -1 modulo 65 and 512 is -1 modulo 513, so the length
in eighths is split into 6-bit or 9-bit digits whose alternating sum is tested for a multiple.

The mix stage marks the bytes that carry an error code, with the same parts as the error code
itself: a byte never received, of a read that has an error, or a byte in a poisoned 32-byte lane.
The residue keeps the marks of its bytes beside its data, which widens the residue RAM by DB bits.

The first guard stage takes the mixed beat and its marks, rotated into output lane order by a
second fine rotation beside the output path's. Because byte ``k`` of a descriptor leaves in lane
``k mod DB`` and every extended block is a multiple of 8 bytes, each 8-byte lane group belongs to
one block or is one PI field. Each group gives its share of the CRC as if the beat ended the
message: bit ``b`` of lane ``j`` adds x^(8 (DB - 1 - j) + b + 16) modulo the polynomial. The CRC
has a zero initial value, so leading zero bytes add nothing, and a group masked out needs no
shift. The stream's offset in the extended block places the PI field, if the beat has one, and
with it the groups of the ending block, the PI group and the groups of the next block.

The stream's state is selected a cycle ahead, while the beat is in the mix stage. The pack
registers the beat's stream as a one-hot, and a flag that it is the stream of the beat one stage
ahead, as the token enters the mix stage. The selected state, its distance to the PI field and
the three group masks are registered, so the first guard stage starts from flops and only
combines the shares with them. Two writes are not yet in the array when the state is selected:
the beat in the first guard stage and the write it left a cycle earlier. Both are forwarded, the
newer first. The write lands in the array a cycle after its beat, from a registered one-hot of
the stream, so the fan-out to every stream's state is off the combine.

===========  =====  ==========================================================================
Field        Bits   Meaning
===========  =====  ==========================================================================
``offset``   10     Offset of the beat's first byte in its extended block, in 8-byte units
``residue``  16     CRC of the block's data bytes so far
``marked``   1      The block holds a byte that carries an error code
``block``    11     Index of the block in its descriptor
===========  =====  ==========================================================================

The state is 38 bits a stream, 2,432 flops on the large build and 608 on the small one. For a beat
with a PI field the syndrome is the residue times x^(8 DB), added to the shares of the groups
before the PI field and to the share of the two guard bytes alone. It is zero exactly when the
guard equals the CRC of the block's data. The shares of the groups after the PI field become the
next block's residue, and a beat without a PI field multiplies the residue by x^(8 DB) and adds
all its shares. Every beat with TLAST, the null beat included, writes a clear state, so each
descriptor starts from offset zero. The verdict (test flag, syndrome, received guard, PI group
and block index) is registered with the beat, in the output queue's sideband or the output
register. The test flag is cleared for a block that is marked or has the escape tag.

The second stage is the zero test of the syndrome as the beat sits in the output register: TUSER
bit 11 is the test flag and the OR of the 16 syndrome bits, two gate levels ahead of the port.
Neither stage adds a cycle to the beat's path, which the latency table below still gives. When
the beat leaves, the failure is counted and raises ``GUARD`` one cycle later. The capture stage
recovers the expected guard from the syndrome, multiplied by x^-(8 (DB - 8 g)) for PI group ``g``
and added to the received guard, from a table of one 16 x 16 matrix per group.

Every share and matrix is a constant of the polynomial and the bus width, computed by constant
functions at elaboration, so no table is generated outside the RTL.

Timer wheel
~~~~~~~~~~~

A prescaler counts ``tick_cycles`` per microsecond into a 17-bit ``now``. An issue only marks its
tag held, because its request waits in the skid. The acceptance (``accept_valid``) clears the mark
and stamps the deadline. Arm and acceptance requests are registered with ``now``, and one cycle
later the deadline ``now + timeout + 1`` is written into the active or the quarantine deadline RAM.
The active RAM is written only by acceptances and the quarantine RAM only by the checker's
quarantines, so neither needs a second port. A tag quarantined while it is held gets its quarantine
deadline, the larger of its timeout and ``quar_time_us`` from the acceptance, in the active RAM,
and a bit per tag says so. The hand never expires a held tag, so neither a read nor a quarantine
can end while its request waits for the controller. The hand reads one tag a cycle from both RAMs and, one cycle
later, finds the tag expired when it is armed and ``now - deadline`` modulo 2^17 is below 2^16. An
entry with a request to it in either cycle is skipped on that pass. Expiries wait in a three-entry
queue, and the hand stops while that queue could overflow. One revolution takes one cycle per tag,
so with ``GFR_TICK_CYCLES`` at least the tag count (512 in the large build) the hand passes each
tag at least once a tick. An expiry already shown to the checker is withdrawn when an arm request
rewrites its tag's deadline, so a swept tag's old deadline never acts on the tag's next read.

Reconfiguration and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit holds the function (``func_hold``), so the splitter picks none of its streams, and waits
until the splitter's busy flag for the function is low. It then copies the whole shadow bank in
one cycle and drops the hold. Under a hold at most 12 reads of the function are still to leave (8
in the cut queue and the stages ahead of it, one collecting, two ready and one in the output
register). With NP credit, free blocks and a ready controller each leaves at most 17 cycles after
the one ahead, so the flag falls within about 220 cycles. Reissues are not held, because they
send a recorded read and use no shadowed setting.

Enable, requester ID and stream function are not shadowed and pass straight through. A stream's
live enable is also masked while it owes a null beat (``stream_closing``), so its new descriptors
are dropped with cause 6 and cannot overtake the null beat. Counters are kept as two 16-bit
halves, and a counter read takes three cycles.

Arrays
------

The RAM wrappers choose, at elaboration, the macro that covers the array with the least area plus
a fixed charge per tile, and tile it in rows and columns. An array of 4,096 bits or less is built
from flops inside the wrapper. Each 1R1W array is written and read at most once a cycle, and a
read of the word being written returns the old word, which is why the checker, the scoreboard and
the egress forward. The scoreboard's progress array, which takes two reads and two writes a cycle,
is built from such arrays and a live-value table, as described under `Combining scoreboard`_.

===========================  ==========  =========================  =========  ========================
Array                        Large       Large as built             Small      Small as built
===========================  ==========  =========================  =========  ========================
Buffer lane (single port)    256 x 256   1 ``fakeram7_256x256``     256 x 256  1 ``fakeram7_256x256``
Descriptor queue             256 x 96    4 ``fakeregfile_128x64``   64 x 96    2 ``fakeregfile_64x64``
Descriptor store             256 x 96    4 ``fakeregfile_128x64``   64 x 96    2 ``fakeregfile_64x64``
Request record               512 x 103   8 ``fakeregfile_128x64``   128 x 103  2 ``fakeregfile_128x64``
Issue map, reissue map       512 x 9     4 ``fakeregfile_128x64``   128 x 7    flops
Completion context           512 x 33    4 ``fakeregfile_128x64``   128 x 29   flops
Event context                512 x 20    4 ``fakeregfile_128x64``   128 x 14   flops
Cancel function bank         32 x 4      flops                      8 x 2      flops
Checker progress             512 x 13    4 ``fakeregfile_128x64``   128 x 13   flops
Writer block map             512 x 145   12 ``fakeregfile_128x64``  128 x 115  2 ``fakeregfile_128x64``
Scoreboard length, per lane  512 x 13    4 ``fakeregfile_128x64``   128 x 13   flops
Scoreboard progress          512 x 14    16 ``fakeregfile_128x64``  128 x 14   flops
Link                         512 x 22    4 ``fakeregfile_128x64``   128 x 18   flops
Egress slot info             512 x 202   16 ``fakeregfile_128x64``  128 x 168  3 ``fakeregfile_128x64``
Egress outcome, per lane     512 x 17    4 ``fakeregfile_128x64``   128 x 17   flops
Egress residue               64 x 1,155  19 ``fakeregfile_64x64``   16 x 291   7 ``fakeregfile_32x46``
Active, quarantine deadline  512 x 17    4 ``fakeregfile_128x64``   128 x 17   flops
===========================  ==========  =========================  =========  ========================

Sizes are depth x width in bits. There is one buffer lane array per 32-byte lane and bank (4 x 4
in the large build, 1 x 4 in the small). The descriptor store has four entries per stream. The
issue and reissue maps and the two deadline tables are two arrays each, built alike, and the
cancel function is 16 banks, one for each member place of the checker's pick groups. The
scoreboard length has one copy for each report lane, and the scoreboard progress has four copies of
4 macros each, inside its ``gfr_ram_2r2w`` wrapper. The large build thus holds 143 macros: 16
``fakeram7_256x256``, 108 ``fakeregfile_128x64`` and 19 ``fakeregfile_64x64``. The small build
holds 22: 4 ``fakeram7_256x256``, 7 ``fakeregfile_128x64``, 4 ``fakeregfile_64x64`` and 7
``fakeregfile_32x46``. These totals follow from the wrappers' choice, and the last run of
``make synth`` reports the same 143 macros for the large build.

State that is read by index from many places in one cycle is in flops in both builds: tag state bits
with each tag's function and stream, owners and map bits per slot, free bitmaps and prefetch queues,
block owners, the fresh, done, early, pending flush and live-value bits per slot, the checker's
pending cancel bits, the splitter's pre-cut descriptors, the poison bits of each bank (256 rows x 4
lanes in the large build), the wheel's armed and quarantine bits, the release windows and credits,
and the counters (17 banks of 16 events of 32 bits in the large build).

Buffer bank policy
------------------

A buffer beat address is ``{block, beat in block}`` and the bank is its low bits (two in the
large and small builds, one in the formal build). Each bank performs one access a cycle.

A read of h host beats holds n = ceil(h / beats per block) blocks, listed in its block row. Its
host beat v is placed at position p = v + s of the row, that is at beat (p mod beats per block) of
entry (p div beats per block) of the row. The start beat s is chosen once, when the splitter pops
the read from its ready queue, and travels in the ``place`` field of the issue broadcast. The
writer and the egress keep it beside their copies of the block row, and a reissue, which keeps its
slot and blocks, keeps it too. Byte lanes do not move, so only the beat address of each write and
each bank read changes.

The start beat is taken from the slack of the read, n x beats per block - h, which is less than
one block:

- m is the largest 2^k - 1 not above the slack, a priority mask of at most three bits.
- x is the first block number shifted right by log2(banks) - log2(beats per block) when that is
  positive (by one bit in the large build), so that it does not repeat the block's own bank bits.
- r is the low bits of a 16-bit LFSR in ``gfr_split_issue`` that steps every cycle.
- s = m AND (x XOR r). A read without slack, and a flush read, has s = 0.

Since s never exceeds the slack, the last host beat sits at position h - 1 + s, inside the read's
own blocks, and no read takes an extra block. A one-beat read of the large build has a slack of one
beat and lands on any of the four banks, and one of the small build has a slack of seven beats and
does the same. Without the start beat every one-beat read sits at beat 0 of its block, on banks 0
and 2 in the large build and bank 0 in the small one. The LFSR term is needed because the free-block
queue is refilled in egress order, so the block numbers that one stream receives repeat with the
stream pattern.

=======================  ====================================================
Parameter                Value
=======================  ====================================================
Write queue depth        3 entries (``DEPTH``)
Age limit                8 cycles (``WAIT_LIMIT``)
Read latency             data and poison 2 cycles after the grant
Write completion         ``bwr_done`` the cycle after the write is performed
=======================  ====================================================

An egress read wins the bank whenever the queue can wait. The bank is busy, and the head write is
performed whatever the egress asks, in two cases:

- The queue holds at least two writes (the mark, ``DEPTH - 1``) and a write arrives in the same
  cycle, or the queue holds more than two.
- A queued write would otherwise pass the age limit. Each entry counts its age from its push, and
  entry i, which needs i + 1 writes to leave, is urgent once its age plus i reaches 8.

Both are decided one cycle ahead from the queue's next count and ages, so ``brd_busy`` leaves a
register and no push of the current cycle reaches the egress read request. The writes of the next
cycle come from the writer's rotate stage, which shows them on ``bwr_next_valid`` and
``bwr_next_bank`` as it loads them into its output register, and ``a_next_write`` in ``gfr_buffer``
checks that the writes that arrive are the ones shown. When the bank is not busy and the egress
does not ask for it, the head write is performed, or, with the queue empty, a lone push of the same
cycle is written straight to the macros. Two pushes into one bank in one cycle are both queued.
``bwr_done`` is registered, one cycle after the write. For a push that is written at once, the
cycle it would have spent in the queue pays for that register, so an idle bank reports the write in
the cycle after the push, as a bank with a combinational done would. A write that waits in the
queue behind a read is reported one cycle after it is performed.

Every write is therefore performed within 8 cycles of entering the queue, which keeps the writer's
report queue bounded. The egress takes its tokens on ``brd_busy``, because a bank grants every read
while it is not busy, and ``brd_gnt`` is only checked against it. The path from the bank
registers through the egress read request to the macros then lies in two units only, and the
writer sees no combinational path from the egress. The only path from the writer into a bank ends
at the busy register, from the rotate stage's write banks through a compare with the bank
number.

A queue of two lets reads win while no write arrives because of the release order. A stream keeps
its turn across its done reads, so a run of its one-beat reads can make the egress read one bank in
three consecutive cycles while the completions of other reads write that bank. Each job in the
egress queue then belongs to the same stream, so none may take the cycle of a refused read. A bank
that went busy at two queued writes refused the third read of such a run even with no write
arriving, and the output lost the cycle. The two report lanes made such runs more frequent, because
reads became done sooner after their completions, so more of a stream's reads were done when its
turn came. The queue still never holds more than two writes from the writer, so a read finished
while the output is quiet waits for no more writes than before. ``unit_bank_run`` checks the rule
on runs of three to seven reads.

The queue bound follows from the writer. Its two writes of one cycle are the beat and the spill
of one completion, at positions p and p + 1 of one read. The low bank bit is the low bit of the
beat in the block, which is the low bit of the position even when p + 1 starts the next block,
because a block holds an even number of beats. The two writes therefore differ in the low bank bit,
and a bank receives at most one write a cycle. A queue at the mark performs its head write in
every cycle that brings a write, so the count never rises above two. The third entry is needed by
the weaker rule that the bank proof assumes, at most one write more than there are cycles over any
run. Under it the count can reach three only in a cycle that brings two writes, and it falls again
in the next cycle that brings none. ``a_no_overflow`` and ``a_bound`` in ``gfr_bank`` check the bound of three,
``a_write_age`` checks the age limit, ``a_writes_split`` and ``a_pair_positions``
in ``gfr_buf_writer`` check the bank rule, and ``a_beat_position`` and ``a_spill_position`` check
each write address against its position. The same argument puts host beats 0 and 1 of an egress
pair read in different banks. With s > 0 they can sit in different blocks (host beats 0 and 1 of a
256-byte read at offset 64 with s = 1 in the large build), so the egress takes the block of each
position separately and asserts every bank read address against it.

The egress never reads a beat with a queued write, because it reads a read only after ``done``,
and a completion is reported only after all its writes have been performed.

Budgets
-------

Latency
~~~~~~~

The table follows the finishing completion of a read at its stream's head, one beat long, with
credit available and no other grant in the egress. Cycle 0 is the cycle in which its last beat is
accepted. These cycle counts are derived from the RTL.

=====  ==================  ==============================================================
Cycle  Unit                Step
=====  ==================  ==============================================================
0      Checker             Beat accepted, context and progress read
1      Checker             Check stage
2      Checker, writer     ``cw``, ``early`` and the disarm leave, block row read, DW rotation
3      Writer              Lane rotation, carry merge, addresses, report entry closed
4      Buffer              Write enters the bank queue
5      Buffer, writer      Write performed, report released on a report lane
6      Scoreboard          Length and progress read on that lane
7      Scoreboard          Score stage of that lane
8      Release sequencer   ``done`` arrives on that lane and is registered
9      Release sequencer   The candidate (loaded in cycle 5) is granted
10     Egress              Grant taken, slot info and outcome read
11     Egress              Job built
12     Egress, buffer      Token taken, bank read granted
13     Egress              Mask stage, residue read
14     Egress              Bank data, mix, mixed beat registered
15     Egress              Queue bypassed, coarse and fine rotation into the output register
16     Egress              First beat valid on ``m_axis_tvalid``
=====  ==================  ==============================================================

The first beat therefore leaves 16 cycles after the last completion beat, which meets the 16-cycle
target with no slack. A descriptor whose first read holds only its first host beat, at an offset,
and finishes after the read that follows it, gives the same count. The two reads are granted in
cycles 9 and 10, the first leaves its lag token in its lookup cycle (11), and the second takes its
host beat 0 in its own lookup cycle (12). The release sequencer registers ``done`` and the credit
returns before its pick because the path from ``done`` through the pick missed the clock, and that
register costs the cycle of slack. A longer finishing completion gives the same count, because its
spill is written with its last beat. Without the early notice the stream would enter the candidate
pick only after ``done``, three cycles later. Under load the first beat can also wait for bank reads
ahead of the write (up to 8 cycles) and for deficit round-robin.

The measured figures agree. ``make tb_latency_large`` and ``make tb_latency_small`` each find
16 cycles for a descriptor that starts on a beat, one that starts 0x13 bytes into a beat and one
that starts off a DW boundary. With 150 descriptors loading the other streams they report a mean
of 16.9 cycles (worst 20) on the large build and 28.2 cycles (worst 36) on the small build, for
which there is no target.

Sweeps and runs of completions add nothing to this count. Event items take only report slots that no
completion uses, apart from a forced item after 8 cycles of completion beats, and two reports leave
the writer a cycle, so the report queue drains faster than completions arrive, also after bank reads
have held up some of its reports (see the checker's event path and the buffer writer). ``make
tb_sweep_latency_large`` finds 16 cycles for every probe read of another stream, with no sweep,
during abort sweeps of 256 reads (193 probes) and during function resets of 64 reads. The abort
sweeps are over within 296 to 306 cycles of the halt interrupt. ``make tb_sweep_latency_small``
finds 16 cycles in the same three cases, with abort sweeps of 64 reads over within 86 to 101 cycles.

With a one-beat completion accepted in every cycle of its windows, ``make tb_sweep_saturated_large``
finds every probe read within 16 cycles (8 probes) and abort sweeps of 128 to 136 reads over within
1,290 cycles of the halt, against the test's bound of 1,340 cycles. ``RESET_DONE`` of a function
with 64 reads outstanding rises 85 cycles after the register write, and the expired read is reissued
within its bound of two late ticks and 64 cycles of pipeline. ``make tb_sweep_saturated_small``
finds the probes within 16 cycles (12 probes), abort sweeps of 16 to 24 reads over within 285 cycles
(bound 304), ``RESET_DONE`` after 85 cycles and the reissue within its bound.

Throughput
~~~~~~~~~~

The throughput target is on the large build, with 512-byte MRRS and 128-byte completions that are
one bus beat each. At 0.85 completion beats a cycle that is 0.85 completions and 0.21 reads of 512
bytes a cycle, and an aligned 512-byte read takes b = 2 blocks. The capacities below are derived
from the RTL.

===============================  ===============================  ===========================
Resource                         Capacity a cycle                 Use at the target
===============================  ===============================  ===========================
Completion input (checker)       1 beat                           0.85 beats
Read pick (splitter)             1 read, 1 / 2 from one stream    0.21 reads
Read issue (block collector)     1 / b reads, b blocks a read     0.21 reads against 0.5
Block allocation                 1 block                          about 0.43 blocks
Checker progress                 1 read, 1 write                  0.85 reads, 0.85 writes
Completion context               1 read, 1 write                  0.85 reads, 0.21 writes
Writer block map                 1 read, 1 write                  0.85 reads, 0.21 writes
Scoreboard length                2 reads, 1 write                 0.85 reads, 0.21 writes
Scoreboard progress              2 reads, 2 writes                0.85 reads, 0.85 writes
Buffer writes                    2 from the writer, 1 per bank    0.85 over 4 banks
Buffer reads                     1 per bank                       0.84 over 4 banks
Grants                           1                                0.21, one grant a read
Output beats                     1                                0.84
===============================  ===============================  ===========================

The splitter picks one read a cycle across streams, from any mix of functions, and a stream is not
picked in the cycle after its own pick, so one stream issues at most one read every two cycles.
Reads of b blocks are further limited to one every b cycles by the collector.
``make unit_splitter`` measures the issue rate across streams, from one stream, with every stream
on one function and with one-read descriptors, each against its target. The release sequencer
grants one read a cycle to a single stream whose reads are done, however long its list, which
``make unit_release`` checks with done one-beat reads of one stream.

``make tb_throughput_large`` measures 0.8497 full output beats a cycle over 200,000 cycles under
the conditions of the target, after 30,000 cycles of warm-up.

With every stream on one function and every read one output beat long (MRRS 128 and 4 KiB
descriptors on the large build, 32-byte descriptors on the small one), each output beat costs one
write and one read of a bank, and the start beat spreads these over the four banks. Completions
return after 40 to 80 cycles. The target is one read a cycle, and the test passes at 0.99.

=====================================  ====================  ====================
Figure (per cycle)                     Large                 Small
=====================================  ====================  ====================
Read requests                          1.0000                0.9980
Output beats                           0.9992                0.9975
Egress waits on a busy bank            0.0008                0.0024
Second job taken past a busy bank      0.0019                0.0007
Egress idle                            0                     0.0001
Reads in flight, mean                  104                   107
=====================================  ====================  ====================

The rates come from ``make tb_split_rate_func_large`` and ``make tb_split_rate_func_small`` over
20,000 cycles. The other rows are the probe counts of the same runs with ``+perf=500``, over the
19,500 cycles between the probe lines inside the window. Every lost output cycle is a cycle in
which the bank of the head's beat held two writes and received a third, while no one-beat job of
another stream was queued behind the head with its own bank free. No read was refused for the age
limit.

Function reset
--------------

A write of 1 to ``FN_CTRL.RESET`` clears the enable of the function and of each of its streams in
the cycle of the write, and ``gfr_regs`` keeps them clear while the reset is busy. One cycle later
``gfr_reconfig`` starts the function's reset, which runs through the steps below. Several
functions can be in reset at once. The reset event and the free are each granted to one function
a cycle, lowest index first, and since each function asks once per reset, the fixed priority
cannot starve any of them.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Step
     - Leaves when
     - Work
   * - Reset event
     - The event is granted
     - ``func_quiesce`` rises. ``reset_evt`` goes to the checker, which takes the doom of the
       function's tags in the next cycle and sends a fence later
   * - Fence
     - The writer reports ``fence_done`` for the function
     - Every report older than the fence has reached the scoreboard
   * - Splitter drain
     - No read of the function is in the splitter outside its cut queue
       (``issue_func_busy`` low)
     - Reads of the function past the cut queue and short of the request skid leave as flush
       broadcasts. A read already in the skid is sent and was doomed at issue. A read that is
       collecting blocks stops collecting. Reads in the cut queue are cancelled at its head and are
       not waited for
   * - Egress drain
     - ``eg_func_busy`` of the function is low, and the release sequencer's two-entry grant queue
       holds no grant of it (``grant_func_queued``)
     - Beats already granted to the function's streams leave. A grant made just before the
       quiesce can wait in the grant queue while the egress is stalled, and the egress counts it
       only once it takes it
   * - Drain
     - Four cycles have passed and the checker's ``sweep_busy`` of the function is low
     - The last ``eg_done`` reaches the tag manager's slot return, and the doomed tags are
       quarantined
   * - Free
     - The free is granted
     - ``func_free`` goes to every unit that keeps state per function
   * - Report
     - After one cycle
     - ``reset_done`` raises ``RESET_DONE``, and reset busy drops

The drain step waits four cycles because the egress busy count does not see the path from the
function's last ``eg_done`` to the tag manager's slot return. It also waits for the sweep, so that
the free never meets a tag still on its way to quarantine.

From the quiesce to the report the function is quiesced. The intake drops its descriptors with cause
7, each with its slot return. The splitter drops the descriptors its streams hold and picks none of
them. A read of the function at the head of the cut queue is cancelled, a read in the collector
stops taking blocks, and a read that reaches the output register, or waits there for NP credit or skid room, leaves as
a converted cut, and a reissue loaded in the first cycle of the reset leaves as a dead reissue. Its tag needs no quarantine,
because no request carried it, and the free step returns its tag, slot and blocks. The collector must not wait
for blocks here, because the function's own blocks come back only at the free step, and until then
the blocks it lacks can come only from other functions' reads leaving the output. For the same
reason the reset does not wait for the function's reads in the cut queue, which can sit behind
another function's read that waits for blocks. These reads hold no tag, slot or block. The splitter
counts each function's reads in the queue, and at the free step it keeps that count as reads to
drop, so they are cancelled at the head even after the reset has ended and the function is enabled
again. Reads of the function queued later are behind them. A queued reissue is dropped at its tag
step. The release sequencer grants none of the function's streams. In the checker the reset doom marks
every active tag of the function that has not received all its bytes, and every read of the
function issued later, so their completions are discarded and counted late, and the sweep
quarantines them one a cycle without an end item. The doom reaches the tag table four cycles after
the reset starts when no other function's reset event is granted ahead of it. The splitter can
hold a read of the function for hundreds of cycles, because a read in its ready queue reaches the
output register only after the read ahead of it has been sent, and that one can wait for NP credit,
so the doom must not wait for the splitter. These
reads raise no timeout and leave no data.

At the free step each unit clears what it keeps for the function:

=======================  ==========================================================================
Unit                     Work at ``func_free``
=======================  ==========================================================================
Intake                   Discards the queued descriptors of the function's streams, each owing a
                         slot return, sent one a cycle
Splitter                 Drops the descriptors its streams hold and clears their flush counts,
                         and marks the function's reads still in the cut queue for dropping
Tag manager              Returns every slot the function owns and every tag still charged to it
Block allocator          Returns every block the function owns and clears its counts
Checker                  Frees the function's tags that are active and not quarantined
Release sequencer        Drops the lists, counts and current turn of its streams, keeps their
                         credits, and owes a null beat to each of them whose ``stream_open`` is set
Reconfiguration          Ends the halts of the function's streams
=======================  ==========================================================================

The null beat is granted as described under `Release sequencer`_ and sent as described under
`Egress packer`_. ``RESET_DONE`` does not wait for it. Until it has left, the stream's live enable
stays clear.

Stream abort
------------

An abort starts in the checker's event stage, from the expiry of a read whose stream has the abort
policy or of a read that was already reissued. In that cycle the checker quarantines the expired
tag, sends a ``CW_END`` item with the abort code for its slot and counts ``READ_TIMEOUT`` and
``STREAM_ABORT``. The checker's own halt bit for the stream is set at once. In the next cycle every
other active tag of the stream that has not received all its bytes is doomed with the abort kind,
as described under `Completion checker`_, and ``abort_valid`` sets the stream's halt in
``gfr_reconfig`` and the function's ``HALTED`` interrupt in ``gfr_irq``.

Each read of the stream then ends as follows, depending on where it is at the abort:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Read
     - How it ends
   * - Issued, all bytes received
     - Unmarked, as usual
   * - Issued, bytes still expected
     - Doomed. Its completions are discarded and counted late. The sweep quarantines its tag and
       sends a ``CW_END`` item with the abort code
   * - Reissue queued before its tag step
     - Dropped at the tag step and handed to the checker on ``ri_cancel``, which sends a
       ``CW_END`` item with the abort code
   * - Reissue that holds its new tag, or a read already in the request skid
     - Sent, and doomed at issue by the checker's halt bit, then ends as a doomed read
   * - Cut and not yet in the request skid
     - Converted cut. It is broadcast with ``flush`` set, its tag is marked as having all its
       bytes, and the scoreboard makes it done with the abort code at offset 0
   * - Descriptor held by the splitter or queued, or accepted later
     - Cut into flush reads while the stream is halted

An end item reaches the scoreboard as an end report, which ends the read at the bytes it has
received. The release sequencer grants aborted and flush reads as usual, because they come done.
``slot_free`` then leaves ``free_tag`` low for a read done with the abort code that is not a flush
read, because its tag is quarantined, and for a flush read without a tag.

While the stream is halted its descriptors are cut at the function's MRRS into flush reads. A
flush read takes a slot only, sends no request and is done at once with the abort code at offset
0, so the egress emits its bytes as zeros marked abort, with TLAST at the descriptor's end, against
consumer credits as usual. A stream is given a new flush read only while fewer than two of its
flush reads are held, so a stalled consumer holds at most two slots with flush reads picked after
the halt.

A write to ``HALT_CLEAR`` of a halted stream leaves a waiting clear, which takes effect in the
first cycle in which the stream has no read in its list that is not a flush read
(``stream_reads_left`` low), no read or reissue in the splitter (``split_stream_busy`` low) and no
descriptor in its queue. Descriptors that the splitter already holds are not part of the check.
An abort in the same cycle wins and cancels the waiting clear. A clear written for a stream that is
not halted is dropped. The free step of a function reset ends the halts of its streams at once.

Known limits
------------

A quota shrink under full load returns the function's buffer later than the target of 1,000
cycles (``make tb_quota_shrink_large tb_quota_shrink_small``, listed in ``dv/known_failures.txt``),
and the README gives the measured figures under Measured results. The reads in flight when the
commit is written still need a round trip and their share of the link.

One-beat reads are bounded by blocks, not banks, when the round trip is long. Such a read holds
a 256-byte block from its issue until the egress has read it, so with a round trip of 300 to 900
cycles the 512 blocks of the large build carry no more than about 512 / 600 = 0.85 one-beat reads a
cycle, whatever the placement. The one-beat figures under `Throughput`_ are measured with a round
trip of 40 to 80 cycles, and no test measures one-beat reads at the longer round trip.
