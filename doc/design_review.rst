Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan,
and a second time later, by reading alone. Each finding below gives the failing case, its severity,
the fix now in the design (or the reason for none) and the test or run that covers it. A row that
says "not yet covered" has no test that exercises it yet.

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
     - not yet covered (function reset not built)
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
     - not yet covered (function reset not built)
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
     - not yet covered (stream abort not built)
   * - DR-15
     - A reissue still queued in the splitter survives a function reset. Its slot is freed and
       given to another function's read, and the reissue's completion is then written through the
       new owner's block map.
     - critical
     - A function reset cancels the function's queued reissues and unsent cuts before its reset
       event. A stream abort does the same for the stream.
     - Murphi message model (``make model``, tag_lifecycle with its RESET_CANCELS_REISSUE variant);
       RTL not yet built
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
     - not yet covered (function reset not built)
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
