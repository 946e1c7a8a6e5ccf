Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, a
second time later, by reading alone, and a third time when function reset, stream abort and the
faster issue and release paths were designed, by a reviewer who had only the requirements and the
changed parts of the architecture. The buffer placement and the splitter take path were reviewed
again when they were changed. Each finding below gives the failing case, its severity, the fix now
in the design (or the reason for none) and the test or run that covers it. A row that says "not yet
covered" has no test that exercises it yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A done read waits at its stream's head while the consumer withholds credit for longer than
       the timeout. Its deadline expires and the read is reissued, then the stream aborts, although
       no byte was missing. The same happens when the hand reaches a tag one cycle after its final
       completion was accepted.
     - critical
     - The deadline is disarmed when the read is done, and the checker drops an expiry for a tag
       that expects no more bytes.
     - top-level tests ``tb_dr1_stall`` and ``tb_dr1_race`` (both builds)
   * - DR-2
     - A descriptor at 0x4000_11F0 of 1,000 bytes with MRRS 512: the grants of its 16-byte first
       read and its second read come one cycle apart, and the second fetches the residue before the
       first has written it.
     - critical
     - The egress forwards the residue when a grant follows one of the same stream.
     - top-level test ``tb_dr2`` (both builds)
   * - DR-3
     - Four one-beat completions of a 512-byte read in four cycles: the second reads the tag's
       progress before the first's update is written and is discarded as mis-sized.
     - critical
     - Same-tag forwarding in the checker and same-slot forwarding in the scoreboard from every
       in-flight stage.
     - top-level test ``tb_dr3`` (both builds), checker testbench ``unit_check``, and the Murphi
       cycle model (``make model``, check_pipeline with its FORWARD_WRITTEN variant)
   * - DR-4
     - A 1-byte read at 0xFFF has lower address 0x7F and its byte in payload byte 3. Rotating by the
       full lower address puts it in lane 2 instead of lane 127.
     - critical
     - The writer rotates by the lower address with bits 1:0 cleared.
     - top-level tests ``tb_dr4`` and ``tb_edge_4k`` (both builds), writer testbench
       ``unit_writer``
   * - DR-5
     - A consumer window smaller than a read's output beats never lets the stream become ready, so
       the stream hangs with its blocks held.
     - critical
     - Grants of one beat up to the head read's remaining beats, limited by credits and deficit.
     - top-level test ``tb_dr5`` (both builds, MRRS 4,096, one-beat window)
   * - DR-6
     - A function reset frees the blocks of a read that the egress is still reading. The blocks are
       given to another tenant and then freed a second time by the egress.
     - critical
     - Blocks are freed only after the egress has finished every grant of the function and the
       writer has reported every write accepted before the reset event.
     - top-level test ``tb_func_reset_egress`` (both builds)
   * - DR-7
     - A hardware reset with tags outstanding lets a completion from before the reset be accepted
       by a new read on the same tag, and the NP count restarts against a limit that kept counting.
     - critical
     - The hardware reset is shared with the controller's transaction layer, which drops its
       outstanding reads and restarts its credit limit. A reset of the engine alone is not
       supported.
     - top-level test ``tb_reset`` (both builds)
   * - DR-8
     - A live change of a function's requester ID with reads outstanding makes every later
       completion a wrong-requester discard, so all of them time out.
     - major
     - The requester ID can be written only while the function is disabled with no tag in use.
     - top-level test ``tb_dr8`` (both builds), register testbench ``unit_regs``
   * - DR-9
     - A function reset of an idle stream that clears its credits and drops its queued descriptors
       leaves the consumer and the producer each waiting on the other.
     - major
     - Credits are kept through a function reset, and each discarded descriptor gets its
       slot-return pulse.
     - top-level test ``tb_func_reset_idle`` (both builds)
   * - DR-10
     - Writing each tag entry at issue and at every completion needs 1.05 writes a cycle at the
       throughput target against one write port.
     - high
     - Issue-time and progress fields in separate arrays with a fresh bit, and a block-map copy in
       the egress.
     - top-level test ``tb_throughput_large``
   * - DR-11
     - The latency budget had no slack, and the egress alone needs six cycles after the grant.
     - high
     - An early notice from the checker lets the grant and the block-map read overlap the last
       writes, and the first two host beats of a grant are read together.
     - top-level test ``tb_latency`` (both builds, aligned and unaligned starts)
   * - DR-12
     - Taking all 16 blocks of a 4 KiB read in one cycle from a 512-bit bitmap needs 16 chained
       finds.
     - medium
     - A free-block queue refilled by one find a cycle, and reads collect their blocks one a cycle.
     - synthesis of ``gfr_buf_alloc`` (``make synth-unit``) and ``tb_throughput_large``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - A tag leaves quarantine at its final completion, or at a deadline shorter than the longest
       completion delay, while a completion of the quarantined read can still arrive. That
       completion matches the new read on the tag in requester ID, byte count and lower address and
       is delivered as its data.
     - critical
     - A quarantined tag keeps the count of bytes it still expected and leaves quarantine only when
       late completions have accounted for all of them, or when a quarantine deadline no shorter
       than ``GFR_QUAR_TIME_US`` expires.
     - Murphi message model (``make model``, tag_lifecycle with its QUAR_BY_ACCOUNT variant),
       checker testbench ``unit_check`` (quarantine held until its bytes are accounted) and top-
       level test ``tb_late`` (both builds)
   * - DR-14
     - A halted stream's flush reads take a request slot each and nothing else, so with a stalled
       consumer they can take every free slot and stop all tenants.
     - critical
     - At most two flush reads of a stream are in its list at a time.
     - splitter testbench ``unit_splitter`` (two flush reads held with a stalled consumer) and top-level test ``tb_abort_flush_slots`` (both builds)
   * - DR-15
     - A reissue still queued in the splitter survives a function reset. Its slot is freed and
       given to another function's read, and the reissue's completion is then written through the
       new owner's block map.
     - critical
     - A function reset cancels the function's queued reissues and unsent cuts before its reset
       event. A stream abort does the same for the stream.
     - Murphi message model (``make model``, tag_lifecycle with its RESET_CANCELS_REISSUE variant),
       splitter testbench ``unit_splitter`` (reissue in a reset) and top-level test ``tb_reset_reissue``
       (both builds)
   * - DR-16
     - A UR arrives while an earlier completion's write still waits in its bank queue. The read is
       marked done at once, and the egress reads the block's old contents as good data.
     - critical
     - The checker sends the UR or CA through the writer, so the scoreboard treats it as a report of
       every byte not yet accepted, behind the earlier writes.
     - Murphi cycle model (``make model``, check_pipeline with its UR_AS_REPORT variant) and top-
       level test ``tb_errors_cpl`` (both builds, UR and CA after earlier data)
   * - DR-17
     - The null beat that closes a stream at a function reset is sent without credit. A consumer
       with a full window must drop it or hold TREADY low, which stops every stream.
     - major
     - The null beat waits for a credit and uses it. The stream stays disabled until it has been
       sent.
     - top-level test ``tb_reset_null_beat`` (both builds)
   * - DR-18
     - Back-to-back one-beat completions can arrive every cycle on a Gen5 x16 link. Expiry, abort and
       reset events that need a free cycle in the checker's pipeline then never get one.
     - major
     - Tag state and an all-bytes-received bit are held in flops with their own event port, and
       events are ordered against completions at one pipeline stage. Event items go to the writer
       on their own port, and their reports to the scoreboard on their own lane.
     - checker testbench ``unit_check`` (one completion every cycle for 4,000 cycles with expiries,
       reissues, quarantine ends and a function reset) and writer testbench ``unit_writer`` (an
       item every cycle with 20 % events)

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - The sweep quarantines the last doomed tag of a function, ``sweep_busy`` falls and the free
       step follows at once. If the quarantine were still on its way to the tag manager, the bulk
       free would return the tag while it is still charged, and a late completion could be taken
       as another function's data.
     - critical
     - No change. The quarantine reaches the tag manager two cycles after the sweep, and the
       function free three cycles later at the earliest. The tag manager asserts that every
       quarantine arrives for a tag still charged to the function it names.
     - checker testbench ``unit_check_cases`` (``sweep_busy`` falls after the last quarantine) and
       ``tb_func_reset_64`` (both builds)
   * - DR-20
     - A stream abort dooms 40 tags of a function, and the function is reset a few cycles later.
       Abort end items of the sweep, or of a cancelled reissue, reach the writer after the reset's
       fence and end a read of another function that has taken the freed slot.
     - critical
     - A reset doom overrides an abort doom, so no sweep end item follows the fence, and a cancel
       of a function whose reset event has been taken makes no item.
     - checker testbench ``unit_check_cases`` (cancels at six timings around a reset) and
       ``tb_random_live`` (both builds)
   * - DR-21
     - The last completion of a tag is accepted and has not yet updated its progress when an abort
       dooms the tag and the sweep takes it. The read would be both done and ended with abort.
     - critical
     - No change. Events are decided beside the check stage and see its completion first, so the
       sweep drops the tag.
     - checker testbench ``unit_check_cases`` (expiry from three cycles before to three after the
       final completion)
   * - DR-22
     - The report queue of the writer sits at its hold mark while another function's abort sweep
       ends many reads. The hold stops every event, so a function reset's sweep, which makes no
       report, waits, and its buffer returns late.
     - major
     - The hold stops only events that make a writer item. Reset-doomed tags have their own pick
       and go ahead of abort-doomed ones.
     - checker testbench ``unit_check_cases``
   * - DR-23
     - A read cut before its stream halted is turned into a flush read at the output register. If
       it were not counted, its release would take the stream's flush count below zero, and the
       stream would stop cutting flush reads.
     - major
     - A converted read is counted when it is broadcast and uncounted at its release.
     - splitter testbench ``unit_splitter`` (convert phase) and ``tb_abort_flush_slots`` (both
       builds)
   * - DR-24
     - A halted stream's descriptor is part way through being cut when ``HALT_CLEAR`` takes effect.
       Its remaining reads are read from memory and its first part leaves flushed.
     - major
     - A halt clear waits until the splitter holds no descriptor or read of the stream and the
       stream's queue is empty, so every descriptor taken while halted leaves flushed.
     - top-level test ``tb_halt_clear`` (both builds)
   * - DR-25
     - A function reset frees a flush read's slot while its done still waits behind normal dones
       in the scoreboard. The slot is reused, and the late done marks the new read.
     - major
     - The scoreboard keeps the function of each slot and drops the function's pending flush dones
       at its free step. It asserts that no report or done of the function reaches it afterwards.
     - scoreboard testbench ``unit_scoreboard`` (function-free phase)
   * - DR-26
     - A close grant has left the release sequencer but its null beat still waits in the egress
       when the function is reset again. The stream still reads as open at the free step, and a
       second null beat is sent.
     - minor
     - The release sequencer keeps a close-queued bit per stream until the egress takes the null
       beat, and owes a new one at the free step only with none queued. The egress clears the
       stream's open bit when it takes a close grant.
     - release testbench ``unit_release_close`` (second reset with the first null beat waiting in
       the arbiter, the grant queue and the egress)
   * - DR-27
     - A 512-byte read has poisoned bytes and then expires under the abort policy. The abort's
       error offset could overwrite the poison marking.
     - major
     - No change. Poison is kept per lane in the buffer and read by the egress with the data, so
       bytes below the abort offset keep their poison code.
     - not yet covered (no test combines poison and abort)
   * - DR-28
     - Software lowers a function's timeout from 64 ms to 10 us and resets it. The swept tags are
       quarantined for the new timeout only, while a completion of an old read can still come.
     - major
     - No change. The quarantine lasts at least ``GFR_QUAR_TIME_US``, which the specification
       requires to be no shorter than the longest completion delay.
     - rule of use, in the interface specification
   * - DR-29
     - While an abort sweep holds the report queue near its mark, completion reports of other
       streams wait behind up to 47 entries, which breaks the latency target for them.
     - minor
     - Accepted at first, then fixed as DR-33.
     - ``sweep_latency``
   * - DR-33
     - An abort sweeps 256 reads of one stream while a read of another stream finishes at its
       head with credit and the output idle. The sweep sends an end item every cycle, each
       completion report holds the queue head for a cycle while the items keep coming, and the
       backlog ahead of later completions grows by about one entry per completion. The read's
       first beat leaves up to 39 cycles after its last completion on the large build and 19 on
       the small one, against 16.
     - major
     - The checker takes an event that makes a writer item only in a cycle without a completion
       beat and while the writer's ``rpt_low`` shows at most 2 queued reports, so each item takes
       the head cycle of the missing completion. After 8 cycles without such a cycle one is
       forced, which bounds the sweep at one read in every 9 cycles.
     - ``sweep_latency`` on both builds, ``a_item_beside_completion`` and ``a_item_share``

Review of the buffer placement
------------------------------

The start beat of each read, which spreads one-beat reads over the banks, was reviewed by
working concrete reads through the writer and the egress and by sweeping traffic patterns.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-30
     - A 256-byte read at offset 64 in the large build has 3 host beats in 2 blocks, so a start
       beat of 1 puts host beat 0 at beat 1 of the first block and host beat 1 at beat 0 of the
       second. In the small build a read of 9 host beats with start beat 7 does the same. An egress
       pair read that takes both beats from the first block reads another read's data.
     - major
     - Every buffer address in the writer and the egress, the pair read included, takes the block
       of its own position. Assertions check each write and each bank read against its position.
     - writer testbenches ``unit_writer`` and ``unit_writer_small`` and egress testbenches
       ``unit_egress``, ``unit_egress_small`` and ``unit_egress_formal`` (directed reads of 3 and 5
       host beats on the large build and 9 on the small and formal builds, compared with memory)
   * - DR-31
     - A start beat taken from the first block's number alone follows the allocator. After reset
       the free-block queue is refilled in egress order, so with 64 streams served round-robin
       stream k always gets blocks of one residue modulo 4, and its one-beat reads pile into one
       bank.
     - medium
     - The block bits are mixed with the low bits of a free-running LFSR in the splitter, sampled
       at issue.
     - top-level tests ``tb_split_rate_func_large`` and ``tb_split_rate_func_small`` (0.9947 and
       0.9908 output beats a cycle), and the bank spread check of ``unit_splitter``
   * - DR-32
     - With a round trip of 300 to 900 cycles a one-beat read holds a 256-byte block for the whole
       round trip. By Little's law the 512 blocks of the large build then bound one-beat reads near
       512 / 600 = 0.85 a cycle, whatever the placement.
     - minor
     - Accepted. The bound is set by the buffer size, not the banks, so every one-beat rate is
       given with its round trip.
     - ``tb_throughput_mrrs128_large`` measures one-beat reads at a round trip of 300 to 900 cycles
       (0.7058 output beats a cycle, where the 504 tags open to new reads bound the rate first)

Review of the guard check and the splitter take path
----------------------------------------------------

The protection-information guard check and the change of the splitter's take path were planned
after release 1.0. The splitter's take path had missed the clock in layout, so the splitter now
prefetches tags, slots and blocks, registers its charges and sends reads through a request skid.
Both plans were reviewed by a reviewer who had only the requirements and the whole architecture.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-44
     - A read enters the request skid and its broadcast arms tag T's deadline. The controller
       holds ready low for 25 us against a timeout of 10 us. T expires, the read is reissued, T's
       quarantine expires, and T returns to the pool and goes to a new read C before the first
       request has left. Once it is sent, its completion matches C, and C delivers another read's
       bytes.
     - critical
     - The timer wheel holds a tag whose request is in the skid and stamps its deadline when the
       controller accepts the request. It never expires, and never ends the quarantine of, a held
       tag. A tag quarantined while held gets its quarantine deadline from the acceptance.
     - top-level tests ``skid_ready_low`` and ``skid_abort`` on both builds, the skid state of the
       Murphi tag model, and the timer tests of ``unit_pools`` and ``unit_pools_small`` (requests
       held past their timeout, and a tag quarantined in the skid)
   * - DR-45
     - A read of function F takes tag T, slot 7 and blocks B1 and B2 and waits before the skid,
       because the skid is full or NP credit is at its limit. F is reset. The drop event and the
       hand never see T, the free step returns B1 and B2, and the read then enters the skid and is
       issued for a function already reset, sharing blocks with another tenant.
     - critical
     - A read of the function that has not entered the skid is converted at quiesce into a flush
       broadcast that sends no request, so its tag needs no quarantine. It holds its tag, slot and
       blocks until the free step returns them with the function's charges, and the free step
       waits until the splitter holds no such read. A read stopped while collecting counts only
       the blocks it took.
     - top-level tests ``skid_reset`` and ``skid_reset_np`` on both builds, and the reset and
       reissue in a reset phases of ``unit_splitter`` and ``unit_splitter_small``
   * - DR-46
     - Streams A and B of function F, tag quota 8, 7 held. A is picked at cycle t. B's
       eligibility at t+1 needs A's charge, which exists only as a register then. Exact counts
       leave an add, a compare and the 64-stream pick in one cycle (about 2.2 ns against 1.74 ns),
       and registered eligibility without the add lets F hold 9.
     - major
     - Headroom is registered a cycle ahead. A stream whose function has the read of the last
       cycle in the second pick stage is picked only on a registered flag that shows room for two
       reads of the largest size at the function's MRRS, so a function near its quota issues at
       most one read every two cycles.
     - top-level test ``skid_quota_pair`` on both builds, ``tb_reserve_live_large``,
       ``tb_reserve_live_small``, ``tb_split_rate_func_large`` and ``tb_split_rate_func_small``
   * - DR-47
     - The guard verdict taken in one stage: 16 parities over about 512 masked bits each (9 XOR
       levels), behind a 64-to-1 select of the stream's state and ahead of a zero test and the
       TUSER marking, is about 1.8 to 2 ns against 1.74. The path from the finishing completion
       to the first output beat has no cycle to spare for another stage.
     - major
     - The check is split in two stages that overlap the egress's own. The first works on the
       mixed beat in the queue stage, rotated into output lane order, and combines it with the
       stream's state, which is selected a cycle ahead and written back a cycle later. Its verdict travels with the beat in the output queue or
       the output register. The second tests the syndrome as the beat leaves the output register,
       so no cycle is added and no beat is held.
     - ``make synth-unit UNIT=gfr_egress`` and the unit layout, ``unit_guard`` and
       ``unit_guard_small``, and ``latency_guard`` (every descriptor checked) on both builds
   * - DR-48
     - A checked length is rarely a multiple of the bus width. Descriptors of 4,104 bytes give
       0.85 x 32 / 33 = 0.824 full beats a cycle and descriptors of 520 bytes 0.68, whatever the
       engine does.
     - minor
     - Throughput with the check is measured with descriptors of 16 blocks of 520 bytes and of
       4 blocks of 4,104 bytes, and the interface specification states the bound
       0.85 x F / B for other lengths.
     - ``throughput_guard`` (large build)
   * - DR-49
     - Block 1 fails its guard, and its PI field shares a beat with bytes of block 2 that a
       poisoned completion covers. With the guard as the lowest-priority error code the beat
       carries poison, and the consumer cannot tell that block 1 failed.
     - minor
     - TUSER bit 11 carries the guard verdict beside the error code, and a block is skipped only
       for error codes on its own bytes.
     - ``guard_errors`` (a failure in the beat where the next block's bytes carry poison, UR or
       CA) and ``guard_abort_reset`` (the same with abort) on both builds, and the cover point
       ``c_guard_with_error``

Faults found by tests
---------------------

The faults below were found by failing tests rather than by a review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-34
     - A function is reset while a 4 KiB read of it collects blocks in the splitter and the
       function's done reads hold most of the buffer. The collector waits for blocks that only
       other functions' reads can return, so the splitter stays busy, the reset event waits about
       650 cycles on the small build, and the function's completions are accepted meanwhile. No
       function issues a read in that time, and if the other functions hold too few blocks the
       reset never ends.
     - critical
     - The collector stops taking blocks for a function in reset, and the read leaves with the
       blocks it has and is converted at the ready head. The free step returns those blocks.
     - ``tb_func_reset_egress_small`` (reset done 75 cycles after the write) and
       ``a_dead_collect_quiesced``
   * - DR-35
     - A function is reset while reads of it wait in the splitter's cut queue behind another
       function's 4 KiB read, which waits in the collector for blocks. The reset waits for the
       splitter to drain, so it ends only as other reads return blocks, 1,483 cycles after the
       write on the small build. If the function in reset holds the blocks that read lacks, the
       reset never ends and no function issues a read.
     - critical
     - The reset waits only for reads of the function outside the cut queue. Its reads in the
       queue hold nothing, are cancelled at the head, and those still queued at the free step are
       counted and dropped at the head after the reset as well.
     - ``tb_func_reset_stalled_small`` (reset done 28 cycles after the write), ``a_drop_queued``
       and ``a_queued_held``. The large build's run of the test has not been made yet.
       ``tb_reset_holder_small`` and ``tb_reset_holder_large`` reset the function that holds the
       blocks (reset done read 85 and 275 cycles after the write)
   * - DR-36
     - A grant of a function's stream is made just before the function's reset and waits in the
       release sequencer's grant queue while the egress is stalled. The egress counts a grant only
       when it takes it, so the reset's egress drain passes, the free step returns the read's
       blocks and slot, and the egress then reads the freed blocks and frees them again. A block
       can then be given to two reads. A faster splitter drain made this reachable in
       ``tb_random_live_small``.
     - critical
     - The egress drain also waits while the grant queue holds a grant of the function, which the
       release sequencer flags per function.
     - ``tb_random_live_small`` (``gfr_reconfig`` free-step assertion, ``a_free_row`` and
       ``a_no_double_free``)
   * - DR-37
     - A stream aborts with a 128-byte read outstanding, so its tag is quarantined with a count of
       128. A malformed copy of the read's completion (lower address 0x04 where 0x00 is due, byte
       count 128, payload 128) arrives first, takes the count to zero and frees the tag. The read's
       own completion then finds the tag free, and the tag is given to a new read 112 cycles later.
       Had that completion arrived after the new read's issue, with a fitting byte count and lower
       address, it would have been accepted as the new read's data, so one malformed completion
       lets a tag be reissued while a completion for it can still arrive.
     - critical
     - A late completion is still discarded and counted late, but its payload comes off the count
       only when it is well formed for its read: status SC, the function's requester ID, a byte
       count no larger than the read's length, the lower address that byte count implies, and a
       payload neither empty nor larger than the byte count. None of these depends on the count,
       so late completions in any order still end the quarantine. A malformed completion can only leave the tag waiting for its deadline. An exact
       duplicate of a well-formed completion is still counted twice, as the interface
       specification states.
     - ``unit_check_cases`` and ``unit_check_cases_small`` (malformed copies with a wrong lower
       address, a byte count 4 over the read with and without a matching lower address, a payload
       one DW too long and a wrong requester ID, then the read's own completions, and a read's
       late completions in reverse order), ``unit_check`` and ``unit_check_small`` (random
       malformed copies against the reference model), and ``a_malformed_late_keeps_count``. The
       top-level ``abort_late_copy`` on both builds (the copy and the two real completions count
       late, nothing is captured, and a further completion finds the tag freed by its count)
   * - DR-38
     - A function is reset while the output is stalled under a data beat of its stream 13, and the
       function's last grant has already been turned into beats that wait in the output queue. The
       egress busy count of the function drops with the token that ends the grant, not with its
       last beat, so the egress drain passes and ``RESET_DONE`` is raised 55 cycles after the
       write with the beat still held at the port (``tb_reset_corners_small``, seed 103).
     - major
     - The egress also counts each function's beats from their token until they leave the port,
       null beats aside, and the function stays busy until that count is zero.
     - ``tb_reset_corners_small`` (seed 103 and the CI seed), ``unit_egress_small`` and the
       egress assertion that a data beat at the port keeps its function busy
   * - DR-39
     - In the large build's abort storm (seed 105), streams 3 and 63 are armed for a dropped read
       and its dropped reissue while idle (stream 63 has no read from cycle 142,935 to 194,420).
       Their next reads are dropped near cycle 194,440, reissued near 200,840 and expire a second
       time near 207,506, within the two-tick bound. The test had already stopped expecting an
       abort on these streams, because it timed the four-timeout wait of its final close from the
       arm and not from the drop, so the abort-marked beats were checked as normal data and
       reported as leaving before the reissue's data.
     - none (testbench)
     - No design change, since the engine kept the deadline rule. The test now times the wait
       from the drop and notes each stream it stops expecting an abort on.
     - ``tb_abort_storm_large`` (seed 105) and ``tb_abort_storm_small``
   * - DR-40
     - A function is reset while the controller withholds NP credit. A read of another function
       waits in the splitter's output register for credit, and a read of the function in reset
       waits in the ready queue behind it. The reset event waited until the splitter held no read
       of the function, so the doom reached the checker only after credit came back, about 230
       cycles after the write, and the function's tags accepted completions until then (157
       cycles after the write in one run of ``tb_func_reset_storm_small``, seed 108), where the
       specification allows 64. The read behind was broadcast as a flush once it reached the
       output register and was never offered to the controller.
     - critical
     - The reset event goes to the checker at once, and the checker takes the doom two cycles
       later without waiting for an item slot. The fence follows in an item slot. A read of the
       function issued after the doom is doomed at issue unless it is a flush, so the reset waits
       for the splitter only before its free step.
     - ``tb_func_reset_storm_small`` (seeds 106 and 109 and the CI seed),
       ``tb_abort_storm_large``, ``unit_check_cases`` and ``unit_check_cases_small`` (a doom
       under a held report queue, then a read and a flush issued after it), ``unit_regs_small``
       (the reset event while the splitter is busy, the free after it), and the top-level checks
       ``p2_tags_reset_doom_soon``, ``p2_tags_reset_issue_doomed`` and ``p2_reset_tags_doomed``
   * - DR-41
     - Consumer credit returns arrive while the engine initializes after the hardware reset. The
       release sequencer registered and counted every return from the release of its synchronized
       reset, so a stream could start with credits that the specification says are ignored.
     - major
     - The top passes a credit return to the release sequencer only once its end of
       initialization is set, in the same cycle as ``cpl_ready`` and the other readies.
     - ``init_credits_ignored`` in ``make formal`` (a return in any cycle before the end of
       initialization is not counted) and the credit returns during initialization of
       ``tb_reset_corners_large`` and ``tb_reset_corners_small``
   * - DR-42
     - A function holds six tags against a tag quota of 6, one of them a read whose completion
       was dropped. The read expires and its old tag is quarantined and uncharged. Before its
       reissue takes a new tag, a new read of the function is picked against five charged tags,
       and once the reissue takes its tag the function holds seven (``tb_reserve_live_small``,
       seed 41).
     - major
     - The splitter counts, per function, the reissues that hold no tag yet, from their arrival
       to their tag take or drop, and adds them to the tags held in the quota headroom. The
       interface specification states that such a read still counts against its quota.
     - ``tb_reserve_live_large``, ``tb_reserve_live_small``, ``tb_reserve_reissue_large`` and
       ``tb_reserve_reissue_small``
   * - DR-43
     - A function is given a block quota of 1, or one of its streams a block limit of 1, with an
       MRRS of 4,096 bytes. Every read needs 16 or 17 blocks and never fits, so no read of the
       function or stream is ever issued and its descriptors wait forever, although both settings
       are in their ranges.
     - major
     - A function or stream that holds no blocks and has none reserved takes its next read
       whatever its size, so it runs one read at a time above its quota or limit. The interface
       specification states the rule.
     - ``tb_quota_below_read_large`` and ``tb_quota_below_read_small``
   * - DR-50
     - A descriptor of 1 to 31 bytes at host offset 1, alone at its stream's head with credit and
       an idle output, sends its only beat 17 cycles after the completion that finishes it. The
       first host beat of an unaligned read was taken by a token that wrote only the residue, so
       a read of one host beat left from the residue a cycle later.
     - major
     - The egress marks the lone host beat of a one-beat unaligned descriptor and reads, zero-fills
       and frames it in one token.
     - ``tb_latency_shapes_large``, ``tb_latency_shapes_small`` and the first-beat phase of
       ``unit_egress`` and ``unit_egress_small``
   * - DR-51
     - A stream aborts and another function is reset while completion beats arrive in every
       cycle. The checker forced a sweep item into a report slot after 8 cycles without a free
       one, which delayed the completion reports behind it, and a read at another stream's head
       sent its first beat 17 cycles after its finishing completion.
     - major
     - An abort's end item leaves the checker only in a gap of the completion reports, and the
       writer reports it only in a cycle in which no completion report leaves. Under an accepted
       one-beat completion in every cycle there is no gap, and the sweep waits (listed in the
       README's known issues). Replaced by the fixes of DR-58 and DR-59.
     - ``tb_sweep_cpl_latency_large``, ``tb_sweep_cpl_latency_small``, the report-gap cases of
       ``unit_check`` and ``unit_writer_end``; ``tb_sweep_saturated_large`` and ``tb_sweep_saturated_small`` fail
       and are listed
   * - DR-52
     - Two copies of an expired read's late completions, each one DW short of its 64-byte
       boundary, arrive before the genuine ones. Each copy was subtracted from the quarantined
       tag's count, the tag returned to the pool before its last completion, and that completion
       could be accepted as the data of the tag's next read.
     - critical
     - A late completion counts only if a non-final one ends on a 64-byte boundary, and the
       interface specification's late test states the rule.
     - ``tb_late_short_copy_large``, ``tb_late_short_copy_small`` and the late short copy case
       of ``unit_check``
   * - DR-53
     - With one NP credit, a stream's second reissue takes its new tag but waits for credit while
       the stream aborts. It was presented about a thousand cycles after the abort, spending a
       tag, a credit and a request whose completions were discarded.
     - major
     - A reissue takes its new tag only when NP credit and skid room are kept for it, and enters
       the skid two cycles later, so a halted stream's waiting reissue holds no tag and is
       cancelled at the tag step with the abort code.
     - ``tb_abort_reissue_wait_large``, ``tb_abort_reissue_wait_small`` and the halted reissue
       phases of ``unit_splitter``, ``unit_splitter_small`` and ``unit_splitter_formal``
   * - DR-54
     - A function reset under traffic with low tags outstanding stopped the simulation on
       ``a_sweep_doomed``: the event stage held a fence whose stale tag field matched the swept
       tag. The same compare withheld a tag from the sweep pick for a cycle.
     - minor
     - The event stage keeps a flag for events that carry a tag, and the assertion and the pick
       mask compare the tag only for those.
     - ``tb_reset_traffic_asserts_large`` and ``tb_reset_traffic_asserts_small`` (seed 2), and
       the stale fence tag case of ``unit_check``
   * - DR-55
     - Writes of 2, 3, 0x100 and 0xFFFFFFFE to ``ST_SH_POLICY`` read back 0, 1, 0 and 0, so a
       driver that writes any nonzero value for abort gets reissue for even values.
     - major
     - The policy is stored from the merged write clamped to its range, as every other shadow is.
     - ``tb_policy_clamp_large``, ``tb_policy_clamp_small``, ``unit_regs`` and
       ``unit_regs_small``
   * - DR-56
     - A descriptor for a function's stream taken 3 cycles after a ``FN_CTRL`` reset write's
       handshake was dropped as disabled (cause 6) instead of malformed (cause 7), because the
       write cleared the enables before reset busy reached the intake.
     - minor
     - Reset busy is raised in the cycle in which the write clears the enables.
     - ``tb_reset_write_desc_large``, ``tb_reset_write_desc_small``, ``unit_reset_intake`` and
       ``unit_reset_intake_small``
   * - DR-57
     - A descriptor of 128, 145 or 600 bytes at offset 385 of a 512-byte block (large build), or of
       32, 49 or 600 bytes at offset 481 (small build), with MRRS 512, sends its first beat 17
       cycles after the completion that finishes it when its first read, which holds only the
       descriptor's first host beat, finishes after the second. The first read's job was a lag
       token that only wrote the residue, and the second read's first token, a cycle behind it,
       emitted the beat. The one-beat case of DR-50 covered only a descriptor of one read.
     - major
     - While its job queue is empty, the egress takes the first token of a grant in its lookup
       cycle: the lag token of such a first read, and host beat 0 of the stream's next grant, which
       emits the beat. The bank request is decided from single bits kept with the read's facts and
       outcome.
     - ``tb_latency_late_first_large`` and ``tb_latency_late_first_small`` (328 and 270 shapes,
       worst 16 cycles, where 161 and 129 of them took 17 before the fix), and the late first-read
       phase of ``unit_egress``, ``unit_egress_small`` and ``unit_egress_formal`` (eight shapes at
       eight placements, the first read's completion sent after the second's)
   * - DR-58
     - Under an accepted one-beat completion in every cycle, as from a controller that drains its
       own completion buffer, a stream aborts with 32 reads outstanding, a function with 64 reads
       outstanding is reset and another read expires. The checker sent an abort's end item only
       in a gap of the completion reports and held up to two, and while one waited it took no
       cancel, reset fence, expiry or further end, and the writer held events while four ends
       waited in its end queue. Reset busy cleared 5,716 cycles after the register write (2,215
       on the small build) and the reissue was presented 5,458 to 5,958 cycles after its deadline.
     - critical
     - An abort's end item leaves on ``cwe`` at once, like a reset or fence item, and the writer
       queues every item in its one report queue, in order. The report gap, the held ends,
       ``item_busy`` and the writer's end queue are gone, and ``rpt_hold`` follows the queue's
       fill alone. A function's fence is decided no earlier than the cycle in which its reset doom
       reaches the tag table, so no end of the function follows it (``a_nothing_after_fence``).
     - the flood case of ``unit_check_cases`` and ``unit_check_cases_small``, the end items of
       ``unit_check`` and ``unit_check_small``, ``unit_writer_end``, ``unit_writer_end_small``,
       ``tb_sweep_saturated_large``, ``tb_sweep_saturated_small``, ``tb_flood_reset_expiry_large``,
       ``tb_flood_reset_expiry_small``, ``tb_flood_short_reads_large`` and
       ``tb_flood_short_reads_small``
   * - DR-59
     - In the same flood a probe read of one bus beat at stream 0's head, with credit, whose
       completion came once the output had been quiet for 8 cycles, sent its first beat 18 to 19
       cycles (large) and 17 to 20 cycles (small) after that completion. The writer released one
       report a cycle, so reports that bank reads had held up stayed queued while completions kept
       arriving.
     - major
     - The writer releases the head of its report queue and the entry behind it in one cycle,
       each once it is closed and its writes are performed, on two report lanes. Two completions
       of one slot leave as one report, other pairs of one slot and two fences leave a cycle apart.
       The readiness of both entries is worked out a cycle ahead, so the release keeps the clock.
       The scoreboard scores a report on each lane in every cycle, with two copies of its progress
       array per read port and a table of which lane wrote each slot last, and the release
       sequencer and the egress take a read-done message on each of two lanes.
     - ``unit_writer`` and ``unit_writer_small`` (the release rule checked in every cycle),
       ``unit_writer_end``, ``unit_writer_end_small``, the ``writer_free`` proof
       (``p3_writer_report_written``, ``p3_writer_report_lanes``), ``unit_scoreboard``, ``unit_scoreboard_small``,
       ``unit_release_lanes``, ``unit_release_lanes_small``, ``tb_cpl_flood_orders_large``,
       ``tb_cpl_flood_orders_small``, ``tb_sweep_cpl_latency_large``,
       ``tb_sweep_cpl_latency_small`` and the probes of the four flood tests of DR-58
   * - DR-60
     - Every stream of one function busy on one-beat reads, completions after 40 to 80 cycles. A
       stream whose next reads are done when its turn comes is granted them back to back, so both
       jobs in the egress queue belong to it and neither may pass the other. Its reads hit bank 0
       in three consecutive cycles while completions of other reads write that bank. The bank went
       busy as soon as two writes were queued and refused the read in two cycles, although no
       third write came in the second, and the output lost both cycles (0.9921 beats a cycle on
       the large build instead of one).
     - minor
     - The writer shows the banks the writes that its output register takes at the next edge. A
       bank goes busy only when its queue would pass the mark with the next cycle's writes, or a
       queued write reaches its age limit, and the busy flag still leaves a register. The queue
       still holds at most two writes from the writer.
     - ``unit_bank_run`` and ``unit_bank_run_small`` (a read is refused only in a cycle that
       starts with two queued writes and brings a third), the ``bank`` proof, ``tb_split_rate_func_large``
       and ``tb_split_rate_func_small``
   * - DR-61
     - One-beat reads on streams 7, 6 and 5, at their heads with credit, whose completions finish
       them in consecutive cycles c, c+1 and c+2 with the output otherwise quiet. Stream 7 leaves
       at c+16, stream 5 at c+18 and stream 6 at c+20, and the output is idle at c+17 and c+19.
       The release sequencer loads an early-noticed stream as its candidate in rotation order and
       keeps it until a done pick displaces it, while the done request of stream 6 is registered
       two cycles after its done.
     - minor
     - None yet. The interface specification's latency rule holds in the case, because another
       read's beat is on the output. The architecture's budget of one output beat a cycle with no
       gap between reads or streams is missed, and the case is listed in the known issues.
     - ``tb_finish_trains_large`` and ``tb_finish_trains_small``, listed in the known failures
   * - DR-62
     - A one-beat read at stream 0's head, with credit and the output quiet, finishes 7 cycles
       after a read of another stream whose bytes all go into its descriptor's next read, so that
       this read sends no beat of its own. Its first beat leaves 17 cycles after the completion
       that finishes it.
     - minor
     - None yet. The requirement sets 16 cycles with no exception. The case is listed in the
       known issues.
     - ``tb_latency_neighbours_large`` and ``tb_latency_neighbours_small``, listed in the known
       failures, and seeds 617, 657 and 683 of ``tb_cpl_flood_orders_small``
