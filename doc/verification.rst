Verification
============

Guardafui-ROB is verified at two levels. The top-level testbench drives ``gfr_top`` of the large,
small and formal builds from a C++ harness, and the hardest units have SystemVerilog testbenches of
their own. Every test is self-checking, runs on a fixed seed with assertions on, and prints
``PASS <name>`` only when it found no error. ``make test`` runs them all, and ``make coverage``
then judges the line, branch and cover point counts that the Verilator runs left. The proofs are
described in Formal proofs.

Top-level testbench
-------------------

The harness in ``dv/tb`` holds a model of each party at the ports:

* the controller, which takes read requests against a non-posted credit limit;
* the completer and switch, which split each request at the read completion boundary, delay and
  reorder completions, and can drop, poison, duplicate or corrupt them or end a read with UR or CA;
* the credit consumer, which returns credit per stream with a programmable delay and window;
* the register driver, which programs functions and streams and reads counters over AXI4-Lite.

Descriptors come from a producer that picks address, length, stream and flags, and the completer
takes its data from a host memory model in which every byte is a function of its address.

Every output beat is judged twice. The transaction-level reference model in ``dv/model``,
written from the interface specification, predicts each stream's beats with their TKEEP, TLAST,
TUSER error code and user field, including the null beats and the abort and reset markings. A
beat that differs from the prediction in any field or byte fails the test. A beat marked with no
error is also compared byte by byte with host memory. At the end of a test the harness drains
every stream, checks that no descriptor is left and compares the statistics counters with its own
count of descriptors, reads, reissues and completions.

Each completion is given a class as its last beat is sent: accepted, poisoned, UR, CA, late,
unexpected, wrong requester or mis-sized. The class follows from the interface specification
and the state of the tag as the completer knows it. At the end of every top-level test the
completion counters of the totals bank and of every function bank are compared with these
classes, so the counters must add up to the completions sent and no completion can be counted
under another class. ``CPL_ACCEPTED`` counts accepted and poisoned completions, and a UR or CA
completion counts only in ``CPL_UR`` or ``CPL_CA``, because it ends its read and delivers no
data. The interface specification does not say which counters a UR, CA or poisoned completion
increments besides its own, and the harness follows this reading.

Some completions can take one of two classes, depending on a cycle that the harness cannot know
exactly. The specification decides where it can, and the window it leaves open is kept as
narrow as this:

* A completion of a function in reset whose header comes before the cycle in which the reset
  write is taken is accepted. From that cycle to 64 cycles after the write's response it may be
  accepted or late, and after that it is late.
* A completion on a stream that may abort is accepted if its header comes before the earliest
  cycle in which a read of the stream can expire. Every read in flight, and every read issued
  since the test let the stream abort, is counted, including those the abort has released. After
  that cycle the completion may be accepted or late.
* A completion whose header comes after the earliest cycle in which its own issue can expire may
  be accepted or late.
* A completion behind a well-formed copy that one of the cases above may have counted late can
  also be unexpected, because the copy may have ended the tag's quarantine.

Such a completion is kept with its possible classes. The counters must then be reachable by
giving each one of its own classes, which is checked as a flow from the completions to the
counters, and the test prints how many completions were sure of their class.

Checked descriptors are judged by a guard model of their own (``dv/model/gfr_guard_model.cpp``).
It computes the CRC-16 one byte at a time from its definition and checks itself at the start of
every guard test against the check values of the interface specification. The memory model writes
PI into the host buffer of each checked descriptor, with a correct guard, an application tag and a
reference tag equal to the block index, then flips the bytes a test chose, in data or in the
guard. The guard model follows each stream's beats as the reference model predicts them, with a
code per byte, and gives the expected TUSER bit 11 of every beat. A block is skipped when any of
its bytes carries a code or its application tag is 0xFFFF. At the end of every test the harness
reads ``GUARD_FAIL`` of each function and of the totals, the ``GUARD`` bit of each function's
``FN_IRQ_STATUS`` with its interrupt line, and the guard capture, which must hold the first failure
to leave since the capture was last armed.

The completer keeps the byte count of every tag that a stream abort or a function reset has
quarantined, starting from the bytes the read had not yet received. Each completion for such a tag
is expected to count as late, and it takes its payload off the count only if it is well formed for
its read, by the rule of the interface specification. Once the count reaches zero the tag is
expected to be free, so any completion that still comes for it must count as unexpected. Among the
discarded copies the completer sends, these are well formed and take bytes off the count:

* a copy of the next completion sent first (``BOGUS_OUT_OF_ORDER``) and a non-final completion
  one DW short (``BOGUS_BOUNDARY``)
* a completion one DW long (``BOGUS_LENGTH``) whose payload still fits its byte count, as a
  non-final one's usually does

A copy with a wrong requester ID, a byte count 4 over, a lower address 4 off or no payload takes
nothing off, and neither does a UR or CA. A copy for a read that an abort or a reset may or may
not have reached yet is allowed to count as late or as its own kind. If it is well formed, the
read's completions behind it are also allowed to count as unexpected instead of late. Every such
copy must still be counted as discarded.

The harness predicts no quarantine that ends at its deadline. The interface specification requires
``GFR_QUAR_TIME_US`` to cover the longest delay a completion can see, so a test that holds
completions back must send them within that time. The completer can be given a delay limit in
cycles, and it fails the test when a request still has a completion to send past the limit.
``cpl_flood_orders`` sets the limit to its quarantine time.

A read that waits in the request skid is still presented after a stream abort or a function reset
has ended it, and its descriptor may already have left the output by then. The reference model
keeps the last 1,024 descriptors that left under an abort or a reset, and a request that lies
inside one of them, for the same function, is accepted. The completer sends its completions as
usual and expects each of them to count as late.

Every read is also judged by when it expires. For each issue of a read the harness keeps the
cycle in which the completer sent the last completion that ends it, and the earliest cycle in which
its deadline can pass. That cycle is the cycle in which the controller accepted the request, plus
the function's timeout less one tick, because the deadline is stamped at acceptance. The timeout is
the one in force when the read was cut, which can be as early as the start of the request port's
busy run before the request (cycles with a request presented or no NP credit left) less 64
cycles, so the smallest timeout from then to the acceptance is used. The timeout and the tick come
from the register writes of the test, and while a commit is pending the smaller of the old and new
timeout is used. An issue whose last
completion was sent at least one tick and 64 cycles before that cycle must never expire, so its
reissue fails the test at once, and a reissue seen before the earliest cycle fails it too. At the
end of every top-level test ``READ_TIMEOUT`` may not exceed the number of issues that could expire.
This catches a read whose completions were discarded although they came in time, for example
because its tag was free, even when its reissue later delivers the right bytes.

The first abort-marked byte of each read of an aborted stream must lie at an offset that the read
had received in address order at some cycle from the stream's earliest possible abort (the
earliest expiry of its reads that could expire, less 64 cycles) until the beat, and a read that had
all its data before then must leave unmarked. An abort-marked read on a stream none of whose reads
could expire fails the test, which catches the same fault under the abort policy.

The tests that measure a target print the figure and fail below it. The figures are given in the
README with the test that measured them.

Top-level tests
~~~~~~~~~~~~~~~

Each test runs on the large and small builds unless the table says otherwise, as
``tb_<test>_<build>``. The run lengths are given in the header of ``dv/tests/test_list.mk``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``smoke``
     - A few descriptors end to end, also on the formal build
   * - ``random``
     - Random traffic on every stream with backpressure at every port and random faults at low rates
   * - ``random_init``
     - As ``random``, from a random initial state of every register
   * - ``errors_cpl``
     - One completion fault of each kind, with its counter, interrupt and capture register
   * - ``errors_desc``
     - Each malformed descriptor cause, its capture, and that good traffic still flows
   * - ``reset``
     - Hardware reset under traffic and the first access after it
   * - ``final_first``
     - The final completion of each request arrives first
   * - ``edge_4k``
     - Reads at and across 4 KiB boundaries, including a 1-byte read at 0xFFF and the top of the
       address space
   * - ``poison_mid``
     - Poison in the middle of a split read
   * - ``quota_shrink``
     - A tag and block quota shrunk below the function's use, and the buffer returned under it
   * - ``late``
     - A late completion for a timed-out tag while its reissue is in flight
   * - ``dr1_stall`` to ``dr8``
     - The failing cases of the same names in the design review
   * - ``throughput``
     - Output rate with 64 streams under the acceptance conditions (large build only)
   * - ``throughput_mrrs128``
     - The same conditions with MRRS 128, so every aligned read is one output beat (large build only)
   * - ``latency``
     - First-beat latency of a read at its stream's head, idle and under load
   * - ``sweep_latency``
     - First-beat latency of another stream's read with no sweep, during an abort sweep and during
       a function reset of 64 reads
   * - ``split_rate_func``, ``split_rate_single``, ``grant_rate_single``
     - Issue and grant rates with every stream busy and on one stream
   * - ``rptq_events``
     - The writer's report queue hold under bursts of short reads (small build only)
   * - ``abort_policy``, ``abort_second``
     - A stream abort by policy and by a second expiry
   * - ``poison_abort``
     - A poisoned completion in the middle of a read whose stream is then aborted, by policy and by
       a second expiry, with the poison and abort codes on the right bytes
   * - ``drr_weights``
     - Each function's share of a saturated output against its weight, across a weight change under
       traffic and with one stream out of credit
   * - ``halt_clear``
     - HALT_CLEAR written before and after the aborted reads are gone
   * - ``abort_flush_slots``
     - A stream abort with a stalled consumer
   * - ``abort_late_reissue``
     - A late completion for an aborted read
   * - ``abort_late_copy``
     - A copy with a wrong lower address ahead of the two completions of an aborted 128-byte read.
       All three count as late and nothing is captured. A further completion for the tag then
       counts as unexpected with capture cause 1, because the two completions ended the
       quarantine, and a new read of the function completes
   * - ``live_change_rate``
     - Every other stream's rate across a quota change and a function reset
   * - ``random_live``
     - Random traffic with function resets, quota and weight changes and expiries under both
       policies
   * - ``func_reset_egress``, ``func_reset_idle``, ``reset_reissue``, ``reset_null_beat``,
       ``reset_null_twice``
     - A function reset part way through an output read, on an idle stream, while a reissue waits
       for credit, and with the stream's window used up. ``reset_null_twice`` resets the function
       again while the null beat of the first reset waits for credit, and expects one null beat
   * - ``func_reset_64``
     - Buffer return after a function reset with 64 reads outstanding, and the other streams' rates
   * - ``func_reset_first_cycle``
     - A register write and a descriptor in the first cycle after a function reset ends
   * - ``func_reset_storm``
     - Random traffic with dropped and late reads and repeated function resets at random moments
       (part way through an output descriptor, while late completions of the function arrive,
       while a reissue waits for NP credit, and twice in a row), with each function's accepted and
       late completion counters and its buffer return checked after every reset. While a reset
       reads busy, its enables must read zero and a descriptor sent to one of its streams must be
       dropped, and a stream that owes its null beat with no credit for it must drop a descriptor
       with cause 6. Both storms fail unless at least one reset is caught busy, and
       ``func_reset_storm`` fails unless every moment was reached. For a waiting reissue it drops
       one of the function's reads, holds back NP credit from 3,000 cycles before the read can
       expire, and writes the reset once the function's ``READ_TIMEOUT`` has counted the expiry
       with no credit left, trying again with another read if the reissue still found credit.
       Both storms also check, after every eighth reset or 50,000 cycles and after the drain,
       that the accepted, UR, CA, late, unexpected, wrong-requester and mis-sized completions in
       the totals add up to the completions sent
   * - ``abort_storm``
     - Random traffic with stream aborts under both policies, ``HALT_CLEAR`` written at random
       moments and to streams that are not halted, consumer credits withheld and function resets.
       Descriptors accepted while a stream reads halted must leave flushed and request no read.
       Each function's ``STREAM_ABORT`` must count every abort seen as a halt of one of its
       streams, and no more than those plus the armed streams whose halt a function reset or the
       end of traffic left unseen
   * - ``reset_corners``
     - RESET and ENABLE in one write, a second RESET, and enable, ``ST_FUNC`` and requester ID
       writes while a reset runs, then a new requester ID while the old tags still take late
       completions, which must be counted late and not as from a wrong requester. The reset is
       held open by a granted beat of the function that waits at the output with TREADY low.
       Before that, credits are returned on several streams in every cycle of the hardware reset
       and of initialization, and 5 on one more stream in the cycle in which ``cpl_ready`` rises.
       ``ST_CREDITS`` must count only the returns from that cycle on, and reads on the streams
       given no later credit must send no beat, or exactly 5 on that stream, for 3,000 cycles
       after their data has arrived
   * - ``func_reset_stalled``
     - A function reset while other functions' 4 KiB reads fill the buffer, every read waits for
       blocks and the function's consumer returns no credit
   * - ``reset_window``
     - Which completions a function reset may still accept, in three resets of function 1 with
       its completions held and then sent at chosen cycles. In the first, seven reads are
       outstanding. Completions 0, 30 and 63 cycles after the reset write's response may be
       accepted, and those 66, 100, 200 and 400 cycles after it must be late, including the second
       completion of a read whose first was accepted before the write. In the second, five
       completions from 66 to 400 cycles after the response must all be late. In the third, the
       controller holds a request of the function on the port from before the write until 500
       cycles after its response. Completions 100 to 300 cycles after the response must be late,
       and so must one 10 cycles after the held request is accepted and the held request's own
       completion, 200 cycles after it. A read of the function that waited in the request skid
       behind the held one may follow it out, and its completions, sent 210 cycles after the held
       request is accepted, must be late too. The function's ``CPL_ACCEPTED`` and
       ``CPL_LATE`` are read between groups of completions. No request of the function may be
       presented after the response except the held one and the reads the skid held with it (two
       in all), no beat of its streams may leave, and the other functions' traffic runs throughout
   * - ``reserve_live``
     - Random traffic on every stream, with reads dropped or delayed past their expiry under both
       policies, while two functions (three on the large build) commit lowered and raised tag
       quotas, block quotas, stream limits and MRRS about every 5,000 cycles, one or two functions
       at a time. Some commits put the quotas under the use read just before the write, and some
       commit the smallest values (one tag, one block, a stream limit of 1 and MRRS 128). Some
       reissues are held, so the old tag's late completions come while the reissue is in flight.
       The function and stream use registers are read whenever the control port is free. Once a
       register read has shown a use at or under its committed value, a tag count may never pass
       its quota. A block count may pass its quota or limit only by holding one read larger than
       it. Such a sample may show no more than the blocks that one read at the MRRS can take, and
       among the reads requested before the sample began, at most one may be sure to hold blocks
       through it. That read must be able to take more blocks than the quota or limit and as many
       as the sample shows. A tag count is taken as under its quota only with the function's reads
       that wait for their reissue added, because ``FN_TAGS_USED`` does not count them. Each new
       read is also judged at the request port. The function's earlier reads that cannot have been
       released must leave it under its tag quota, and, unless they hold no blocks, leave room
       under its block quota and its stream's limit for the fewest blocks the new read can take.
       These
       are the reads whose last completion has not come, and every later read of the same stream,
       because a stream releases its reads in order. A read that expires counts throughout, and
       one on a stream that may abort counts only from its reissue. Each new read must be cut at
       the live MRRS (or the old one while the commit is pending), each reissue must come within
       9,475 cycles of its first issue, also while its function is over its quota, and no
       completion may be discarded other than the late ones
   * - ``reserve_reissue``
     - Function 1 with a tag quota of 2 and MRRS 128. The first read of a descriptor is dropped
       and its reissue held for 3,000 cycles, with the second read done and waiting behind it, so
       the function holds its quota through the reissue. A read of another stream, sent after the
       reissue, and the third read of the same descriptor, waiting at the quota since before the
       expiry, must not be requested before the reissue has finished, and ``FN_TAGS_USED`` must
       not read more than 2
   * - ``bank_bound``
     - Short reads of 1 to 320 bytes at any alignment on every stream, with a completion beat
       offered in every cycle and consumer credit returned at once, so the bank write queues meet
       the egress reads at the full rate of both ports. ``cpl_ready`` must stay high throughout,
       completions must come at 0.95 beats a cycle or more for the run to count, and every byte is
       checked. The run is given ``+perf=10000``, so its log holds each bank's write queue depths
   * - ``quota_below_read``
     - Function 1 with a block quota of 1 and MRRS 4096 on one stream, then stream 2 with a block
       limit of 1 and MRRS 4096 under its function's full quota, each with six 16 KiB descriptors
       at unaligned starts, while the four streams of function 3 carry traffic throughout. Most
       reads of the function or stream need more blocks than it may hold, and no two reads fit in
       one block, so no read of it may be requested while an earlier one still waits for its last
       completion. ``FN_BLKS_USED``
       (``ST_STATUS`` for the stream), read whenever the control port is free, must read more than
       1 in some sample and never more than the 16 blocks of one read. Each descriptor must leave
       within 20,000 cycles of the one before it, and function 3 must send a beat in every 2,000
       cycles. One read of each is poisoned and one ends with UR or CA. After three descriptors
       the quota or limit is raised to every block under traffic, and at least three reads of the
       function or stream must then be open at once. The other stream of the limited stream's
       function, at its full limit, must also have three reads open at once
   * - ``flush_row``
     - Function 0 fills the buffer with 512-byte reads, its completions held, up to a block quota
       six blocks below the buffer, so it holds the low blocks. A 4 KiB read of function 1 then
       takes its tag and starts to collect 16 or 17 blocks from the 6 to 8 left, and function 1 is
       reset while the read collects. ``FN_TAGS_USED`` and ``FN_BLKS_USED`` must show the read
       reserved, no request of function 1 may be presented, and the use of function 0 must not
       change across the reset. Function 1's next reads, on streams without credit, then take every
       free block while function 0 still holds the rest. Function 0's completions are let in, and
       both functions run 8,000 cycles of random traffic at their full quotas with every byte
       checked
   * - ``reset_holder``
     - The start of ``flush_row``, after which function 0's quota is raised to every block, so
       its next reads are cut and wait behind function 1's read. Function 0, which holds the
       blocks that read lacks, is then reset. No read may be requested before the reset write,
       the reset must end, and function 1's read must then be requested. Function 0's held
       completions come late, and both functions run 8,000 cycles of random traffic with every
       byte checked
   * - ``skid_ready_low``
     - The controller holds ``rd_req_ready`` low for two timeouts plus the quarantine time, three
       times, with 10 us timeouts and half the busy streams set to abort. The request on the port
       must stay, no read may expire and no stream may halt. After the last stall the first read
       of a reissuing stream taken from the skid is lost, and its reissue is judged against a
       deadline stamped at its acceptance (DR-44)
   * - ``skid_reset``
     - Three function resets of function 1 while the skid holds two reads of other functions and
       a read of function 1 holds a tag and blocks ahead of it. The reset must end with the port
       still blocked and leave no tag or block in use, and once the port opens only the two reads
       in the skid may be taken (DR-45)
   * - ``skid_reset_np``
     - As ``skid_reset``, with the read waiting for NP credit after other reads used every
       credit. The interface specification does not say whether such a read takes its tag and
       blocks before the credit comes, so the test reports whether it did. Once the reset has
       ended, one more credit must let exactly one other read out, because the cancelled read was
       never charged (DR-45)
   * - ``skid_quota_pair``
     - Two streams of function 1 with every completion held and let go one read at a time, in
       40 rounds at a tag quota of 6 with reads of 128 bytes, then 40 rounds at a block quota of
       room for about four reads of 512 bytes. Each read is judged at the port by the exact rule,
       at least 20 reads must be judged one tag under the quota, and ``FN_TAGS_USED`` and
       ``FN_BLKS_USED`` must never read over the quotas (DR-46)
   * - ``skid_quota_lower``
     - Function 1 at 16 tags and 32 blocks with its two streams' completions held. Four times the
       tag quota, block quota and both stream limits are lowered to about half the held use.
       ``FN_TAGS_USED`` must equal the held reads and ``FN_BLKS_USED`` lie between their fewest and
       most blocks, so no prefetched entry counts. No read may be taken for 1,000 cycles, then the
       held reads are let go one at a time and every read taken is judged by the exact rule
   * - ``skid_abort``
     - A stream of function 1 set to abort loses its first read while its second waits on the
       port. The stream halts with the second read still in the skid, which is held two more
       timeouts. Once taken, its eight completions must all count as late, with one timeout and
       one abort. After the halt is cleared, a function reset is written while a read of the
       function waits on the port. The reset must end with it still there, ``FN_TAGS_USED`` must
       read zero, and its completions must count as late once it is taken two timeouts later
   * - ``skid_np_full``
     - The controller holds its credit limit and ready. In 24 rounds it gives one to four credits
       with ready low, so the skid fills against them, then raises ready. Exactly as many
       requests as credits must be taken, and none may be presented once the window is closed
   * - ``guard_lanes``
     - Every block of checked descriptors fails, by a flipped guard byte or data byte, at host
       offsets from 0 to 0x1F8 and with both intervals, so failures reach every 8-byte lane of the
       output beat. The capture is then armed again and descriptors with failing odd blocks and
       damaged application and reference tags on even blocks follow
   * - ``guard_intervals``
     - Checked descriptors of 1 to 64 blocks of both intervals at random offsets, MRRS and
       completion sizes, with 30 % of their blocks damaged, and the longest checked descriptor of
       each interval
   * - ``guard_escape``
     - Escaped blocks with a bad guard, bad data or no fault, and a block whose application tag
       damage turned into 0xFFFF, which must pass, and blocks with an application tag of 0xFFFE or
       a reference tag of all ones, which must fail
   * - ``guard_errors``
     - Poison, UR and CA inside a damaged block and in a damaged block's PI field, which skip it,
       and in the first bytes of the block after a failing one, where the beat must carry bit 11
       and the fault's code together (DR-49), for both intervals
   * - ``guard_abort_reset``
     - A stream abort whose first missing byte follows a failing block's PI field in the same beat,
       a checked descriptor flushed by the halt, a function reset with the output stopped part way
       through block 2 of a checked descriptor, and on each stream a checked descriptor afterwards
       whose failures must start afresh
   * - ``guard_streams``
     - Checked descriptors back to back on one stream with unchecked ones between them, then on
       every stream at once with credit returned one beat at a time
   * - ``guard_malformed``
     - Checked lengths that are not whole blocks (cause 8), with their capture, count, interrupt
       and slot return, the order of cause 8 among the other causes, and well-formed checked
       lengths up to 2,016 blocks
   * - ``latency_guard``
     - First-beat latency of checked one-block descriptors at four offsets, idle and under checked
       load (DR-47)
   * - ``throughput_guard``
     - Output rate under the acceptance conditions with every descriptor checked, at 16 blocks of
       520 bytes and at 4 blocks of 4,104 bytes, each at least 0.84 full beats a cycle, and the
       bound 0.85 x F / B printed for shorter lengths (DR-48, large build only)
   * - ``latency_shapes``
     - First-beat latency of about 300 descriptor shapes, each alone at its stream's head with
       credit on an idle completion port: 1 byte to more than a bus beat at offsets across the
       beat, single-read and multi-read descriptors (timing the last read) and checked one-block
       descriptors, every shape at most 16 cycles
   * - ``latency_late_first``
     - First-beat latency of descriptors whose first beat holds bytes of two reads, the first of
       them ending in the last host beat below an MRRS boundary, timed from the later of the two
       completions: the first read's completion sent 150 cycles after the others and again in
       issue order, and random unaligned descriptors with their completions last read first, every
       shape at most 16 cycles
   * - ``sweep_cpl_latency``
     - First-beat latency of probe reads while an abort sweep and a function reset of 64 reads run
       with a completion beat offered in every cycle, at most 16 cycles; the test fails if fewer
       than 16 probes land inside the sweeps or completion beats fill under 90 % of their cycles
   * - ``late_short_copy``
     - Copies one DW short of an expired read's non-final late completions arrive before the
       genuine ones, the tag pool is cycled, and a 32-byte read is held on every free tag when the
       last genuine completion comes: the copies are mis-sized and leave the quarantine count
       unchanged, so the last completion counts late and no new read takes its bytes. Then random
       traffic with a fifth of the first issues late behind a short copy
   * - ``abort_reissue_wait``
     - A stream aborts while its second read's reissue waits, once for the only NP credit and once
       behind a request skid that another function fills: no request of the stream is taken after
       the abort, both reads leave marked abort, and the counters match
   * - ``policy_clamp``
     - Every ranged shadow register of two functions and two streams written below, at, inside and
       above its range, in full and with byte strobes, read back clamped, committed and read live;
       a policy written as 2 halts its stream at the first expiry
   * - ``reset_write_desc``
     - One descriptor of a function per reset, from 7 cycles before the reset write's handshake to
       12 after it, around the end of a reset held open by the output and around the enable write
       that follows: it is taken or dropped with cause 7 while the reset runs, never 6, and with
       cause 6 after the reset until the enables are written
   * - ``reset_traffic_asserts``
     - Short rounds from a hardware reset, each resetting a function whose first reads hold the
       lowest tags while other functions' traffic goes on, with reads dropped or slowed past their
       expiry; its seed made a design assertion fire at the sweep of a doomed tag
   * - ``sweep_saturated``
     - An accepted one-beat completion in every cycle for thousands of cycles while a stream
       aborts, another function is reset, a third stream's read expires and probe reads of a
       fourth stream are timed: the sweep bound, the buffer return within 1,000 cycles, the
       reissue within two ticks of its deadline and the 16-cycle latency
   * - ``flood_reset_expiry``
     - The same four figures under seven busy streams of 512-byte reads in four one-beat
       completions at a tick of 128 cycles, with 32 lost reads aborting and 64 reads outstanding
       at the reset; the test fails unless the flood runs unbroken from the halt
   * - ``flood_short_reads``
     - The same four figures under one-beat reads that each finish on their only completion, so
       that a read is done in nearly every cycle
   * - ``latency_orders``
     - First-beat latency of descriptors of two to four reads at MRRS 128, 256 and 512, in every
       order of their reads' completions, some reads split in two completions, timed from the
       completion that finishes the latest read whose bytes the beat holds; beats that wait for a
       later read are timed the same way, every beat at most 16 cycles
   * - ``finish_trains``
     - Reads on 2 to every stream, held until all are requested, whose completions then come back
       to back so that the reads finish in consecutive cycles: one-beat reads aligned and
       unaligned, two or three reads of one stream together, reads in two completions grouped and
       interleaved, and reads of one and two output beats mixed. A read whose first beat leaves
       more than 16 cycles after its finish with no beat of another read in between fails. In a
       clear round, whose last completion beat is accepted 10 or more cycles before its first
       output beat, a read also fails if it waits at its head through an output cycle without a
       beat, past 16 cycles after its finish. A write is performed 5 cycles after its completion
       beat at the earliest and the egress reads a bank 4 cycles before the beat leaves, so no
       bank read of a clear round meets a write. Each pattern has four short rounds of 2 to 4
       streams beside its eight others, so that clear rounds occur. Each read's delay past
       max(finish + 16, previous output beat + 1) and the idle output cycles of every read are
       printed, and the idle cycles of other rounds fail the run only with ``+trains_strict``
   * - ``latency_neighbours``
     - First-beat latency of a one-beat read at its stream's head while a read of another stream
       whose bytes all go into its descriptor's next read finishes 6 cycles before to 12 after
       it. The sweeps run with nothing else in flight, among one-beat reads that take every
       remaining cycle of the completion port behind held heads of their streams, and among such
       reads of streams whose credit is used up. Every sample must be at most 16 cycles
   * - ``latency_no_credit``
     - The last sweep of ``latency_neighbours`` on streams that have had no credit since the
       reset
   * - ``cpl_flood_orders``
     - A completion beat in nearly every cycle, in phases that alternate runs of one read's
       one-beat completions with rotations over 8 to 32 reads, and feed one-completion reads,
       one-beat runs and multi-beat completions. Each round has UR and CA at every completion in
       turn, poison, final completions first, first issues held until their reissue or their
       stream's abort, an abort, a function reset and credit held on a few streams, all judged by
       the reference model and the counters. Bursts of up to 12 held one-completion reads are
       sent one a cycle until the round has seen reads finish in 8 consecutive cycles. Probe
       reads, sent with every other stream's credit held and no completion for a stream that
       still has credit, must leave within 16 cycles. The test fails if completion beats fill
       under 90 % of the cycles outside the probes, if reads never finished in 8 consecutive
       cycles, if a completion waits past the quarantine time, or if a UR or a CA never came at
       some completion of reads of the sizes it covers

Where the specification leaves the reset window open, ``reset_window`` reads it as follows.

* The write's response is the cycle of the BVALID and BREADY handshake, and "within 64 cycles"
  includes the 64th cycle after it. A completion counts from the cycle of its header beat.
* A request that is presented in the cycle of the response counts as already presented.
* A read in the request skid when the reset takes effect may still be presented. The reset takes
  effect no later than the response, and the skid hands out its reads in order, so after the
  response a request of the function may only be one of the first two taken from the port. Every
  top-level test applies this rule to every function reset.
* A completion is expected in its counter within 100 cycles of its header beat. Counters are read
  only where no completion of the function came in the 100 cycles before.

``reserve_live`` and ``reserve_reissue`` read the quota rule as follows.

* A function is under its block quota while its use is below the quota, so the last read it
  issues can take the use past the quota by up to that read's blocks less one. A read of MRRS m
  holds at most max(1, m / 256) blocks. The same reading applies to a stream's limit.
* Each stream is judged against the limit that ``ST_LIVE_LIMIT`` reads after the commit, and the
  smallest limit committed is 1.
* ``reserve_live`` commits no quota or limit below the blocks of one read at the function's MRRS.
  The interface specification (Normal operation) lets such a read out only once the function or
  stream holds no blocks, and ``quota_below_read`` checks that case.
* The interface specification (Timeout, reissue and abort) charges an expired read to its
  function's tag quota until its reissue takes a new tag, so no new read of a function at its
  quota may be requested in that gap, and the tag use never passes the quota around an expiry.
  ``FN_TAGS_USED`` counts only the tags taken, so it can read one less for each read in the gap.

The request skid tests use two more checks. The controller model judges every request in the first
cycle it is presented. The limit it drove two cycles earlier must already cover it, because the
read was charged on entering the skid, at least one cycle before it is presented, against the
limit of the cycle before that. The quota tests hold the completions of one function and judge
every read of it taken at the port. The function's reads whose last completion has not been sent
each hold a tag and at least their fewest blocks, and they were all cut before the new read, so
with it they must not pass the tag quota, the block quota or the stream limit. While a commit runs
and for 64 cycles after it no read is judged. With ``rd_req_ready`` always high, a read is
presented in the cycle after it enters the skid, so two reads of the function taken in consecutive
cycles entered the skid in consecutive cycles. That fails the test when the held reads before the
first of them already left the function less room than two reads of the largest size at its
MRRS.

The interface specification does not give the buffer place of a read, so ``bank_bound`` cannot
aim completions at one bank. It drives the heaviest load it can build at the ports instead.

The guard tests read the specification as follows where it is silent.

* A function reset clears neither the function's ``GUARD_FAIL`` counter nor its ``GUARD`` status
  bit, as it clears no other counter or status bit.
* The guard capture is armed when the hardware reset ends.

``random``, ``func_reset_storm`` and ``abort_storm`` check a fifth of their descriptors
(``+guard_share=0.2``), with 5 % of those descriptors' blocks damaged and 2 % escaped. On a stream
that may abort, a byte marked abort that host memory also holds as zero is taken as data, so a
damaged block whose PI field starts exactly at such a byte would be expected to fail although the
engine skips it. No such case has been seen, and the directed abort case in ``guard_abort_reset``
does not depend on it.

``smoke`` and ``random`` also run in the second simulator as ``tb_sim2_<test>_<build>``, and
``random_live`` on the small build, with the property modules of the formal proofs bound in.

Every Verilator build of the top-level testbench also holds the cycle accounting probe
``dv/perf/gfr_perf_probe.sv``, bound into ``gfr_top`` and each ``gfr_bank``. It stays silent
unless the run is given ``+perf=N``, and then prints its running counts every N cycles: output
beats, read requests and why none was offered, what the egress sequencer did in each cycle, and
each bank's reads, refused reads and queue depths. ``dv/scripts/perf_breakdown.py`` takes a test
log and prints each count per cycle over the test's measured window. For example, you can run
``build/tb_large/Vgfr_top +test=split_rate_func +name=tb_split_rate_func_large +seed=1 +perf=500``
and pass its output to the script.

Unit tests
----------

The unit testbenches in ``dv/unit`` check a unit against a model of their own. Each runs in
Verilator and most also run in the simulator, four-state with registers starting unknown, as
``<test>_sim``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``lib_fifo``, ``lib_ram_sp``, ``lib_ram_1r1w``
     - The FIFO and the two RAM wrappers against a queue and an array
   * - ``lib_ram_2r2w``
     - The two-read two-write wrapper against an array, at five sizes in flops and in macros. Each
       order of the write ports on one word is read from either port in the cycle of each write and
       the cycle after, a port that does not read must hold its word, and random traffic then meets
       on a few words
   * - ``lib_rr_arb``
     - The round-robin arbiter against a pointer that searches upward from the last grant, at
       every width of the pick trees (1 to 64) and at 3 and 5, with random requests, held turns
       and resets in mid-run
   * - ``lib_pick_tree``
     - The two-level picker against a model of its group and member turns and its registered
       picks, at both member stages and at every shape that the design uses on the three builds
       (2 to 512 requesters), with random requests, takes, dropped requests and resets. The offer
       is compared in every cycle. Nothing is offered in reset or in the two cycles after it, a
       requester that holds its request is offered within 1 + G x (S + U + D) cycles, where G is
       the number of groups, S the group size, and U and D the offers left untaken and the
       requests dropped without a take in its group while it waits, and a taken requester is
       never offered again in the same request. With the registered member stage a taken
       requester may go on requesting for one more cycle, while with the live stage a request
       that stays after its take counts as a new one
   * - ``unit_splitter``
     - Descriptor intake and request splitter: cuts, prefetched tags, slots and blocks,
       reservations, NP credit, the request skid and reissue. Reads of one function may enter
       the skid in consecutive cycles only while the function has room for two of its largest
       reads, judged against the reads sent and not yet freed
   * - ``unit_intake``
     - Descriptor intake around a function reset
   * - ``unit_reset_intake``
     - Register file, reconfiguration controller and intake together: a descriptor taken 0 to 8
       cycles after a function reset write is queued or dropped with cause 7, never 6, and from
       the end of the reset it is dropped with cause 6 until both enables are written again
   * - ``unit_pools``
     - Tag manager, block allocator and timer wheel: prefetch, quotas, quarantine, expiry, and
       requests held in the skid past their timeout
   * - ``unit_check``, ``unit_check_cases``
     - Completion checker and scoreboard under random completions, and directed cases of reset
       and abort. In six rounds of ``unit_check`` an expiry is taken in the cycle of its tag's last
       late completion, from the forced item slot after 8 cycles of completion beats. Every end
       item leaves with the outputs of its event. Under a one-beat completion in every cycle an
       abort's ends leave with their quarantines, one item slot in every 9 cycles, while a reissue
       cancel, a reset fence and an expiry take their slots without waiting for the ends
   * - ``unit_writer``, ``unit_writer_hold``, ``unit_writer_end``, ``unit_buffer``
     - Buffer writer and banked buffer: rotation, merging, bank conflicts and the report queue
       hold. In every cycle the reports that leave are checked against the release rule of the
       two lanes, from each entry's last write done. ``unit_writer_end`` sends a one-beat
       completion in every cycle with ends, resets and fences beside them, on other slots and on
       the completions' own, with and without bank reads that hold writes: two completions of one
       slot merge, no completion report moves for the events while the banks keep pace, and every
       slot's reports keep their order
   * - ``unit_bank_run``
     - Banked buffer under runs of three to seven reads of one bank in consecutive cycles, with up
       to three writes arriving for that bank one a cycle behind the first reads, on every bank.
       A read is refused only in a cycle that starts with two queued writes and brings a third,
       every queued write is performed once the run ends and each written row reads back its data
   * - ``unit_scoreboard``
     - Scoreboard byte counting and done order
   * - ``unit_release``, ``unit_release_close``
     - Release sequencer and egress: DRR order, credits, null beats and grant rate, with up to two
       dones a cycle on either lane
   * - ``unit_release_lanes``
     - Release sequencer alone with both done lanes and the release properties bound: a head done
       on either lane granted two cycles after its done, two dones of one stream window, the
       heads of two streams, a head and a read behind another head, a lone lane 1, and the dones
       of fetched reads from the cycle of their link RAM read to after their landing, then random
       traffic with any error code on either lane
   * - ``unit_release_rate``
     - Release sequencer alone: one grant a cycle with two streams ready and every turn a single
       grant, at weights 1 and 1 and at 1 and 3, where the second stream must take three grants a
       turn
   * - ``unit_egress``
     - Egress packing, TKEEP, TLAST and error marking, and the first beat within 6 cycles of its
       grant on an idle egress for reads of one and two host beats at aligned and unaligned starts.
       Every cycle, each move of ``stream_open`` must be explained by a taken close or by a granted
       beat not yet sent, also while the idle grant port holds the fields of a close and while a
       close waits at a full job queue
   * - ``unit_guard``, ``unit_guard_small``
     - Guard check network and per-stream state against a bytewise CRC-16 in the testbench:
       interleaved streams, both intervals, every PI lane position of the build, bad data and
       bad guards, the escape tag, marked bytes in data and PI, and the capture's expected guard.
       Each beat's stream is given a cycle ahead, and assertions check that the state selected
       then, with its forwards, is the state of the stream when the beat arrives
   * - ``unit_regs``
     - Registers, statistics, interrupts and reconfiguration

Coverage
--------

Every Verilator build of ``make test`` is made with line and branch counting and user cover
points (``--coverage-line --coverage-user``), except the large build's top-level testbench, which
counts cover points only (``--coverage-user``). Both builds run the same RTL, and line counting
adds about a third to the large build's compile. Each test writes its counts to
``build/work/<test>/coverage.dat``. ``make coverage`` runs no simulation. It merges the counts of
every Verilator test with ``verilator_coverage`` and judges the result, so you must run
``make test`` first. The step fails when a test left no counts, when a line of the data cannot be
parsed, when the lines or the branches of ``rtl/`` fall below 90 %, or when a cover point of the
list was never hit. The macro simulation models in ``rtl/macros`` are not counted. Mutant runs
and the simulator's runs are built without counting (``COVERAGE=0``).

A line counts as hit when any instance in any build executed it. The branches are the if and
else arms and the case items that Verilator counts. The merged data, an lcov file
(``coverage.info``), the lines and branches missed (``missed.txt``) and the tests that hit each
cover point (``cover_tests.txt``) are left in ``build/coverage``.

Lines and branches that only the large build's top-level tests reach are listed in
``dv/coverage/large_only.txt``, and ``make coverage`` prints that list under its table. The listed
lines count as missed, and the report marks any that a test of the run has since reached. The list
is made outside CI by ``make coverage-large-only``, which you run after ``make test``. It runs the
large build's top-level tests again in ``build/large_lines`` with lines counted, compares them with
the other tests of the last ``make test`` and writes the list with the commit it was made on.

Code that no build can reach is excluded in ``dv/coverage/exclusions.txt``, one rule a line
with its reason. A rule names a file and a piece of source text, so it follows its line when the
file is edited. A rule that matches nothing fails the step.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/cover/gfr_cover.sv``. Each group is
a small module bound into a unit with ``bind``, so the RTL files are not edited. The modules
reach the unit's signals through their ports, and the checker's group also reads three ports of
its verdict stage (``u_verdict``). The file is compiled into the Verilator builds of the
top-level testbench and of the writer's unit test only. ``dv/cover/cover_points.txt`` lists every
point that ``make coverage`` requires. Each point is a check of its own, ``cover_<name>``, which
fails when the point was never hit, and the step also fails when a point of the file is not
listed. The report-queue hold is reached only by the writer's unit test, because at the top the
checker gives event items only the report slots that no completion needs.

The last column was taken from one run of the small build's top-level tests, ``tb_smoke_formal``,
``unit_regs_small`` and ``unit_pools_small``. The large build's tests and the other unit tests
were not part of that run. The entry of ``c_cpl_length`` comes from a later run of
``tb_errors_cpl_large``, whose case ``dw_length_zero`` sends an SC completion with a DW length of
zero and the right byte count and lower address. The entry of ``c_report_hold`` comes from a run
of ``unit_writer_hold`` and ``unit_writer_hold_small`` alone, with ``dv/scripts/coverage.py`` given
those two tests.

.. list-table::
   :header-rows: 1
   :widths: 22 38 16 24

   * - Cover point
     - Meaning
     - Bound into
     - Hit by
   * - ``c_final_before_first``
     - The final completion of a split request arrives before any other
     - ``gfr_check_verdict``
     - ``tb_abort_policy_small``, ``tb_final_first_small``, ``tb_random_init_small``, ``tb_random_small``
   * - ``c_poison_mid_read``
     - A poisoned completion is accepted that is neither the first nor the final of its request
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_small``, ``tb_poison_mid_small``, ``tb_random_live_small``, ``tb_random_small``
   * - ``c_quar_end_bytes``
     - A quarantine ends because the late completions used up the tag's byte count
     - ``gfr_check_verdict``
     - ``tb_abort_late_reissue_small``, ``tb_abort_policy_small``, ``tb_abort_second_small``, ``tb_dr1_race_small`` and 8 more
   * - ``c_cpl_unexpected``
     - A completion for a free or out-of-range tag
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_small``, ``tb_random_live_small``, ``tb_random_small``
   * - ``c_cpl_wrong_req``
     - A completion with another function's requester ID
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_small``, ``tb_random_init_small``, ``tb_random_small``
   * - ``c_cpl_late``
     - A completion for a quarantined or doomed tag, discarded late
     - ``gfr_check_verdict``
     - ``tb_abort_late_reissue_small``, ``tb_abort_policy_small``, ``tb_abort_second_small``, ``tb_dr1_race_small`` and 8 more
   * - ``c_cpl_ur``
     - A completion with UR status ends a read
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_small``, ``tb_random_init_small``, ``tb_random_live_small``, ``tb_random_small``
   * - ``c_cpl_ca``
     - A completion with CA status ends a read
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_small``, ``tb_random_init_small``, ``tb_random_live_small``, ``tb_random_small``
   * - ``c_cpl_poisoned``
     - A poisoned completion
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_small``, ``tb_poison_mid_small``, ``tb_random_init_small``, ``tb_random_live_small`` and 1 more
   * - ``c_cpl_byte_count``
     - A completion rejected for its byte count
     - ``gfr_check_verdict``
     - ``tb_abort_policy_small``, ``tb_errors_cpl_small``, ``tb_final_first_small``, ``tb_random_init_small`` and 2 more
   * - ``c_cpl_lower_addr``
     - A completion rejected for its lower address
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_small``, ``tb_random_live_small``, ``tb_random_small``
   * - ``c_cpl_payload``
     - A completion rejected for a payload larger than its byte count
     - ``gfr_check_verdict``
     - ``tb_random_live_small``, ``tb_random_small``
   * - ``c_cpl_length``
     - A completion rejected for a DW length of zero
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_large``
   * - ``c_cpl_boundary``
     - A non-final completion rejected for not ending on a 64-byte boundary
     - ``gfr_check_verdict``
     - ``tb_errors_cpl_small``, ``tb_random_init_small``, ``tb_random_live_small``, ``tb_random_small``
   * - ``c_reissue``
     - An expiry sends a read again under a new tag
     - ``gfr_cpl_check``
     - ``tb_abort_late_reissue_small``, ``tb_abort_second_small``, ``tb_dr1_race_small``, ``tb_final_first_small`` and 6 more
   * - ``c_late_during_reissue``
     - A late completion for a timed-out tag while its read's reissue is in flight
     - ``gfr_cpl_check``
     - ``tb_abort_late_reissue_small``, ``tb_abort_second_small``, ``tb_dr1_race_small``, ``tb_late_small``
   * - ``c_abort_policy``
     - An expiry aborts a stream whose policy is abort
     - ``gfr_cpl_check``
     - ``tb_abort_flush_slots_small``, ``tb_abort_policy_small``, ``tb_halt_clear_small``, ``tb_random_live_small`` and 1 more
   * - ``c_abort_second_expiry``
     - A reissued read expires again and aborts its stream
     - ``gfr_cpl_check``
     - ``tb_abort_late_reissue_small``, ``tb_abort_second_small``, ``tb_random_live_small``
   * - ``c_quar_end_deadline``
     - A quarantine ends at its deadline
     - ``gfr_cpl_check``
     - ``tb_abort_flush_slots_small``, ``tb_dr1_race_small``, ``tb_final_first_small``, ``tb_random_init_small`` and 3 more
   * - ``c_report_hold``
     - The writer's report queue holds the checker's events
     - ``gfr_buf_writer``
     - ``unit_writer_hold``, ``unit_writer_hold_small``
   * - ``c_cut_mrrs``
     - A read is cut at MRRS
     - ``gfr_req_splitter``
     - ``tb_abort_flush_slots_small``, ``tb_abort_late_reissue_small``, ``tb_abort_policy_small``, ``tb_abort_second_small`` and 26 more
   * - ``c_cut_4k``
     - A read shorter than MRRS is cut at a 4 KiB boundary
     - ``gfr_req_splitter``
     - ``tb_dr2_small``, ``tb_dr4_small``, ``tb_dr5_small``, ``tb_edge_4k_small`` and 6 more
   * - ``c_read_1byte_4k``
     - A 1-byte read of the last byte before a 4 KiB boundary
     - ``gfr_req_splitter``
     - ``tb_dr2_small``, ``tb_dr4_small``, ``tb_edge_4k_small``
   * - ``c_quota_below_use``
     - A function's tag or block quota is below its use
     - ``gfr_req_splitter``
     - ``tb_live_change_rate_small``, ``tb_quota_shrink_small``, ``tb_random_live_small``
   * - ``c_np_exhausted``
     - Reads wait with no non-posted credit left
     - ``gfr_split_issue``
     - ``tb_dr1_race_small``, ``tb_dr1_stall_small``, ``tb_dr2_small``, ``tb_dr3_small`` and 10 more
   * - ``c_bank_queue_mark``
     - A bank write queue holds two writes, its mark
     - ``gfr_bank``
     - ``tb_dr2_small``, ``tb_dr4_small``, ``tb_errors_desc_small``, ``tb_func_reset_64_small`` and 13 more
   * - ``c_commit_wait``
     - A commit waits for its function's safe point
     - ``gfr_reconfig``
     - ``tb_quota_shrink_small``, ``tb_random_live_small``
   * - ``c_tuser_none``
     - An output beat with no error
     - ``gfr_top``
     - ``tb_abort_flush_slots_small``, ``tb_abort_late_reissue_small``, ``tb_abort_policy_small``, ``tb_abort_second_small`` and 33 more
   * - ``c_tuser_poison``
     - An output beat marked poisoned
     - ``gfr_top``
     - ``tb_errors_cpl_small``, ``tb_poison_mid_small``, ``tb_random_init_small``, ``tb_random_live_small`` and 1 more
   * - ``c_tuser_ur``
     - An output beat marked UR
     - ``gfr_top``
     - ``tb_errors_cpl_small``, ``tb_random_init_small``, ``tb_random_live_small``, ``tb_random_small``
   * - ``c_tuser_ca``
     - An output beat marked CA
     - ``gfr_top``
     - ``tb_errors_cpl_small``, ``tb_random_init_small``, ``tb_random_live_small``, ``tb_random_small``
   * - ``c_tuser_abort``
     - An output beat marked abort
     - ``gfr_top``
     - ``tb_abort_flush_slots_small``, ``tb_abort_late_reissue_small``, ``tb_abort_policy_small``, ``tb_abort_second_small`` and 3 more
   * - ``c_tuser_reset``
     - An output beat marked reset
     - ``gfr_top``
     - ``tb_func_reset_64_small``, ``tb_func_reset_egress_small``, ``tb_func_reset_first_cycle_small``, ``tb_live_change_rate_small`` and 2 more
   * - ``c_reset_mid_desc``
     - A function reset is requested while one of its streams is part way through a descriptor
     - ``gfr_top``
     - ``tb_func_reset_64_small``, ``tb_func_reset_egress_small``, ``tb_func_reset_first_cycle_small``, ``tb_live_change_rate_small`` and 2 more
   * - ``c_credit_starved``
     - A stream has reads left and no consumer credit
     - ``gfr_top``
     - ``tb_abort_flush_slots_small``, ``tb_dr1_stall_small``, ``tb_dr5_small``, ``tb_func_reset_64_small`` and 7 more

Seed sweep
----------

``make regress`` runs outside CI. It runs ``random``, ``random_init``, ``random_live``,
``func_reset_storm``, ``abort_storm`` and ``reset_corners`` on the large and small builds over ten
seeds that CI does not use (101 to 110), ``REGRESS_JOBS`` runs at a time (by default the number of
processors), with the testbench builds of ``make test``. Each run prints its result as it ends and
leaves its log in ``build/regress``. The sweep ends with ``N passed, M failed`` and lists each
failed run with the command that repeats it alone. A run that crashes or passes
``REGRESS_TIMEOUT`` seconds (3,600 by default) fails. To sweep other tests, name them in
``REGRESS_TESTS``, for example
``make regress REGRESS_TESTS=cpl_flood_orders REGRESS_SEEDS="$(seq -s ' ' 101 150)"``.

The sweep was last run over seeds 201 to 210 with
``make regress REGRESS_SEEDS="201 202 203 204 205 206 207 208 209 210" REGRESS_JOBS=3``, which took
2 h 11 min on a shared machine, builds included. 119 of its 120 runs passed. ``random_live`` on the
small build failed on seed 209 because of the testbench. Its completer sent a copy of a non-final
completion one DW long whose payload reached the byte count, which is a well-formed final completion
that the engine must take, and counted it as discarded. The completer no longer sends such a copy,
and the run then passes. In every passing run the timeouts, reissues, aborts and late and discarded
completions in the counters agree with the faults that the completer planted, as the ``fault
report`` lines of the logs show, and no reissue followed an issue whose completions had all been
sent before it could expire.

Continuous integration
----------------------

``make ci`` runs lint, elab, test, coverage, formal and mutants in that order. Every step runs even
when an earlier one failed, each prints its own ``N passed, M failed`` line and its wall time, and
the run fails if any step failed. A failure listed in ``dv/known_failures.txt`` is reported but
does not fail its step. Every test runs exactly once: the coverage step reads what the test step
left, and each mutant runs only the test named in its row of the mutant table, against its own
copy of the RTL and without coverage counts.

Each top-level testbench is built once and shared by every test of its build. The test step
first makes the shared builds that the fragments list in ``TEST_BUILDS`` and then starts the
tests, those in ``TESTS_FIRST`` of ``dv/tests/test_list.mk`` first and longest first, so that the
run does not end on one long test. Make passes over a test whose build is still running, so
without the first stage the long tests would start after every unit test.

Verilator only translates a top-level testbench, and the C++ compile runs as a sub-make under the
jobs of ``make -j``, so its files spread over every core that ``.ci/run`` gives (``nproc``). The
files are not grouped into larger units (``--output-groups 0``). Grouped by the build's job count,
one group of the small build took about 1,060 CPU seconds at ``-O2`` and the whole build 1,270.
The model is compiled at ``-O1`` (``TB_OPT_large``, ``TB_OPT_small``), its start-up code without
optimization, and the harness and reference model at ``-O2``. The table gives the CPU seconds
(user and system) of the large build's compile without line counting, with 6 jobs, and of one
run of ``tb_throughput_large``, on a shared machine. The two runs at ``-O1`` and ``-O2`` ran side by
side. The throughput test runs about 300,000 cycles in all.

.. list-table::
   :header-rows: 1

   * - Model optimization
     - Compile
     - ``tb_throughput_large``
   * - ``-O0``
     - 190
     - stopped unfinished after 172, past cycle 80,000
   * - ``-O1``
     - 316
     - 63
   * - ``-O2``
     - 1,027
     - 57

Line counting adds about a third to the large build's compile (414 CPU seconds at ``-O1``), so the
large build's top-level tests count cover points only (see Coverage).

Most unit testbenches run for seconds, so their C++ is compiled at ``-O0`` without grouping. For
``unit_check`` that took the build from 193 to 136 CPU seconds and the run from 15 to 65. The
builds listed in ``VLT_OPTIMIZED`` in the Makefile run for a minute or more unoptimized and take
``-O1`` (``unit_splitter`` ran for 338 CPU seconds at ``-O0`` and 55 at ``-O1``). Each unit build compiles Verilator's runtime again, about 20 CPU seconds, so where ``ccache`` is
installed the Makefile gives it to Verilator's builds (``OBJCACHE``), and ``.ci/run`` installs it.

No test is cut for time, because the test step fits its share of the run (see the README). The
log of each test holds a ``TIME`` line for its build and its run, with wall and CPU seconds, and
each shared testbench build leaves ``build.time`` beside it, one line a stage.
``dv/scripts/test_times.py`` lists them all, longest first, with the CPU time summed per core for 8
and 2 cores.
