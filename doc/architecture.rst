Guardafui-ROB architecture
==========================

Guardafui-ROB is built as a chain of pipelined units that pass one-cycle messages. A read is cut
and reserved by the splitter, checked by the completion checker, written into a banked buffer by
the buffer writer, counted by the scoreboard and released in stream order by the release
sequencer and the egress packer. Every table that two units would otherwise share is split by
owner or duplicated, so no array needs more than one read and one write port. This document
describes the design as it stands in ``rtl/``. What you see at the ports and registers is
specified in the Guardafui-ROB interface specification, and the synthesis results are in
Synthesis and timing.

Units
-----

Arrays marked RAM sit in a ``gfr_ram_1r1w`` or ``gfr_ram_sp`` wrapper and map to macros in the
large build. Their sizes and tiling are listed under `Arrays`_.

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
   * - ``gfr_req_splitter``, ``gfr_split_cut``, ``gfr_split_issue``
     - Picks a stream, cuts its next read, reserves slot, tag, blocks and NP credit, sends
       requests and reissues
     - Cut progress per stream, in-flight reservations, NP count, reissue bits (flops)
     - Descriptor store, request record (RAM)
   * - ``gfr_tag_mgr``, ``gfr_buf_alloc``
     - Tag, slot and block pools, tag reserve, counts per function and stream
     - Free bitmaps, prefetch queues, charge bit per tag, owner per tag and block (flops)
     - Issue map, reissue map (RAM)
   * - ``gfr_cpl_check``, ``gfr_check_tags``, ``gfr_check_events``
     - Checks completions and applies expiry, quarantine and reset events to tag state
     - Tag state bits and forwarding registers (flops)
     - Completion context, event context, progress (RAM)
   * - ``gfr_buf_writer``
     - Rotates data to host lanes, writes banks, reports each completion once written
     - Carry, report queue, write tracking per bank (flops)
     - Block map copy (RAM)
   * - ``gfr_buffer``, ``gfr_bank``
     - Write queue, arbiter and one macro per 32-byte lane in each bank
     - Write queues, poison bit per row and lane (flops)
     - Buffer lanes (RAM)
   * - ``gfr_scoreboard``
     - Counts bytes still expected per read, sends ``done``
     - Fresh bit per slot, forwarding registers, flush queue (flops)
     - Read length, progress (RAM)
   * - ``gfr_release_seq``, ``gfr_release_list``
     - Keeps each stream's reads in order, counts credits, grants by deficit round-robin, sends
       null beats, frees slots and tags
     - Four-entry window, tails, counts, credits and owed null beat per stream, done, early, flush,
       tag and abort bit per slot (flops)
     - Link (RAM)
   * - ``gfr_egress``, ``gfr_egress_pack``
     - Reads granted beats, aligns them to the descriptor, marks errors, emits, frees reads
     - Next host beat per stream, job and output queues, busy count per function (flops)
     - Slot info with its own block map, read outcome, residue (RAM)
   * - ``gfr_timeout``
     - Microsecond time base and a timer wheel over every tag
     - Armed and quarantine bits, hand, expiry queue (flops)
     - Active and quarantine deadlines (RAM)
   * - ``gfr_reconfig``
     - Commits shadow settings, sequences function resets, holds stream halts
     - Live settings, reset state per function, halt bits (flops)
     - None
   * - ``gfr_regs``, ``gfr_stats``, ``gfr_irq``
     - Registers, event counters, interrupts
     - Registers, 32-bit counters, status bits (flops)
     - None

``gfr_top`` holds the instances, the reset synchronizer and the register that ANDs every unit's
``init_done``. The library in ``rtl/lib`` holds the show-ahead flop FIFO ``gfr_fifo``, the
round-robin arbiter ``gfr_rr_arb``, the two RAM wrappers and ``gfr_rst_sync``.
``gfr_free_pool`` and ``gfr_pick_tree`` are shared by several units.

How a read flows
----------------

#. The intake checks a descriptor and writes it into its stream's region of the queue RAM.
#. The splitter keeps each stream's next read already cut in flops. It picks one eligible stream
   a cycle, and four stages later the read, with its address, host beats and output beats, enters
   the cut queue.
#. At the queue head the read takes a slot and a tag, charges its blocks to its function and
   stream, collects them one a cycle and is sent while NP credit allows. The ``issue`` broadcast
   at the request handshake writes the per-read tables of the checker, writer, scoreboard,
   release sequencer, egress and timer wheel.
#. The checker reads the tag's context and progress on a completion's first beat and decides one
   cycle later, with the updates of the two previous cycles forwarded. The completion that
   finishes a read also sends the early notice and disarms the deadline.
#. The writer rotates each accepted beat by the lower address with bits 1:0 cleared, merges the
   carry of the previous beat, sends up to two lane-masked writes a cycle, and reports a
   completion's bytes once all its writes have been performed.
#. The scoreboard sends ``done`` when the read's remaining count reaches zero.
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
causes and either writes the queue RAM or drops and captures the descriptor. A pop moves the read
pointer at once and reads the RAM one cycle later, so the descriptor returns exactly two cycles
after the pop. ``s_desc_tready`` falls only for a stream whose count of accepted descriptors not
yet returned is at the queue depth. Slot returns owed by drops and discards are picked by a
two-level tree, one a cycle, in cycles without a pop.

Request splitter
~~~~~~~~~~~~~~~~

=========  ================================================================================
Stage      Work
=========  ================================================================================
Pick       Eligibility of every stream from flops (enabled, not quiescing, the pre-cut block
           count within the function's quota and the stream's limit, tag quota, slot, tag,
           NP credit, room in the cut queue), then a round-robin grant
P1         Advance the stream's cut to the next MRRS boundary, read the descriptor store,
           charge the in-flight reservation, pop the next descriptor after the last read
P2         Descriptor data arrives, offset of the read in its descriptor
P3         Add the offset to the low 21 address bits
P4         Carry into the high bits, host beats and output beats, push into the cut queue
           (8 entries)
=========  ================================================================================

``gfr_req_splitter`` holds the pick and P1, and ``gfr_split_cut`` holds P2 to P4 and the descriptor
store. A newly loaded descriptor, or a stream whose function's MRRS changed after its read was cut,
passes two more stages there that cut the first read to the next MRRS boundary. A function whose
read is in P1 is not eligible, so a function, and a single stream, is picked at most every other
cycle. A read's in-flight reservation is kept until one cycle after the pools have counted it, so
the quota check never counts a read twice or misses it. The headroom of each function and stream
reaches the pick from registers loaded with the next cycle's reservation counts, so it is exact,
and a quota, limit or MRRS changed in the last cycle holds its function or stream back for one
cycle.

In ``gfr_split_issue`` the head of the cut queue takes the slot and tag queue heads
(``alloc_valid``), charges its blocks (``charge_valid``) and writes its request record (address,
length, timeout, stream, function) in one cycle. One collector then takes one block a cycle. It
takes the last block only when the two-entry ready queue has room, so the next read starts in the
same cycle and a read of b blocks holds the collector for b cycles. The output register prefers a
reissue over the ready queue and sends while ``np_credit_limit - consumed``, with the limit
registered one cycle, is between 1 and 128 modulo 256. Reissues are kept as one pending bit per
slot, picked by a two-level tree, and take four steps: read the record, take any free tag
(``realloc_valid``), wait for the output register, send. A reissue whose function is in reset is
dropped at the tag step.

Tag manager and block allocator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tags, slots and blocks each sit in a ``gfr_free_pool``. It holds a free bitmap, a first-level
summary per group of 16 entries registered every cycle, and a second-level pick that skips the
group picked in the previous cycle, whose summary is one pick stale. The pick adds one entry a
cycle to a four-entry prefetch queue, and takes come from the queue head, so no take waits on a
search. The tag pool has a second head for reissues. Normal issue needs more than max(2, tags /
64) free tags and two queued, and a reissue needs one queued tag.

A freed slot's tag is found through the slot-to-tag maps. The issue map is written at allocation
and the reissue map at reallocation, and a bit per slot says which holds the current tag. Both are
read in the cycle of ``slot_free``. The tag goes to the checker as ``tag_release`` one cycle later
and back to the pool one cycle after that. Quarantine, quarantine end and function free are
registered on entry and keep their order. Tag counts per function follow a charge bit and an owner
per tag.

The block allocator registers charges and frees on entry with their count updates decoded. A
finished read's row returns its blocks in one cycle, and a function free returns every block the
function owns in one cycle. A function free clears the counts before a charge of the same cycle.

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

The tag RAMs' read data is used in the check stage without a register. Same-tag forwarding covers
the two updates that the RAM read cannot see: the write register, which holds the update of the
completion checked one cycle earlier, and the past register, which holds the one before. Both
matches are found in the input stage by comparing tag indices. The fresh bit, set at issue and
cleared by the first accepted completion, selects the read length instead of the RAM value, so
issue never writes the progress RAM. Tag state (active, quarantined, fresh, all bytes received,
doomed by a function reset) is in flops and is updated in the order completion, timer event,
function reset, release, issue.

Timer and function-reset events enter their own input stage in ``gfr_check_events``, which reads
the event context (slot, function, stream, reissued) when the event is taken. A waiting function
reset goes first and holds ``tmo_ready`` low for that cycle, so ``tmo_ready`` is low for at most
one cycle per function in a row. Events are decided alongside the check stage and see a completion
of that cycle for the same tag first. Their outcomes leave one cycle after the event stage, beside
that cycle's completion items: the writer item of an event (``CW_RESET`` or ``CW_FENCE``) goes on
its own port, ``cwe``, and in one cycle the ``cw`` item is older than the ``cwe`` item, so an
event never waits for a free completion cycle and still follows the data of earlier completions.
When a quarantine and a completion's disarm want the deadline port in the same cycle, the
quarantine wins. The read's deadline then expires later and the checker drops that expiry,
because the tag has all its bytes.

Buffer writer
~~~~~~~~~~~~~

=========  ================================================================================
Stage      Work
=========  ================================================================================
Input      Read the block row on the first beat, rotate by the DW offset inside a 32-byte
           lane
S1         Rotate by whole lanes, merge the previous beat's carry below the rotation point,
           work out addresses and lane masks of the beat and of its spill
Output     Register up to two writes on ``bwr[0..1]``
=========  ================================================================================

The spill is written only with a completion's last beat. Each write is recorded with the id of
its report entry in a four-entry tracking queue of its bank. The report queue holds 64 entries in
checker order, and takes the ``cw`` item and the ``cwe`` event item of one cycle, the event
behind. Its head leaves as ``rpt`` when it is closed and no bank still holds a write of it,
counting a write performed in the same cycle. When the entry behind the head is an event report
(a reset or a fence), it leaves in the same cycle on the event lane ``rpte``, which is younger
than ``rpt``. At most one fence leaves a cycle. The queue then never holds more than a
completion's beats plus 21 entries, which is 22 with one-beat completions.

Combining scoreboard
~~~~~~~~~~~~~~~~~~~~

A report reads the length and progress RAMs. One cycle later the score stage applies it and loads
the ``done`` register. Same-slot forwarding has the checker's shape, from the write register and
the past register. The fresh bit selects the read length, so progress is written only by reports
and length only by issue. An end report (UR or CA) makes the read done with an error offset of its length minus the bytes
still expected. A reset report arrives on the event lane, touches no RAM and marks the slot fresh
again after the update of the ``rpt`` report of its cycle, so the fresh bit hides every older
update still in the forwarding registers or the RAM. Flush reads wait in an
eight-entry queue for a cycle without a scored ``done``.

Release sequencer
~~~~~~~~~~~~~~~~~

``gfr_release_list`` keeps each stream's four oldest reads in a ring of flops, with their
remaining output beats and their done and early bits. While a stream's list fits in its ring, an
issued read goes straight into it. Later reads wait in the link RAM, and each link, written at the
slot of the read before the tail, names the read two places after that slot. When the head leaves
a full ring and reads wait in the RAM, the read that is to land in the freed ring slot is fetched
through the link of the read two places ahead of the head, which is in the ring or on the fetch
return of that cycle. The fetch is registered once before the RAM and lands three cycles after the
head left, before the ring drains, so a stream whose reads are done is granted one read a cycle
however long its list is. A per-stream count of reads that are not flush reads drives
``stream_reads_left``.

``gfr_release_seq`` holds the arbiter below, the credits and the null beats.

===========  ==============================================================================
Stage        Work
===========  ==============================================================================
Group pick   Per group of eight streams, a registered round-robin pick among streams whose
             head is done, or else among those whose head has an early notice
Candidate    Round-robin pick among the groups, done first, into the candidate register
             with its quantum (function weight times 4 beats)
Grant        Serve the current stream while its deficit lasts and its head is done, or else
             the candidate. Grant the smallest of credits, deficit and the head's remaining
             beats (zero for a read that completes no beat), register ``grant``
===========  ==============================================================================

Credits are taken at grant. Unused deficit is dropped when a stream's turn ends, so every turn
starts from one quantum. When the current stream has spent its deficit and is still ready, it
starts a new quantum in place if no candidate is ready, so a lone stream never waits for the
candidate pipeline. A stream of a function under reset is not granted. A halted stream is granted
as usual, because its reads come done with the abort code.

The function free drops the lists, counts and current turn of the function's streams and keeps
their credits. Each of them whose ``stream_open`` is set then owes a null beat, shown on
``stream_closing``. Such a stream offers its null beat to the arbiter instead of a read, as a done
one-beat read that needs one credit and neither the function's enable nor a deficit. It is granted
with ``close`` set, takes one credit and is not a turn. A stream without credit is not ready, so
it holds back no other stream.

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
Lookup     Build the job (host beats to read, received byte bound, lag and residue flags),
           push it into the job queue (4 entries)
Sequence   One token a cycle from the head job: a bank read of one host beat, of host beats
           0 and 1 together for an unaligned first read, or a residue flush at descriptor
           end. The token waits for its bank grants and for output room
Mask       Masks of received bytes, error parts below and above the descriptor offset,
           TKEEP and TLAST, read the stream's residue
Mix        Bank data arrives. Zero bytes not received, merge the residue above the offset
           with the new beat below it, work out the error code, rotate by whole 8-byte
           groups, push into the output queue (4 entries), write the new residue
Output     Rotate by the remaining 0 to 7 bytes into the output register
=========  ================================================================================

``gfr_egress`` holds the take, lookup and sequence stages, and ``gfr_egress_pack`` the mask, mix
and output stages with the residue RAM. Residue forwarding covers a grant that follows one of the
same stream. The residue RAM is read in the mask stage, one cycle ahead of the mix, and misses a
residue written by the mix stage in that cycle, so a live register keeps the last residue written
with its stream and replaces the RAM data on a match. ``eg_done`` leaves three cycles after the
token that ends the read, when every bank read of the read has been granted.

Timer wheel
~~~~~~~~~~~

A prescaler counts ``tick_cycles`` per microsecond into a 17-bit ``now``. Arm requests are
registered with ``now``, and one cycle later the deadline ``now + timeout + 1`` is written into the
active or the quarantine deadline RAM. The hand reads one tag a cycle from both RAMs and, one cycle
later, finds the tag expired when it is armed and ``now - deadline`` modulo 2^17 is below 2^16. An
entry with a request to it in either cycle is skipped on that pass. Expiries wait in a three-entry
queue, and the hand stops while that queue could overflow. One revolution takes one cycle per tag,
so with ``GFR_TICK_CYCLES`` at least the tag count (512 in the large build) the hand passes each
tag at least once a tick.

Reconfiguration and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit waits until the splitter holds no read of the function (none in P1, none cut and unsent,
no pending reissue) and then copies the whole shadow bank in one cycle. Counters are kept as two
16-bit halves, and a counter read takes three cycles.

Arrays
------

The RAM wrappers choose, at elaboration, the macro that covers the array with the least area plus
a fixed charge per tile, and tile it in rows and columns. An array of 4,096 bits or less is built
from flops inside the wrapper. Each 1R1W array is written and read at most once a cycle, and a
read of the word being written returns the old word, which is why the checker, the scoreboard and
the egress forward.

=============================  ==============  ==========================  ==========  =====================
Array                          Large           Large as built              Small       Small as built
=============================  ==============  ==========================  ==========  =====================
Buffer lane (single port)      256 x 256       1 ``fakeram7_256x256``      256 x 256   1 ``fakeram7_256x256``
Descriptor queue               256 x 94        4 ``fakeregfile_128x64``    64 x 94     2 ``fakeregfile_64x64``
Descriptor store               64 x 94         2 ``fakeregfile_64x64``     16 x 94     flops
Request record                 512 x 103       8 ``fakeregfile_128x64``    128 x 103   2 ``fakeregfile_128x64``
Issue map, reissue map         512 x 9         4 ``fakeregfile_128x64``    128 x 7     flops
Completion context             512 x 33        4 ``fakeregfile_128x64``    128 x 29    flops
Event context                  512 x 20        4 ``fakeregfile_128x64``    128 x 14    flops
Checker progress               512 x 13        4 ``fakeregfile_128x64``    128 x 13    flops
Writer block map               512 x 144       12 ``fakeregfile_128x64``   128 x 112   2 ``fakeregfile_128x64``
Scoreboard length              512 x 13        4 ``fakeregfile_128x64``    128 x 13    flops
Scoreboard progress            512 x 14        4 ``fakeregfile_128x64``    128 x 14    flops
Link                           512 x 22        4 ``fakeregfile_128x64``    128 x 18    flops
Egress slot info               512 x 195       16 ``fakeregfile_128x64``   128 x 159   3 ``fakeregfile_128x64``
Egress read outcome            512 x 17        4 ``fakeregfile_128x64``    128 x 17    flops
Egress residue                 64 x 1,027      17 ``fakeregfile_64x64``    16 x 259    6 ``fakeregfile_32x46``
Active, quarantine deadline    512 x 17        4 ``fakeregfile_128x64``    128 x 17    flops
=============================  ==============  ==========================  ==========  =====================

Sizes are depth x width in bits. There is one buffer lane array per 32-byte lane and bank (4 x 4
in the large build, 1 x 4 in the small). The issue and reissue maps and the two deadline tables
are two arrays each, built alike. The large build thus holds 16 ``fakeram7_256x256``, 84
``fakeregfile_128x64`` and 19 ``fakeregfile_64x64``, and the small build 4 ``fakeram7_256x256``,
7 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64`` and 6 ``fakeregfile_32x46``. These totals
agree with Synthesis and timing.

State that is read by index from many places in one cycle is in flops in both builds: tag state
bits and owners, free bitmaps and prefetch queues, block owners, the fresh, done and early bits per
slot, the poison bits of each bank (256 rows x 4 lanes in the large build), the wheel's armed and
quarantine bits, the release windows and credits, and the counters (17 banks of 16 events of 32
bits in the large build).

Buffer bank policy
------------------

A buffer beat address is ``{block, beat in block}`` and the bank is its low two bits. Each bank
performs one access a cycle.

=======================  ====================================================
Parameter                Value
=======================  ====================================================
Write queue depth        3 entries (``MARK + 1``)
High-water mark          2 queued writes (``MARK``)
Age limit                8 cycles (``WAIT_LIMIT``)
Read latency             data and poison 2 cycles after the grant
Write completion         ``bwr_done`` in the cycle the write is performed
=======================  ====================================================

The head write is performed when the queue holds at least ``MARK`` writes, when it has waited
``WAIT_LIMIT`` cycles behind reads, or when the egress does not ask for the bank. Otherwise the
egress read is granted. A queued write is therefore performed within 8 cycles, which keeps the
writer's report queue bounded.

The queue bound follows from the writer. Its two writes of one cycle are consecutive beats of one
read, which differ in the low bank bit, so a bank receives at most one write a cycle. At two or
more queued writes one write is performed every cycle, so the count never rises above two and
the third entry is spare. ``a_no_overflow`` and ``a_bound`` in ``gfr_bank`` check the bound of
three, and ``a_writes_split`` in ``gfr_buf_writer`` checks the bank rule.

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
5      Buffer, writer      Write performed, report released
6      Scoreboard          Length and progress read
7      Scoreboard          Score stage
8      Release sequencer   ``done`` arrives and is registered
9      Release sequencer   The candidate (loaded in cycle 5) is granted
10     Egress              Grant taken, slot info and outcome read
11     Egress              Job built
12     Egress, buffer      Token taken, bank read granted
13     Egress              Mask stage, residue read
14     Egress              Bank data, mix and coarse rotation
15     Egress              Fine rotation into the output register
16     Egress              First beat valid on ``m_axis_tvalid``
=====  ==================  ==============================================================

The first beat therefore leaves 16 cycles after the last completion beat, which meets the
16-cycle target with no slack. The release sequencer registers ``done`` and the credit returns
before its pick because the path from ``done`` through the pick missed the clock, and that
register costs the cycle of slack. A longer finishing completion gives the same count, because its spill is written
with its last beat. Without the early notice the stream would enter the group pick only after
``done``, three cycles later. Under load the first beat can also wait for bank reads ahead of the
write (up to 8 cycles) and for deficit round-robin.

The measured figures agree. ``make tb_latency_large`` and ``make tb_latency_small`` each find
16 cycles for a descriptor that starts on a beat, one that starts 0x13 bytes into a beat and one
that starts off a DW boundary. With 150 descriptors loading the other streams they report a mean
of 17.1 cycles (worst 20) on the large build and 27.6 cycles (worst 51) on the small build, for
which there is no target.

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
Read issue (block collector)     1 / b reads, b blocks a read     0.21 reads against 0.5
Block allocation                 1 block                          about 0.43 blocks
Checker progress                 1 read, 1 write                  0.85 reads, 0.85 writes
Completion context               1 read, 1 write                  0.85 reads, 0.21 writes
Writer block map                 1 read, 1 write                  0.85 reads, 0.21 writes
Scoreboard length, progress      1 read, 1 write each             0.85 reads, 0.21 and 0.85
                                                                  writes
Buffer writes                    2 from the writer, 1 per bank    0.85 over 4 banks
Buffer reads                     1 per bank                       0.84 over 4 banks
Grants                           1                                0.21, one grant a read
Output beats                     1                                0.84
===============================  ===============================  ===========================

Issue is also limited to one pick every other cycle per function. A single stream is granted up
to one read a cycle, which the release testbench measures with 96 done one-beat reads of one
stream (one grant a cycle on every build).

``make tb_throughput_large`` measures 0.8496 full output beats a cycle over 200,000 cycles under
the conditions of the target, after 30,000 cycles of warm-up.

Not built yet
-------------

Function reset and stream abort are not part of this release. Their ports are in place, and so is
much of the function reset. ``gfr_reconfig`` steps each function through quiesce, splitter drain,
reset event, fence, egress drain, free and report. While it runs, the intake drops the function's
descriptors with cause 7, the splitter cancels its cut reads and queued reissues, and the release
sequencer stops granting its streams. The reset event marks the function's tags that still expect
bytes as doomed, so their completions are discarded as late, and a fence passes through the
writer. The free step returns the function's blocks in one cycle, discards its queued descriptors
with their slot returns, drops its stream lists and deficits, and clears its tag charges and
halts, keeping credits. ``RESET_DONE`` is then raised, and enables are held clear while the reset
is busy. For a stream abort the checker quarantines the expired tag and halts the stream with the
``HALTED`` interrupt, the splitter cuts flush reads for the halted stream, and the scoreboard
marks them done with the abort code.

These parts are missing:

- A doomed tag is quarantined only when its own deadline expires, not within one revolution of
  the wheel.
- Slots and tags of the function's unreleased reads never return to their pools.
- The release sequencer grants the null beat, but the egress does not send it yet, and
  ``ERR_RESET`` is not used.
- Completions for an aborted stream's other tags are still accepted.
- An aborted read never gets ``done``, so it stays in its stream's list.
- Flush reads take a tag and a slot, and their number per stream is not limited.
- ``HALT_CLEAR`` acts at once, without waiting for the stream's older reads.
