Formal proofs
=============

The formal proofs run on the formal build (``BUILD`` = 2): 8 tags and request slots, 2 streams,
2 functions, 2 banks, a buffer of 2,048 bytes in 8 blocks, and an MRRS of up to 512 bytes. They are
run by SymbiYosys, which reads the RTL through Yosys's ``read_slang``. You start every proof with::

   make formal

Each property prints one ``PASS`` or ``FAIL`` line with its kind, depth and run time when its job
ends, and the run ends with the failures again and a line ``N passed, M failed``. A check that a
later step finds vacuous is printed a second time, as failed, and that verdict is the one counted. A
job that is undecided, times out, crashes or lacks one of its assertions fails every property it
holds. The logs and counterexample traces are written to ``build/work/formal/``.

Property modules
----------------

The properties live in property modules in ``dv/formal/``, which ``gfr_binds.sv`` binds into the
units that own the state. A module reads that state through its ports, and the top-level module
reaches the checker's tag table and the tag pool by hierarchical names. No RTL file is changed.

Every property is written twice in its module. With ``FORMAL`` defined it is an immediate assertion,
the only form that the proofs accept. Otherwise it is a concurrent assertion, which is compiled
into the second simulator's top-level testbench builds (``tb_sim2_small`` and ``tb_sim2_large``)
and checked in the ``smoke``, ``random`` and ``random_live`` tests. A failed concurrent assertion
fails the test.

.. list-table::
   :header-rows: 1

   * - Module
     - Bound into
     - Properties
   * - ``gfr_pool_props``
     - ``gfr_free_pool`` (tag, slot and block pools)
     - ``p4_pool_owned_once``, ``p4_pool_queue_bound``, ``p4_pool_take_unowned``,
       ``p4_pool_release_owned``
   * - ``gfr_bank_props``
     - ``gfr_bank``
     - ``p3_bank_no_overflow``, ``p3_bank_bound``, ``p3_bank_writer_rate``
   * - ``gfr_release_props``
     - ``gfr_release_seq``
     - ``p1_read_beats_once``, ``p1_read_order``, ``p5_head_grant_bound``, and the neighbour
       protocol ``p5_release_issue_free``, ``p5_release_done_live``, ``p5_release_early_live``,
       ``p5_release_eg_done_last``, ``p5_release_credit_room``, ``p5_release_reset_quiesced``
   * - ``gfr_top_props``
     - ``gfr_top``
     - ``p2_live_tag_owned``, ``p2_issue_free_tag``, ``p3_cpl_ready_held``, ``p1_beat_framed``
   * - ``gfr_top_fv`` (proof harness only)
     - none
     - ``p1_byte_once``

``p1_byte_once`` follows a symbolic byte through a symbolic memory, which a simulation has no use
for, so it exists only in the proof harness. In simulation the bytes, their order and their error
marks are checked by the testbench's scoreboard against the reference model, and
``p1_beat_framed`` checks on every stream that only the last beat of a descriptor is partial and
that its bytes start at lane 0. The proof checks ``p1_beat_framed`` in the ``top`` job as well,
under the verdict of ``p1_byte_once``.

Proofs and checks
-----------------

A unit proof takes one unit alone, with its inputs free under the assumptions below, and proves its
invariant for every reachable state by k-induction or by ABC's PDR. The whole top is too large for
induction, so the properties that span units are checked there by bounded model checking from reset,
with the ABC ``bmc3`` engine.

.. list-table::
   :header-rows: 1

   * - Job
     - Harness
     - Engine
     - Kind and depth
   * - ``pool``
     - ``gfr_pool_fv``, one ``gfr_free_pool`` of 8 entries and a queue of 4, as all three pools
       are built in the formal build
     - smtbmc with Yices
     - k-induction, depth 8
   * - ``bank``
     - ``gfr_bank_fv``, one ``gfr_bank`` of the formal build
     - smtbmc with Yices
     - k-induction, depth 12
   * - ``release_order``
     - ``gfr_release_fv``, one ``gfr_release_seq`` of the formal build with its list store
     - ABC ``pdr``
     - unbounded, stopped after 240 s
   * - ``release_wait``
     - ``gfr_release_fv``
     - ABC ``pdr``
     - unbounded, stopped after 240 s
   * - ``top``
     - ``gfr_top_fv``, the whole ``gfr_top``
     - ABC ``bmc3``
     - bounded, depth 40
   * - ``reach_request``
     - ``gfr_top_fv`` with an assertion that no read request is sent
     - ABC ``bmc3``
     - bounded, depth 40

A bounded check that never reaches the stage it is about has checked nothing. The reach job
therefore asserts that no read request is sent, and passes only when the bounded run finds one.
The top-level checks on tags, space and ownership count only when ``reach_request`` passes. The
byte check on the output would need a reach job for an output beat, which lies deeper than the run
can go (see `Limits`_), so ``p1_byte_once`` is always reported as failed, with the reason, even
though its assertion holds to depth 40. The grant bound and the grant order are checked on the
release sequencer alone instead.

The release proof follows a symbolic stream and two symbolic slots, which are chosen freely at the
start and held. When the first slot is appended on the stream, its output beats are recorded, and
a second slot appended on the same stream while the first is open is recorded as well. Each grant
pushed to the output queue for either read must lie within the beats that the read has left and
must carry ``read_last`` exactly when it takes the last of them. A grant for the first slot is
allowed only while the read is open, so no read is granted after its last beat, and no grant for
the second read may come while the first is open. A function reset of the stream ends both reads.

The grant bound counts, for every stream, the cycles in which its head read is done, its credit
count is not zero, its function is not quiesced and ``grant_ready`` is asserted, and resets the
count on a grant of the stream at the output or when any of these ends. The count must stay below
12 cycles.

Assumptions
-----------

The unit proofs assume what the neighbours guarantee, and each assumption is itself asserted where
the neighbour is present: in the top-level check and in simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
     - Where it is asserted
   * - ``pool``
     - A release names only entries in use, a take needs a queued entry, and two takes need two
     - ``p4_pool_release_owned`` at the top, and the pool's own assertions in simulation
   * - ``bank``
     - Over any run of cycles the bank receives at most one write more than there are cycles
     - ``p3_bank_writer_rate`` at the top
   * - ``release_order``, ``release_wait``
     - A read is appended on a slot only when the slot is not in a list, on a stream whose list is
       not being dropped by a function reset. A done names a listed
       slot that is not yet done, and never the slot appended in the same cycle. An early notice
       names a listed slot. The egress finishes a read only after its last grant. A credit return
       never overflows the stream's credit count. A function is reset only while quiesced.
     - ``p5_release_*`` in the second simulator's top-level builds and in the ``top`` job
   * - ``release_order``, ``release_wait``
     - The stream to function map is held and a read carries its stream's function, every function
       weight is 0 or 1, a read has at most 3 output beats, and the consumer holds at most 7
       credits per stream
     - Not asserted. These bound the state of the proof and are limits of it.

The top-level harness starts in reset for two cycles and then leaves reset high. Every input is
free apart from the protocol rules below.

* A descriptor, an AXI4-Lite address or write, and a completion beat presented without ready are
  held, unchanged, until ready.
* A completion header has a byte count of 1 to 4,096 and a DW length of 0 to 1,024, and the packet
  has exactly the beats that its DW length needs (one beat for a length of zero). The tag, status,
  poison, requester ID and lower address are free, so the checker's rejections are exercised.
* The NP credit limit is a cumulative count that rises by at most one a cycle and is never more
  than 128 ahead of the requests sent.
* Credit returns are of 1 to 255 beats, on any stream.

For ``p1_byte_once`` the harness follows one symbolic byte. A stream, a byte offset and a byte value
are chosen freely at the start and held. The descriptor followed is the first one that the intake
queues on that stream, and the offset is assumed to lie inside it. The host memory is a free but
fixed function, which is modelled by assuming that every completion payload byte at the followed
address carries the chosen value. The address of a payload byte is found from the request last
issued under the completion's tag, its byte count and its lower address. Register writes stop once a
descriptor for the followed stream is offered, so no reset or disable can drop the descriptor. This
restriction holds for every check of the top-level run, so no path in it writes a register after
descriptors have been offered on both streams. The byte must then leave on its stream in the first
descriptor, in its beat and lane, with TKEEP set and the chosen value, unless the beat is marked
with UR, CA, abort or reset. Every beat of that descriptor must have full TKEEP except the last,
which must carry TLAST and the descriptor's remaining bytes, and no beat may leave on the stream
before a descriptor is queued.

Results
-------

The figures below were measured with ``make formal`` on a shared machine under heavy load, with two
jobs at once. With the release jobs the whole run took 9 minutes 12 seconds, of which the two
release jobs take their full 240 s each. The pool and bank proofs are full proofs. "Holds to depth
40" means that no counterexample exists within 40 cycles of reset under the assumptions above, and
nothing beyond.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Kind
     - Depth
     - Run time
     - Result
   * - ``p4_pool_owned_once``
     - Every pool entry is in exactly one of the free map, the prefetch queue and the in-use set
     - k-induction
     - 8
     - 7 s
     - Proved
   * - ``p4_pool_queue_bound``
     - The prefetch queue never holds more than its depth
     - k-induction
     - 8
     - 7 s
     - Proved
   * - ``p4_pool_take_unowned``
     - A take never hands out an entry that is in use
     - k-induction
     - 8
     - 7 s
     - Proved
   * - ``p3_bank_no_overflow``
     - A bank's write queue never overflows, so no write is lost
     - k-induction
     - 12
     - 4 s
     - Proved
   * - ``p3_bank_bound``
     - A bank's write queue never holds more than the mark plus the writer's excess (at most 3)
     - k-induction
     - 12
     - 4 s
     - Proved
   * - ``p4_pool_release_owned``
     - No tag, slot or block is freed unless in use
     - bounded
     - 40
     - 307 s
     - Holds to depth 40
   * - ``p2_live_tag_owned``
     - A tag that is active or quarantined in the checker is in use in the tag pool
     - bounded
     - 40
     - 307 s
     - Holds to depth 40
   * - ``p2_issue_free_tag``
     - A tag is issued to the checker only while it is neither active nor quarantined
     - bounded
     - 40
     - 307 s
     - Holds to depth 40
   * - ``p3_cpl_ready_held``
     - ``cpl_ready`` never drops once initialization has ended
     - bounded
     - 40
     - 307 s
     - Holds to depth 40
   * - ``p3_bank_writer_rate``
     - The writer gives a bank at most one write more than there are cycles, over any run
     - bounded
     - 40
     - 307 s
     - Holds to depth 40
   * - ``p1_byte_once``
     - The symbolic byte leaves once, in its place, with its value or its error marking
     - bounded
     - 40
     - 307 s
     - Holds to depth 40, reported as failed (vacuous)
   * - ``p1_read_beats_once``
     - A read's grants add up to its output beats, none goes past them, and none comes after its
       last
     - PDR, and bounded as a separate run
     - 9 (bounded run)
     - 240 s (PDR), 133 s (bounded run to depth 9)
     - Undecided by PDR, reported as failed. Holds to depth 9
   * - ``p1_read_order``
     - Reads of one stream are granted in the order they were appended
     - PDR, and bounded as a separate run
     - 9 (bounded run)
     - 240 s (PDR), 133 s (bounded run to depth 9)
     - Undecided by PDR, reported as failed. Holds to depth 9
   * - ``p5_head_grant_bound``
     - A done head read with credit, on a live function, at an egress that takes grants, is
       granted within 12 cycles
     - PDR, and bounded as a separate run
     - 16 (bounded run)
     - 240 s (PDR), 45 s (bounded run)
     - Fails, counterexample at step 16 (see `Limits`_)
   * - ``reach_request``
     - A read request is sent
     - reach
     - 40
     - 210 s
     - Reached at step 36

Two more faults planted in copies of the RTL were caught by the release harness, with ABC's
``bmc3`` to depth 20. A list that keeps a read's beat count when part of it is granted fails
``p1_read_beats_once`` at step 6 (12 s), and a current stream that never yields its turn to a
ready candidate fails ``p5_head_grant_bound`` at step 16 (16 s).

Two faults planted in copies of the RTL were caught by the unit proofs. A pool that keeps a
released entry in its in-use set fails ``p4_pool_owned_once``, and a bank that performs a queued
write only above its mark, instead of at it, fails ``p3_bank_no_overflow`` at step 3.

The concurrent forms were run in the second simulator with ``make tb_sim2_<test>_<build>``. A
copy of ``gfr_top_props`` with ``p3_cpl_ready_held`` inverted made ``tb_sim2_smoke_small`` fail at
the first cycle after initialization, with the property named in the message.

.. list-table::
   :header-rows: 1

   * - Test
     - Small build
     - Large build
   * - ``smoke``
     - Pass
     - Pass
   * - ``random``
     - Pass
     - Pass
   * - ``random_live``
     - Pass
     - Timed out after 900 s at cycle 155,000, no assertion failed

Limits
------

The top-level bounded run spends 11 cycles in initialization and needs AXI4-Lite writes to enable
a function and a stream before the first descriptor is taken, so the first read request is sent at
step 36. A run of the same harness that asserted that no buffer write occurs found none within 40
steps. The top-level checks therefore see the first requests and the completions that arrive for
them, but no completion that is written, no finished read and no freed tag or block. An ABC run of
the whole top with every input free found no output beat up to step 46, and each further step took
more than 30 seconds, so an output beat cannot be reached within the time that ``make formal`` is
given. ``p1_byte_once`` is therefore not proved. It is listed as a known failure, and the bytes are
checked only in simulation, by the testbench's scoreboard against the reference model.

The release sequencer proofs were run by ABC's PDR for 600 s each on the loaded machine, where the
order proof reached frame 7 and the grant bound frame 10 without a verdict. ``make formal`` gives
each of them 240 s, so they are reported as undecided and listed as known failures. The order
properties were also run by ABC's ``bmc3`` from reset. They hold to depth 9, which took 133 s, and
the run was stopped after another 140 s in step 10. Before the release harness limited the beat and
credit counts, the same run did not finish step 9 within 440 s. A depth of 9 covers a read that is
appended, done and granted in part and in whole, and a second read behind it, but not a full
window of four reads with a fetch from the link store, so these runs are far from a proof.

The bounded run of the grant bound fails at step 16. A read whose bytes complete no output beat (a
read of zero output beats, which the splitter creates for a short read in the middle of a
descriptor) is granted without taking credit or deficit. While the current stream has such reads
at its head, it keeps its turn with a deficit that never falls, and a done head with credit on the
other stream is not granted. In the trace, stream 0 takes the turn at step 8 with a deficit of 4,
is granted a read of 3 beats and then four zero-beat reads in a row with a deficit of 1 left, while
stream 1 has had a done head and credit since step 4. The wait has no limit for as long as
zero-beat reads keep arriving on the current stream. The harness lets the splitter append any
number of zero-beat reads in a row. A splitter that never does so would bound the wait, but no
property of the splitter states it, so this is a weakness of the arbitration that has not been
seen at the top.

The neighbour protocol that the release proofs assume was checked as concurrent assertions in the
second simulator's ``smoke``, ``random`` and ``random_live`` tests of the small build, which
passed, with the credit rule then also requiring a stream number below the build's stream count.
It is also asserted in the ``top`` job, where it holds to depth 40 (156 s), although only the first
appends at step 36 and later are seen there. A rule that a read carries its stream's function
failed in the ``top`` job at step 36, so it was dropped from the protocol and the release harness
builds that field itself. The trace of that failure could not be written, and its cause was not
found. The limits of the release harness on weights, beats and credits are not asserted anywhere
and restrict what the proofs cover.

No read can expire within the 4 cycles between the first request and the end of the run, because a
timeout is at least 10 ticks. So no expiry, reissue, quarantine, stream abort or function reset of
a read in flight is seen, and those paths of ``p2_live_tag_owned`` and ``p2_issue_free_tag`` are
covered by the message model of the tag lifecycle and by the concurrent assertions in the
simulated tests, not by a proof.

The pool proof assumes that a release names only entries in use, which is the half of exclusive
ownership that says nothing is freed twice. Because no read finishes within 40 steps, the
top-level check of that assumption (``p4_pool_release_owned``) sees no release, and the rule is
checked only in simulation.

No unit proof covers the checker's tag table with the tag manager (``p2_live_tag_owned`` and
``p2_issue_free_tag`` across expiry, reissue, quarantine end, stream abort and function reset).
These hold only in the top-level run to depth 40, in the message model of the tag lifecycle and in
simulation.

The reserved space of a read (the block allocator's reservation against what the read can still
receive) has no proof of its own. The unit proofs above show only that a block is never owned
twice, and that a bank's write queue cannot overflow under the writer's rate.
