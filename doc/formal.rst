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
units that own the state. A module reads that state through its ports. The tag properties span the
checker's tag table and the tag manager, so their module is bound into ``gfr_top`` and its ports
reach both units by hierarchical names. No RTL file is changed.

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
     - ``p1_read_beats_once``, ``p1_read_order``, ``p1_grant_queue_order``,
       ``p5_head_grant_bound``, and the neighbour
       protocol ``p5_release_issue_free``, ``p5_release_zero_first``, ``p5_release_done_live``,
       ``p5_release_early_live``, ``p5_release_eg_done_last``, ``p5_release_credit_room``,
       ``p5_release_reset_quiesced``
   * - ``gfr_tag_props``
     - ``gfr_top`` (tag manager and the checker's tag table)
     - ``p2_live_tag_owned``, ``p2_issue_free_tag``, ``p2_reset_tags_doomed``, and the links
       between the two units ``p2_tags_release_linked``, ``p2_tags_free_linked``,
       ``p2_tags_quar_linked``, ``p2_tags_quar_end_linked``, ``p2_tags_quar_waiting``,
       ``p2_tags_issue_taken``, ``p2_tags_slot_free_done``, ``p2_tags_slot_free_owner``,
       ``p2_tags_reset_drained``, ``p2_tags_reset_doom_soon``, ``p2_tags_reset_issue_doomed``
   * - ``gfr_space_props``
     - ``gfr_check_verdict``
     - ``p3_write_in_read``, ``p3_progress_falls``, and the rule ``p3_space_progress_held``
   * - ``gfr_top_props``
     - ``gfr_top``
     - ``p3_cpl_ready_held``, ``p1_beat_framed``
   * - ``gfr_egress_props``
     - ``gfr_egress``, in simulation and in the ``egress`` job only
     - ``p1_eg_beat_granted``, ``p1_eg_grant_framed``
   * - ``gfr_split_props``
     - ``gfr_req_splitter``
     - ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_address``, ``p1_cut_framed``,
       ``p1_cut_bounds``, ``p1_cut_queue_fit``, ``p3_reserve_beats``, ``p3_reserve_covers``,
       ``p3_reserve_kept``, ``p3_reissue_same``
   * - ``gfr_writer_props``
     - ``gfr_top`` (the writer's ports and the banks' memory ports), and in the proof the harness
       ``gfr_writer_fv``
     - ``p3_writer_byte_place``, ``p3_writer_byte_once``, ``p3_writer_byte_lands``, and the rules
       of its inputs ``p3_writer_in_frame``, ``p3_writer_in_live``, ``p3_writer_in_fits``,
       ``p3_writer_in_lane_once``, ``p3_writer_issue_owned``, ``p3_writer_end_idle``
   * - ``gfr_top_fv`` (proof harness only)
     - none
     - ``p1_byte_once``, ``p3_cpl_ready_kept`` and its helper ``ready_units_done``, and the
       initialization checks ``init_ports_closed`` and ``init_credits_ignored``
   * - ``gfr_init_fv`` (proof harness only)
     - none
     - ``init_state_planted``

``p1_byte_once`` follows a symbolic byte through a symbolic memory, which a simulation has no use
for, so it exists only in the proof harness. In simulation the bytes, their order and their error
marks are checked by the testbench's scoreboard against the reference model, and
``p1_beat_framed`` checks on every stream that only the last beat of a descriptor is partial and
that its bytes start at lane 0. The ``top`` job asserts ``p1_beat_framed`` through the binds, but
no beat leaves within its depth, and ``p1_byte_once`` checks the framing of the followed
descriptor's beats itself.

Proofs and checks
-----------------

A unit proof takes one unit, or a pair of units that share state, with its inputs free under the
assumptions below, and proves its invariant for every reachable state by k-induction or by ABC's
PDR. A unit check that PDR does not decide is run as a bounded check from reset instead. The whole
top is too large for induction on anything but its initialization flags, so the rules between
units are checked there by bounded model checking from reset, with the ABC ``bmc3`` engine.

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
   * - ``tags``
     - ``gfr_tags_fv``, one ``gfr_tag_mgr`` and one ``gfr_check_tags`` of the formal build
     - smtbmc with Yices
     - k-induction, depth 4
   * - ``space``
     - ``gfr_verdict_fv``, one ``gfr_check_verdict`` of the formal build
     - smtbmc with Yices
     - k-induction, depth 4
   * - ``release_order``
     - ``gfr_release_fv``, one ``gfr_release_seq`` of the formal build with its list store, and
       a shadow of every stream list
     - smtbmc with Bitwuzla
     - k-induction, depth 1
   * - ``egress``
     - ``gfr_egress_fv``, one ``gfr_egress`` of the formal build
     - smtbmc with Bitwuzla
     - k-induction, depth 1
   * - ``release_wait``
     - ``gfr_release_fv``
     - ABC ``bmc3``
     - bounded, depth 20
   * - ``top``
     - ``gfr_top_fv``, the whole ``gfr_top``, without ``p1_byte_once``
     - ABC ``bmc3``
     - bounded, depth 40
   * - ``init``
     - ``gfr_init_fv``, two copies of ``gfr_top_fv`` with ``GFR_ENABLE_START``, compared at the
       start of the byte check
     - Boolector's ``btormc``
     - bounded, depth 32
   * - ``init_credits``
     - ``gfr_top_fv`` with ``init_credits_ignored`` only
     - Boolector's ``btormc``
     - bounded, depth 12
   * - ``reach_request``
     - ``gfr_top_fv`` with an assertion that no read request is sent
     - ABC ``bmc3``
     - bounded, depth 40
   * - ``ready``
     - ``gfr_top_fv``, the whole ``gfr_top``, with ``p3_cpl_ready_kept`` only
     - smtbmc with Yices
     - k-induction, depth 2
   * - ``split``
     - ``gfr_split_fv``, one ``gfr_req_splitter`` of the formal build, without
       ``p1_cut_address`` and ``p3_reissue_same``
     - ABC ``bmc3``
     - bounded, depth 19
   * - ``reach_cut``
     - ``gfr_split_fv`` with an assertion that no descriptor of two or more reads ends at the
       issue port
     - ABC ``bmc3``
     - bounded, depth 19
   * - ``split_order``, ``split_front``, ``split_cut``, ``split_reserve``, ``split_reissue``,
       ``split_bounds`` (``make formal-full``)
     - ``gfr_split_fv`` with the invariants of the splitter's state (see `Byte order by parts`_),
       one group of them proved in each job
     - smtbmc with Yices
     - k-induction, depth 1
   * - ``reach_reissue`` (``make formal-full``)
     - ``gfr_split_fv`` with an assertion that no reissue is sent
     - ABC ``bmc3``
     - bounded, depth 26
   * - ``split_address`` (``make formal-full``)
     - ``gfr_split_fv`` with ``p1_cut_address``
     - ABC ``bmc3``
     - bounded, depth 19
   * - ``reach_output`` (``make formal-full``)
     - ``gfr_top_fv`` from step 31, with an assertion that the symbolic byte never leaves
     - Boolector's ``btormc``
     - bounded, steps 34 to 39
   * - ``byte`` (``make formal-full``)
     - ``gfr_top_fv`` from step 31, with ``p1_byte_once`` only
     - Boolector's ``btormc``
     - bounded, depth 40 (71 from reset), last step only
   * - ``reach_deep`` (``make formal-full``)
     - ``gfr_top_fv`` from reset, with an assertion that the symbolic byte never leaves
     - ABC ``bmc3``
     - bounded, depth 56
   * - ``byte_deep`` (``make formal-full``)
     - ``gfr_top_fv`` from reset, with ``p1_byte_once`` only
     - ABC ``bmc3``
     - bounded, depth 53
   * - ``writer``
     - ``gfr_writer_fv``, one ``gfr_buf_writer`` and one ``gfr_buffer`` of the formal build, with
       its helper invariants
     - smtbmc with Bitwuzla
     - k-induction, depth 4
   * - ``reach_write``
     - ``gfr_writer_fv`` with an assertion that the followed byte never reaches its bank
     - ABC ``bmc3``
     - bounded, depth 8

A bounded check that never reaches the stage it is about has checked nothing. The reach job
therefore asserts that no read request is sent, and passes only when the bounded run finds one.
The top-level checks on tag links, space and ownership count only when ``reach_request`` passes.
The byte check runs in ``make formal-full`` only (see `Start of the byte check`_). There it counts
only when its reach job finds the symbolic byte on the output within the same depth, and, for the
run from step 31, only when ``init_state_planted`` passes. The grant bound and the grant order are
checked on the release sequencer alone instead.

The release proof follows a symbolic stream and two symbolic slots, which are chosen freely at the
start and held. When the first slot is appended on the stream, its output beats are recorded, and
a second slot appended on the same stream while the first is open is recorded as well. Each grant
pushed to the output queue for either read must lie within the beats that the read has left and
must carry ``read_last`` exactly when it takes the last of them. A grant for the first slot is
allowed only while the read is open, so no read is granted after its last beat, and no grant for
the second read may come while the first is open. A function reset of the stream ends both reads.
A third check follows one grant, chosen freely as it is pushed, through the two-entry output
queue. It must leave the port unchanged, after the grants queued ahead of it and no others
(``p1_grant_queue_order``).

The order proof closes by induction in one step with the help of a shadow list. For every stream
the harness keeps the slots and remaining beats of its reads in append order, moved by the list's
own registered append, its registered grant and its function reset. The following invariants,
proved in the same job, tie the sequencer's state to the shadow:

* The window count plus the reads held in the link RAM equals the shadow's length, the window holds
  at most four reads, and reads sit in the RAM only behind a full window
  (``release_list_counted``).
* The window places from the head hold the shadow's first reads, slot and beats, except a place
  whose read is on its way from the RAM, and no place past the count is filled
  (``release_list_window``).
* A read in the fetch pipeline is the shadow's read at the place that it will land in, which is the
  fourth place while the RAM is read and the third or the fourth when it returns
  (``release_list_fetch``).
* The link RAM word of every read two places ahead of a read behind the window holds that read's
  slot and beats (``release_list_links``), and the tail registers hold the shadow's last two
  slots (``release_list_tail``).
* Every listed read is on one stream, once, is live in the property module's view and has not had
  its last grant, and the registered append names a live slot that is in no list
  (``release_list_apart``, ``release_list_append``).
* The registered grant names one stream, the current stream and the candidate are one-hot
  (``release_list_pop``, ``release_turn_onehot``).
* Each stream's registered head place is the one-hot of its head index, moved on by one when the
  registered grant takes the head out (``release_list_head``).
* The first followed read is open when, and only when, it is listed on the followed stream or about to be
  appended there, with the beats that the property module counts. The second one is listed while
  open, with its beats, and behind the first while both are open (``release_track_first``,
  ``release_track_second``, ``release_track_order``).
* The property module's queue count matches the output register and the spare, and the followed
  grant sits in the one that its place gives (``release_queue_placed``).

The order proof leaves the function weights, the beats of a read and the credit counts free. Only
the grant bound limits them.

The egress proof takes one ``gfr_egress`` with every input free under the rules in `Assumptions`_.
The property module counts, for every stream, the beats granted and not yet sent. A beat may
leave on a stream only while that count is not zero (``p1_eg_beat_granted``). It also follows one
grant on a symbolic stream, chosen freely when it is taken. At the take it records the beats owed
ahead of the grant, the grant's beats, and the framing that its read gives: the last beat of the
last grant of a descriptor's last read carries TLAST and the descriptor's remaining bytes
(counted from lane 0 of the output, from the read's place in the descriptor), a null beat carries
TLAST and no bytes, and every other beat is full with no TLAST. The grant's beats must then be the
next beats on its stream after those owed ahead of it, and each must be framed as recorded
(``p1_eg_grant_framed``). A beat that leaves early or late, a beat too many or too few in any
earlier grant of the stream, or a framing error moves a TLAST or a partial TKEEP off its place,
and the check fails. The bytes in a beat are not followed. In simulation the property module
keeps the beats and framing of every grant of every stream in a queue and checks each beat
against the oldest.

The egress proof closes by induction in one step with the following invariants, proved in the
same job:

* The stored facts of every live read have the shape that the splitter gives them, and agree with
  the release sequencer's output beats and the property module's record (``eg_info_kept_a``).
* An open read in the harness is live and granted and has beats left (``eg_reads_kept_a``).
* Every read ends once, after its last grant, and no job of it follows its end in the grant
  lookup, the job queue, the token register, the release stage or ``eg_done``
  (``eg_ends_kept_a``).
* Every job in the queue matches the stored facts of its read, with its first and end host beats
  inside the read, and the head's sequencer position inside its job (``eg_jobs_kept_a``).
* The grant lookup holds a taken grant of a live read whose stored facts were read, with the beats
  that the harness left it, and each stream's next host beat is where the beats granted so far
  leave it (``eg_lookup_kept_a``, ``eg_next_kept_a``).
* The beats between the sequencer and the port match ``pending_out``, stay within the output queue
  and register, and the data and sideband queues move together (``eg_out_counted_a``).
* The followed stream's beats in the output register, the output queue, the mixed-beat and mix
  registers, the token register, the job queue (counted from each job's position) and the grant
  lookup add up to the count that the property module keeps (``eg_owed_counted_a``), and the
  followed grant sits just after the beats owed ahead of it, framed as recorded, wherever its
  beats are (``eg_follow_placed_a``).

The grant bound counts, for every stream, the cycles in which its head read is done, its credit
count is not zero, its function is not quiesced and ``grant_ready`` is asserted, and resets the
count on a grant of the stream at the output or when any of these ends. The count must stay below
14 cycles. This is the longest turn that the other stream can hold at a weight of 1 (a quantum of
4 beats), which is 8 grants when each one-beat grant follows a read of zero output beats, plus the
cycles in which the turn is handed over.

The tag proof joins the tag manager, with its tag and slot pools, to the checker's tag table, and
proves that a tag that is active or quarantined in the table is in use in the tag pool
(``p2_live_tag_owned``) and that the table is given a new read only on a tag that is neither
(``p2_issue_free_tag``). Together they state P2, because the checker accepts a completion only for a
tag that is active, and a quarantined tag takes its late completions until the quarantine ends.

Three rules on a function reset are checked in the ``top`` job only, because with them the ``tags``
job's induction did not finish within 2,700 s. A function's reset doom reaches the tag table within
functions + 3 cycles of the start of its reset (``p2_tags_reset_doom_soon``). From the doom to the
function's free, every read of the function reaches the table doomed or with all its bytes
(``p2_tags_reset_issue_doomed``). After the doom, every active tag of the function that still
expects bytes is doomed, so it takes no completion (``p2_reset_tags_doomed``). Together they show
that a function in reset takes completions only in the first few cycles after its reset starts,
well inside the 64 cycles that the interface specification allows, whatever the splitter still
holds. The
harness leaves every input of both units free. The pipeline registers between them, in the
checker's event stage and its output stage, are not in the harness. Instead their behaviour is
assumed as the link rules below, and the same rules are asserted at the top, where those registers
are present. The pool invariants that the ``pool`` job proves are assumed in this job, and the
pool's release rule is proved here as ``p4_pool_release_owned``, which the ``pool`` job assumes.
This is sound because a pool invariant in one cycle depends only on the releases of earlier cycles.
Further invariants of the harness, proved in the same job, strengthen the induction:

* A table entry is never both active and quarantined.
* A tag charged to a function is in use.
* An active tag is charged to the function that the table records, and a tag taken for issue is
  charged to the function it was taken for, in use, and neither active nor quarantined.
* A quarantined tag is uncharged once its quarantine has reached the manager.
* A slot in use that owns a tag holds that tag in the manager's slot map, the tag is charged to
  the slot's function and is taken or active, and no two such slots own the same tag.

The tag manager registers an allocation before it writes the slot's function and clears its
reissue bit, and in the cycle after the allocation its readers take the function and the map
choice from that register. The harness reads a slot the same way, in these invariants and in the
rules on reissue and slot free. Read directly, ``slot_func`` and ``reissued`` still hold the slot's
previous owner in that cycle, which made the slot map invariant false and failed the induction
step.

The space proof takes the checker's verdict stage alone. It proves that the writer item of an
accepted or ended completion covers only bytes of the read, counted from the lane of the read's
first host beat (``host_off`` plus ``bytes`` is at most that lane plus the read length), which is
``p3_write_in_read``, and that a completion never raises the count of bytes that its read still
expects (``p3_progress_falls``). It assumes that the stored count of an active tag that is not
fresh is at most its read length, and the two properties keep that rule true from one completion
to the next. The splitter reserves blocks for the host beats of the read from that lane, and its
own simulation assertion in ``gfr_split_issue`` and ``p3_reserve_covers`` (see `Byte order by
parts`_) check that the read's start beat and host beats fit in them, so an accepted byte always
lands in a block that its read owns.

Byte order by parts
-------------------

The first invariant (every descriptor byte leaves exactly once, in stream order, equal to memory)
is split into five links, each checked on the unit that owns it.

.. list-table::
   :header-rows: 1

   * - Link
     - Unit
     - Properties
     - Status
   * - The cuts of each descriptor tile its bytes in order, and no cut crosses the MRRS or a
       4 KiB boundary
     - Splitter
     - ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_address``, ``p1_cut_framed``,
       ``p1_cut_bounds``, ``p1_cut_queue_fit``, ``p3_reissue_same``
     - Bounded, depth 19 in CI, and ``p1_cut_address`` to depth 18 outside it.
       ``p1_cut_bounds`` and ``p3_reissue_same`` by k-induction outside CI (see `Limits`_)
   * - The blocks of a read cover its host beats from its start beat, and an accepted completion
       writes only bytes of its read
     - Splitter, checker
     - ``p3_reserve_beats``, ``p3_reserve_covers``, ``p3_reserve_kept``, ``p3_write_in_read``
     - Bounded at the splitter (depth 19) in CI and by k-induction outside it (see `Limits`_).
       Proved at the checker
   * - An accepted byte is written once, to its read's address for its offset, and no write is
       lost
     - Writer and banks
     - ``p3_writer_byte_place``, ``p3_writer_byte_once``, ``p3_writer_byte_lands``,
       ``p3_bank_no_overflow``, ``p3_bank_bound``
     - Proved, under assumptions of which one is checked only in simulation (see `Assumptions`_)
   * - The reads of a stream are granted in issue order, and each beat once
     - Release sequencer
     - ``p1_read_order``, ``p1_read_beats_once``, ``p1_grant_queue_order``
     - Proved
   * - Bytes leave in grant order, each once, with TKEEP and TLAST framing them
     - Egress
     - ``p1_eg_beat_granted``, ``p1_eg_grant_framed``, ``p1_beat_framed``
     - Proved for the beats of each grant, their place on the stream and their framing
       (``p1_eg_*``). The bytes in a beat are not proved, and ``p1_beat_framed`` is bounded at the
       top

The links compose as follows. Take byte k of descriptor d on stream s. The splitter's properties
place it in exactly one read r of d, at offset k minus the bytes of the earlier reads of d, and
issue r after every read of earlier descriptors of s and before every read of later ones. A
reissue of r asks for the same bytes. The completer returns the byte in a completion for r's tag,
the checker accepts it only inside r, and the reservation properties give it a place in a block
that r owns. The writer sends the byte to the bank address that r's block row and start beat give
for its offset, once, and no other write reaches that byte of the buffer while r holds the block.
The bank performs the write within 10 cycles, with the byte's value, so the byte sits at r's offset
when r is done. The release sequencer grants r's beats once each, in issue order, and the egress
sends the granted beats of each grant, no more and no fewer, after those of earlier grants on the
stream and framed by r's place in d. If the egress also puts the byte into its beat and lane, the
byte leaves once, at its place in the stream. Every link is needed, so the invariant holds only
when all five are proved. Today the chain is broken at the splitter's cut order, which is checked
only to depth 19, and at the egress's placement of bytes within its beats, which simulation checks
byte for byte. No check in ``make formal`` follows a byte through all of them. In ``make
formal-full`` the splitter's reissue rule ``p3_reissue_same`` is proved, and its reservation and
bound properties rest on one group of invariants that was not decided (see `Limits`_).

The third invariant (reserved space always covers what a read can still receive) rests on the second
link and on the block pool. At the splitter, every read is charged and given the blocks that its
host beats need from its start beat, and a reissue asks for the same bytes, so its completions land
in the same blocks. This is checked to depth 19 in ``make formal``, and its induction closes except
for the front group of invariants, which was not decided (see `Limits`_). The checker accepts only
bytes inside the read, so no accepted byte needs a block that the read does not own. The read keeps
those blocks to its end because the block pool frees a block only when its read ends or its function
is freed, which is the assumption listed for the ``split_reserve`` job below.

The splitter harness ``gfr_split_fv`` leaves every input of one ``gfr_req_splitter`` free, apart
from the rules below. The reach job ``reach_cut`` shows that a descriptor of two reads is cut and
issued at step 18, within the depth of the bounded check.

* A pop is answered two cycles later on the same stream, as the intake does, with a descriptor of
  1 byte to 1 MiB whose end does not pass 2^64.
* The MRRS code of every function is at most that of 512 bytes, and the stream to function map is
  held.
* The slot pool hands out only slots that are not held, and a reissue names a slot whose read was
  issued with a tag and not yet reissued.
* A slot is freed only after its read was issued and any reissue of it was sent, and never in the
  cycle of a reissue of the same slot. Without this rule the check failed at step 25 on a reissue
  sent for a slot that had been freed, which the engine cannot do, because an expiry of a read
  that has ended is dropped.
* No function is quiesced or freed.

Settings, quotas, limits, halts, pool levels, NP credits and the controller's ready are free in
every cycle, so the proofs cover a quota or limit change at any time. Quotas and limits are read
only when a stream is picked, and a change can only hold back reads that are not yet charged. A
read that is charged takes exactly the blocks it was charged for, one a cycle, and leaves for
issue only with all of them (``p3_reserve_kept``), and the splitter has no path that returns them.
That a live read keeps its blocks after issue rests on the block pool's release rule (see
`Assumptions`_).

``gfr_split_props`` keeps, for every stream, the descriptors popped whose last read has not been
issued (16 at most, which ``p1_cut_queue_fit`` checks) and the bytes issued of the oldest. Each
issued read that is not a reissue must start at the next byte of that descriptor, by its page
offset in the broadcast (``p1_cut_in_order``) and by its full address in the request
(``p1_cut_address``), be 1 byte or longer, fit in what is left, and carry ``desc_first`` and
``desc_last`` exactly on the first and the last read. A function reset drops what its streams
hold, and reads already cut may still be issued, so a stream is followed again from its next pop.
For every read with a tag, the broadcast's host beats must equal the beats that its bytes span from
their lane, and its start beat plus those beats must fit in its blocks. A reissue must request the
address and length that its slot's read requested.

The reservation, reissue and bound properties are also checked by k-induction, in ``make
formal-full``, on the same harness with the same rules and the same property module. The proof
adds invariants of the splitter's state, which the harness asserts when ``GFR_SPLIT_INDUCT`` is
defined, so what is proved is not weakened. The invariants fall into groups. Each group is proved
in one job and assumed in the jobs that rest on it, and no group rests on itself through another,
so the six jobs together make one induction proof. A property is reported as passed only when
every group it rests on has passed. The front group is proved for one descriptor store entry of
one stream, both chosen freely at the start and held, which covers every entry of every stream,
and the jobs that rest on it assume it for all of them. Its job also leaves the outputs of the
issue stages, the headroom logic and the held-read counts free in every cycle, which only widens
what the front can see.

.. list-table::
   :header-rows: 1

   * - Group (job)
     - Invariants
     - Rests on
   * - Order (``split_order``)
     - The output register and the checker's copy of the broadcast agree. The cut queue and the
       ready queue keep their pointers and counts. A step of the current descriptor, finished one
       cycle after its pick, is on a stream with a descriptor and not picked again meanwhile. Each
       stream holds and loads at most three descriptors, its loads are counted from the pop to the
       first cut, and its descriptors sit in consecutive entries of the descriptor store. One cut
       again is in flight at a time, on a stream that waits for it
     - Nothing
   * - Front (``split_front``)
     - For every descriptor a stream holds, the next read, as its store entry and its bytes left
       place it, lies in one window of the MRRS it was cut with, ends on the window's edge unless it
       is the last read, is 1 byte or longer, has the block count of its bytes from its start lane,
       and leaves no more bytes than the descriptor has. A descriptor loaded and its first cut obey
       the same, and every stage of a cut again carries the start and bytes left of its stream's
       next read
     - Order
   * - Cut (``split_cut``)
     - A read in the three cut stages lies in one window of 512 bytes, is 1 byte or longer and has
       the block count of its bytes from its start lane
     - Order, front
   * - Queues (``split_reserve``)
     - Every read in the cut queue, in collection and in the ready queue has the host beats and
       block count of its bytes from its lane (none for a flush read), collection has taken no more
       blocks than the read was charged, and the broadcast's start beat and host beats fit in its
       blocks
     - Order, front, cut
   * - Slots (``split_reissue``)
     - The harness's slot records agree with each other and with the property module. The request
       record of every live slot holds the address and length that its read was issued with. Every
       read between its slot take and its broadcast holds a slot of its own that is held and not
       yet sent, with its request recorded. A reissue pending, being read, holding its new tag or
       in the output register is on a live slot and carries that slot's request
     - Order
   * - Bounds (``split_bounds``)
     - The request of every live slot and of every read not yet broadcast lies in one window of 512
       bytes
     - All the others

``p3_cpl_ready_kept`` is proved on the whole top. ``cpl_ready`` is the top's end of initialization,
a register loaded with the AND of every unit's own initialization flag, each of which stays set
until reset. The helper invariant ``ready_units_done`` states that every unit's flag is set while
the top's is, and with it the induction closes in two steps. The ready does not depend on the
banks, so it holds with their write queues at any level, and ``p3_bank_bound`` bounds those levels.

The writer harness ``gfr_writer_fv`` joins one ``gfr_buf_writer`` to the ``gfr_buffer`` of the
formal build. The issue broadcast, the checker's writer items, the event port, the egress reads and
the block frees are free apart from the rules under `Assumptions`_. ``gfr_writer_props`` keeps the
block row, start beat and block count of the last read issued on every slot, and whether that read
still holds its blocks. At the issue of a new read, while no read is followed, the proof may choose
to follow it, with a byte offset inside the read. A simulation follows the next read issued after the
last one has freed its blocks, and steps the offset from one read to the next. The followed item is
the one item of the read whose lanes hold the byte. Its value is taken from the item's payload, whose
first DW is that of ``host_off``, so in the proof it is a symbolic byte. Its address is position
p = v + s of the read's block row, where v is the byte's host beat and s the start beat, that is beat
p mod 8 of row entry p div 8, and the byte keeps its place in the beat. While the read holds its
blocks, until they are freed or a reissue resets the read, three properties are checked.

* ``p3_writer_byte_place``: two cycles after the item's beat for the byte's host beat reaches the
  writer, the writer sends the write that carries the byte (that beat's write, or the spill of the
  item's last beat) to the followed address, with the byte's lane and value.
* ``p3_writer_byte_once``: no other write from the writer covers that lane of that address, and the
  banks perform exactly one memory write there, in the cycle of the send or later.
* ``p3_writer_byte_lands``: the bank performs the followed write within 10 cycles of the send, with
  the byte's value.

A bank writes a lone push in the cycle of its send when its queue is empty and no read is
requested, and queues every other push. The properties therefore take a memory write in the cycle
of the send as the followed write's landing, and otherwise expect the write to wait in the queue.
The bank's done follows a cycle after its write and is not checked here.

The harness reads the banks at their memory wrappers, so a bank that loses, delays or changes the
write fails the same properties. The bank properties are bound into both banks of the harness, and
there ``p3_bank_writer_rate`` is asserted against the real writer rather than assumed. The
k-induction adds seven helper invariants, each proved with the properties:

* The writer's block map holds the row and start beat of every read that holds blocks
  (``writer_map_kept``).
* Every such read has 1 or 2 blocks, none twice, and no two such reads share a block
  (``writer_blocks_owned``).
* Between the beats of an item, the writer's held row, next host beat and next position are those of
  the item's read and next beat (``writer_open_kept``).
* The followed item is open at the writer's input from its first beat until its byte's write is
  due, the byte's value is held exactly once the item's beat that carries it has passed, the
  followed place lies inside the read's blocks, and before the item's first beat no item of the
  read that covers the byte's lane is open (``writer_follow_kept``).
* A byte that waits for the next beat of its item is held in the writer's carry
  (``writer_carry_kept``).
* The writer's rotate stage addresses the followed place only with the byte's due write, and that
  write carries the byte (``writer_stage_kept``).
* A bank queue holds a write to the followed place only between its send and its landing, once, at
  the age of the send and with the byte, every queued entry i has an age of at most 8 - i, and the
  bank's busy register is set exactly when its queue has reached the mark or holds an urgent entry
  (``writer_queue_kept``).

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
     - ``p4_pool_release_owned`` in the ``tags`` job and at the top, and the pool's own assertions
       in simulation
   * - ``bank``
     - Over any run of cycles the bank receives at most one write more than there are cycles
     - ``p3_bank_writer_rate`` at the top
   * - ``release_order``, ``release_wait``
     - A read is appended on a slot only when the slot is not in a list, on a stream whose list is
       not being dropped by a function reset. A read of no output beats is the first read of its
       descriptor and not its last, and never follows another read of no output beats on its
       stream. A done names a listed slot that is not yet done, and never the slot appended in the
       same cycle. An early notice names a listed slot. The egress finishes a read only after its
       last grant. A credit return never overflows the stream's credit count. A function is reset
       only while quiesced.
     - ``p5_release_*`` in the second simulator's top-level builds and in the ``top`` job
   * - ``release_order``, ``release_wait``
     - The stream to function map is held and a read carries its stream's function
     - Not asserted
   * - ``release_wait``
     - Every function weight is 0 or 1, a read has at most 3 output beats, and the consumer holds
       at most 7 credits per stream
     - Not asserted. These bound the state of the proof and are limits of it.
   * - ``egress``
     - A read is issued on a slot only when the egress has finished with the slot's last read
       (``eg_done``). Its stored facts have the splitter's shape: 1 to 512 bytes, a first host
       lane equal to the descriptor offset for a descriptor's first read and 0 for the others, an
       end on a whole bus beat unless it is the descriptor's last read, host beats as its bytes
       span them, and output beats as the list counts them. A done names a live slot once, after
       its issue
     - The host beats by ``p3_reserve_beats`` in the ``split`` job, bounded. The output beats by
       the release list's own assertion in simulation. The first lane and the whole-beat end
       follow from the MRRS-aligned cuts and are not asserted. The done by
       ``p5_release_done_live``
   * - ``egress``
     - A grant is held until taken. A grant of a read names a live, done slot of its stream. The
       first grant of a read carries ``read_first`` and comes only when the stream has no read
       open. Later grants name the open read. Each grant is at most the beats the read has left,
       not zero unless the read has no output beats, and carries ``read_last`` exactly when it
       takes the last of them. A null beat is a grant of one beat with neither flag, and drops
       the stream's open read
     - ``p1_read_beats_once``, ``p1_read_order`` and ``p1_grant_queue_order`` in the
       ``release_order`` job. The handshake, done reads and one-beat null beats by the
       sequencer's and the intake's own assertions in simulation
   * - ``egress``
     - A bank grants a read when it is asked and not busy, and only then
     - The banks' and the egress's own assertions in simulation
   * - ``tags``
     - The table's release and function free are the manager's, one cycle later, and the manager's
       quarantine and quarantine end are the table's, one cycle later. A tag is quarantined only
       while it is active and waits for bytes. A read is issued to the table only on a tag that was
       taken from the tag pool and has been neither issued nor returned since, with the function
       it was taken for. A slot free returns a tag only if the slot still owns it (the tag has not
       been quarantined since the slot took it) and the tag is active with all its bytes. A slot
       free names the function that owns the slot. A function is freed only when none of its
       active tags waits for bytes, and none of its reads is issued in the cycle of the free or
       the next.
     - ``p2_tags_*`` in the second simulator's top-level builds and in the ``top`` job
   * - ``tags``
     - The table's own rules: a quarantine end names a quarantined tag, bytes reach only an active
       tag that is not doomed, a reset doom and an abort doom never come together, and a function
       is freed only after its sweep. The manager's own rules: a take needs the heads it takes, a
       reissue names a live slot of its own function, a slot free names a slot in use, and no tag
       of a function is on its way back when the function is freed.
     - The assertions of ``gfr_check_tags``, ``gfr_cpl_check`` and ``gfr_tag_mgr`` in simulation
   * - ``split``, ``reach_cut`` and the ``split_*`` induction jobs
     - The rules of the splitter harness (see `Byte order by parts`_): a pop is answered two
       cycles later with a legal descriptor, every MRRS code is at most 512 bytes, the stream to
       function map is held, the slot pool hands out only free slots, a reissue names a live slot
       not yet reissued, a slot is freed only after its read and any reissue were sent, and no
       function is quiesced or freed
     - The slot pool's takes by ``p4_pool_take_unowned``. The reissue and slot free rules by the
       tag manager's own assertions in simulation. The others are not asserted, and the last is a
       limit of the proofs
   * - ``split_reserve`` (the argument that a live read keeps its blocks)
     - The block pool frees a block only when the read that holds it ends or its function is
       freed
     - ``p4_pool_release_owned`` at the top and in simulation, which checks that no block is freed
       unless it is in use. That the release comes at the read's end is checked only by the
       simulated tests
   * - ``space``
     - The stored byte count of an active tag that is not fresh is at most its read length. A read
       is 1 to 512 bytes long, and the tag state is one of free, active and quarantined.
     - ``p3_space_progress_held`` in the second simulator's top-level builds and in the ``top``
       job. The tag states are exclusive by ``tags_state_exclusive`` in the ``tags`` job. The read
       length is not asserted.
   * - ``writer``, ``reach_write``
     - Writer items come as packets. A data item opens on its first beat, its later beats repeat its
       slot, offset, byte count and poison mark, and its last beat is beat
       ceil((``host_off`` mod 4 + ``bytes``) / 32) of the packet. An end item is one beat outside a
       packet, and the event port carries no data. A data item names a read that holds its
       blocks and was issued in an earlier cycle, and its last host beat plus the read's start
       beat lies inside the read's blocks. A new read takes a slot that holds no blocks, 1 or 2
       blocks that no live read holds, none twice, and room for its host beats from its start
       beat. Blocks are freed only when no item of their read is open or arriving. At most one
       item of the followed read covers the followed lane until the read is reset, which follows
       from the checker's rule that a completion which does not end its read ends on a 64-byte
       boundary (Guardafui-ROB interface specification, Errors).
     - ``p3_writer_in_frame``, ``p3_writer_in_live``, ``p3_writer_in_fits``,
       ``p3_writer_issue_owned``, ``p3_writer_end_idle`` and ``p3_writer_in_lane_once`` in the
       second simulator's top-level builds, the last for the followed read only. They restate for
       the writer what ``p3_write_in_read``, ``p3_reserve_covers``, ``p4_pool_owned_once`` and
       ``p4_pool_take_unowned`` check at their own units.
   * - ``writer``, ``reach_write``
     - When the followed read is issued, no write to its blocks waits in the writer's rotate stage,
       its output register or a bank queue.
     - Not asserted as such. A late write of a block's earlier owner fails
       ``p3_writer_byte_once`` in simulation.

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

The reach job ``reach_output`` narrows its own search for the output beat with further
assumptions: no register reads, writes with every byte strobe and their responses taken at once,
the controller and the consumer always ready, descriptors only on the followed stream and of at
most one bus beat, completions of one beat with successful status and no poison, and, from the
start after the enables, no register writes. These hold in the reach job only. The byte check keeps every input free under the protocol rules above, so its
verdict covers any register writes, descriptors and completions within its depth.

Start of the byte check
-----------------------

From reset the bounded run spends its first 11 steps in reset and initialization: two in the
harness's reset, two in the reset synchronizer, six while the tag, slot and block pools fill their
queues of four entries one find a cycle, and one to register the top's end of initialization. The
byte then needs two AXI4-Lite writes (function and stream enable, five cycles each in the register
block), its descriptor, the splitter's pick, cut and reservation, the read request, one completion,
the buffer write, the scoreboard's done, a grant and the egress. It first leaves at step 52. The
register writes and initialization take 20 of these steps, and every step from the descriptor on is
costly to check, so the byte check does not fit the time of ``make formal`` at any depth that
reaches the output. ``make formal-full`` runs it twice.

* ``byte_deep`` and ``reach_deep`` start from reset with every input free, and check the byte to
  depth 53, one step past its first output.
* ``byte`` and ``reach_output`` start at step 31. With ``GFR_ENABLE_START`` the harness holds
  every input idle until then, apart from four register writes that it drives itself, back to back
  and five cycles apart, as fast as the register block takes them: the enables of function 0,
  function 1, stream 0 and stream 1. From step 31 on every input is free again, so further
  register writes, a disable and a new setting included, are allowed until the followed descriptor
  is offered. This run covers fewer paths than the one from reset: no credit is returned and no
  descriptor is offered before the enables, and a setting that is written only while its function
  or stream is disabled (the requester ID and the stream's function) must be written after a
  disable within the depth.

The start state at step 31 is made by the proof script itself. After the harness is read and
flattened, the script converts the asynchronous resets into synchronous ones, as the proof engines
see them, lets Yosys simulate 31 cycles from reset with every input unknown, and writes the final
state back as the initial state. Without the conversion the simulation releases each reset one
cycle early, and the state it wrote back was not the one reached from reset. A bit that the
simulation fixes has that value at step 31 for any inputs. A bit that it leaves unknown, a data
register or a RAM word that no reset reaches, is free in the first step of the check, which only
adds start states.

The ``init`` job proves that this is the state reached from reset. Its harness ``gfr_init_fv``
exposes every register of two copies of ``gfr_top_fv``: one runs from reset and one is frozen at
the planted values. A miter compares them and ignores the bits that the planted state leaves free.
``init_state_planted`` asserts that the two agree at step 31 for any inputs, and
``init_ports_closed`` that no port takes a transfer and no request or output beat is sent before
initialization ends. With the comparison moved to step 30 the job fails at that step, so it does
compare. A change in the length of initialization or of the register writes fails
``init_state_planted``, and the 31 must then be changed in ``init.sby``, ``byte.sby`` and
``reach_output.sby`` together, with the depth of ``init``.

The byte check keeps a fault in a register, so the ``byte`` job checks only its last step
(``skip`` in ``byte.sby``) and still sees a fault of any earlier step. This is sound because every
harness assumption can be met in every later step: a held valid can be held, a completion or a
credit return can be left out, and the NP credit limit can be kept. The reach job checks steps 34
to 39 only, because it needs the output beat only once, and under its assumptions no step from 28
to 33 reaches it.

The interface specification (Reset and initialization) says that credit returns are ignored until
initialization ends. ``init_credits_ignored`` checks from reset that the stream's credit registers
stay clear until then. It found that the release sequencer counted every return from the release
of its synchronized reset (design review DR-41), and passes since the top gates the returns with
its end of initialization. It runs in a job of its own, so a failure cannot leave the state check
undecided.

The ``init``, ``init_credits``, ``byte`` and ``reach_output`` jobs use Boolector's ``btormc``,
which keeps the RAMs as arrays. ABC's ``bmc3`` needs the bit-level model, whose conversion alone
took about 100 s of CPU for the whole top.

Results
-------

The figures below were measured on a shared machine under heavy load, a load average of 13 to 57
on 8 cores, so the wall times are several times what an idle machine needs, and the CPU times are
given beside them where they were taken. The earlier properties were measured with ``make
formal`` running two jobs at once, in a run of 6 minutes 2 seconds that ended with 25 checks
passed and 3 failed, all three listed as known failures. With the ``ready``, ``split`` and
``reach_cut`` jobs added, ``make formal`` runs four jobs at once. Its last run took 528 s of wall
time and 591 s of CPU and ended with 33 checks passed and 5 failed: the three known failures, and
``p2_live_tag_owned`` and ``p2_issue_free_tag``, whose ``tags`` job, unchanged, ran past its limit
of 480 s under that load. Run alone, ``tags`` took 228 s (140 s of CPU) and passed. Four jobs at
once should finish within the 6 minutes that CI gives on 8 cores and the 12 minutes on 2 cores,
since the CPU times add up to about 600 s, but no run on an idle machine was made. The pool,
bank, tag, space, ready, release order and egress proofs are full proofs. "Holds to depth N" means that no counterexample
exists within N cycles of reset under the assumptions above, and nothing beyond.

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
     - 3 s
     - Proved
   * - ``p4_pool_queue_bound``
     - The prefetch queue never holds more than its depth
     - k-induction
     - 8
     - 3 s
     - Proved
   * - ``p4_pool_take_unowned``
     - A take never hands out an entry that is in use
     - k-induction
     - 8
     - 3 s
     - Proved
   * - ``p3_bank_no_overflow``
     - A bank's write queue never overflows, so no write is lost
     - k-induction
     - 12
     - 2 s
     - Proved
   * - ``p3_bank_bound``
     - A bank's write queue never holds more than the mark plus the writer's excess (at most 3)
     - k-induction
     - 12
     - 2 s
     - Proved
   * - ``p2_live_tag_owned``
     - A tag that is active or quarantined in the checker is in use in the tag pool
     - k-induction
     - 4
     - 149 s
     - Proved
   * - ``p2_issue_free_tag``
     - A tag is issued to the checker only while it is neither active nor quarantined
     - k-induction
     - 4
     - 149 s
     - Proved
   * - ``p3_write_in_read``
     - An accepted or ended completion writes only bytes of its read
     - k-induction
     - 4
     - 2 s
     - Proved
   * - ``p3_progress_falls``
     - A completion never raises the byte count that its read still expects
     - k-induction
     - 4
     - 2 s
     - Proved
   * - ``p3_space_progress_held``
     - The stored byte count of an active tag is at most its read length
     - bounded
     - 40
     - 178 s
     - Holds to depth 40
   * - ``p4_pool_release_owned``
     - No tag, slot or block is freed unless in use
     - k-induction (``tags`` job, tag and slot pools), and bounded (``top``)
     - 4, and 40
     - 149 s, and 178 s
     - Proved for the tag and slot pools under the link rules. Holds to depth 40 at the top
   * - ``p2_tags_*`` (9 link rules)
     - The links between the tag manager and the checker's tag table (see `Assumptions`_)
     - bounded
     - 40
     - 178 s
     - Hold to depth 40
   * - ``p2_tags_reset_doom_soon``, ``p2_tags_reset_issue_doomed``, ``p2_reset_tags_doomed``
     - A function's reset doom reaches the tag table within functions + 3 cycles of the reset's
       start, a read of the function issued between the doom and the free is doomed or has all
       its bytes, and after the doom every tag of the function that expects bytes is doomed
     - bounded
     - 40
     - 824 s, in one ``make formal-top`` run with the other top-level checks on a shared machine
     - Hold to depth 40. No reach check shows that a function reset lies within that depth
   * - ``p5_release_zero_first``
     - A read of no output beats is a first read and never follows another one on its stream
     - bounded
     - 40
     - 178 s
     - Holds to depth 40
   * - ``p3_cpl_ready_held``
     - ``cpl_ready`` never drops once initialization has ended
     - bounded
     - 40
     - 178 s
     - Holds to depth 40
   * - ``p3_bank_writer_rate``
     - The writer gives a bank at most one write more than there are cycles, over any run
     - bounded
     - 40
     - 178 s
     - Holds to depth 40
   * - ``init_state_planted``
     - At step 31 every register holds the planted start value that the simulation fixed
     - bounded
     - 32
     - 173 s (77 s of CPU)
     - Holds for any inputs
   * - ``init_ports_closed``
     - No port takes a transfer, and no request or output beat is sent, before initialization
       ends
     - bounded
     - 32
     - 173 s (77 s of CPU)
     - Holds to depth 32, past the end of initialization at step 11
   * - ``init_credits_ignored``
     - A credit return before the end of initialization is not counted
     - bounded
     - 12
     - 106 s (24 s of CPU)
     - Holds to depth 12, past the end of initialization at step 11. It failed at step 5 before
       the fix of DR-41
   * - ``reach_output`` (``make formal-full``)
     - The symbolic byte leaves on its stream, from step 31
     - reach
     - 36, steps 28 to 35
     - Stopped after 57 minutes of wall time (29 minutes of CPU), 19 of them in step 34
     - Not reached at steps 28 to 33, later steps undecided
   * - ``p1_byte_once`` (``make formal-full``)
     - The symbolic byte leaves once, in its place, with its value or its error marking, from
       step 31
     - bounded
     - 40, last step only
     - Not run
     - Not checked. A run to depth 34 was stopped after 6.5 minutes of CPU without a verdict, and
       from the end of initialization a run to depth 42 was stopped after 7 minutes
   * - ``p1_read_beats_once``
     - A read's grants add up to its output beats, none goes past them, and none comes after its
       last
     - k-induction
     - 1
     - 50 s alone (30 s of CPU), 200 s in ``make formal``
     - Proved
   * - ``p1_read_order``
     - Reads of one stream are granted in the order they were appended
     - k-induction
     - 1
     - 50 s alone (30 s of CPU), 200 s in ``make formal``
     - Proved
   * - ``p1_grant_queue_order``
     - A grant leaves the output queue unchanged, after exactly the grants pushed before it
     - k-induction
     - 1
     - 50 s alone (30 s of CPU), 200 s in ``make formal``
     - Proved
   * - ``release_list_*``, ``release_turn_onehot``, ``release_track_*``,
       ``release_queue_placed`` (13 helpers)
     - The release sequencer's lists, link RAM, fetch pipeline, turn and output queue against the
       shadow list (see `Proofs and checks`_)
     - k-induction
     - 1
     - 50 s alone (30 s of CPU), 200 s in ``make formal``
     - Proved
   * - ``p1_eg_beat_granted``
     - A beat leaves on a stream only while the stream has granted beats not yet sent
     - k-induction
     - 1
     - 736 s in ``make formal``, 897 s alone (148 s of CPU), at a load average of about 30
     - Proved
   * - ``p1_eg_grant_framed``
     - A grant's beats are the next on its stream after those granted before it, with TLAST and
       TKEEP as its read's place in the descriptor gives
     - k-induction
     - 1
     - 736 s in ``make formal``, 897 s alone (148 s of CPU), at a load average of about 30
     - Proved
   * - ``eg_*_a`` (9 helpers)
     - The egress's stored read facts, intake, job queue, token stages and output queue against the
       beats owed (see `Proofs and checks`_)
     - k-induction
     - 1
     - 736 s in ``make formal``, 897 s alone (148 s of CPU), at a load average of about 30
     - Proved
   * - ``p5_head_grant_bound``
     - A done head read with credit, on a live function, at an egress that takes grants, is
       granted within 14 cycles
     - bounded
     - 20
     - 30 s
     - Holds to depth 20 (see `Limits`_)
   * - ``reach_request``
     - A read request is sent
     - reach
     - 40
     - 93 s
     - Reached at step 36
   * - ``p3_cpl_ready_kept``
     - ``cpl_ready`` never drops once it is high, with the banks' write queues at any level
     - k-induction
     - 2
     - 212 s (23 s of CPU) alone, 66 s in ``make formal``
     - Proved
   * - ``reach_cut``
     - A descriptor of two or more reads ends at the splitter's issue port
     - reach
     - 19
     - 216 s (34 s of CPU) alone, 102 s in ``make formal``
     - Reached at step 18
   * - ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_framed``, ``p1_cut_bounds``,
       ``p1_cut_queue_fit``, ``p3_reserve_beats``, ``p3_reserve_covers``, ``p3_reserve_kept``
     - The splitter's cuts and reservations (see `Byte order by parts`_)
     - bounded
     - 19
     - 492 s in ``make formal``
     - Hold to depth 19
   * - ``split_inv_order`` (``make formal-full``)
     - The order group of the splitter's invariants
     - k-induction
     - 1
     - 58 s alone
     - Proved
   * - ``split_inv_cut`` (``make formal-full``)
     - The cut group of the splitter's invariants
     - k-induction
     - 1
     - 145 s alone
     - The induction step holds, but it rests on the front group, so it is reported as failed
   * - ``split_inv_front`` (``make formal-full``)
     - The front group of the splitter's invariants
     - k-induction
     - 1
     - Stopped after 25 minutes
     - Undecided, reported as failed
   * - ``p3_reserve_beats``, ``p3_reserve_covers``, ``p3_reserve_kept`` (``make formal-full``)
     - A read's host beats are those of its bytes from its lane, its start beat and host beats fit
       in its blocks, and it collects exactly the blocks it was charged
     - k-induction
     - 1
     - 242 s alone
     - The induction step holds, but it rests on the front group, so it is reported as failed
   * - ``p3_reissue_same`` (``make formal-full``)
     - A reissue requests the address and length of its slot's read
     - k-induction
     - 1
     - 1,466 s alone
     - Proved
   * - ``p1_cut_bounds`` (``make formal-full``)
     - No read or reissue crosses a window of the largest MRRS or a 4 KiB page
     - k-induction
     - 1
     - 86 s alone
     - The induction step holds, but it rests on the front group, so it is reported as failed
   * - ``reach_reissue`` (``make formal-full``)
     - A reissue is sent
     - reach
     - 26
     - 136 s (57 s of CPU)
     - Reached at step 25
   * - ``p1_cut_address`` (``make formal-full``)
     - Every read requests the full address of the next byte of its descriptor
     - bounded
     - 19
     - Stopped in step 18 after 54 minutes
     - Holds to depth 18, short of the cut at step 18, so it has checked nothing
   * - ``reach_output`` (``make formal-full``)
     - The symbolic byte leaves on its stream, from reset
     - reach
     - 56
     - 745 s (403 s of CPU), before the reach assumptions were added
     - Reached at step 52
   * - ``p1_byte_once`` (``make formal-full``)
     - As above, checked from reset past the step at which the byte first leaves
     - bounded
     - 53
     - 2,968 s (429 s of CPU), before the fault register was added
     - Holds to depth 53, past the byte's first output at step 52
   * - ``reach_write``
     - The followed byte, with its value, is written by its bank from the queue
     - reach
     - 8
     - 6 s (5 s of CPU), ``make formal-reach_write`` alone
     - Reached at step 5
   * - ``p3_writer_byte_place``, ``p3_writer_byte_once``, ``p3_writer_byte_lands`` and the seven
       ``writer_*_kept`` helpers
     - The writer sends the followed byte once, at its beat, to its read's address for its offset,
       nothing else writes that place while the read holds its block, and the bank performs the
       write within 10 cycles with the byte's value
     - k-induction
     - 4
     - 85 s (82 s of CPU), ``make formal-writer`` alone. Not timed again in ``make formal`` since
       the bank's busy and done became registers
     - Proved

Two faults were planted in copies of the writer. A writer that keeps the position of a packet's
first beat for its next beat, instead of the next position, failed ``p3_writer_byte_once`` at step
5 of a bounded run to depth 6, and one that leaves out the start beat of the read failed
``p3_writer_byte_place`` at step 4 of the same run. That run was an earlier form of the ``writer``
job, without the helper invariants. In the ``writer`` job the second fault fails the base case on
``writer_open_kept`` at step 3. The first passes the base case, which reaches only step 3, and
fails the induction step on ``writer_open_kept``, so the job reports no proof. Both results were
the same after the bank's busy and done became registers.

Two faults were planted in copies of the bank. A bank that queues a lone push as well as writing
it in the cycle of its send fails ``p3_writer_byte_once`` at step 5 of a bounded run of the byte
properties alone to depth 10, and one that writes the other port's data for a lone push fails
``p3_writer_byte_lands`` at step 5 of the same run. In the ``writer`` job both pass the base case
and fail the induction step, the first on ``p3_writer_byte_once`` and ``writer_queue_kept``, the
second on ``p3_writer_byte_lands``.
A copy of the reach check that looks for a landing in the cycle of the send finds one at step 4.

Faults planted in copies of the RTL were caught by the splitter checks at depth 20. A cut stage
that marks every read but a descriptor's first as its first fails ``p1_cut_framed`` at step 16
(34 s of solving). A cut stage that rounds a read's host beats down instead of up fails
``p3_reserve_beats`` at step 16 (47 s). A stream step that leaves one byte too few after each read
of a full MRRS fails ``p1_cut_in_order`` and ``p1_cut_bounds`` at step 18 (130 s). An issue stage
that requests one byte less for a reissue fails ``p3_reissue_same`` at step 25 of a bounded run to
depth 26 (5 s), which the induction job has since replaced. The cut stage that rounds host beats
down also fails the induction of ``split_reserve``, on its invariant of the cut queue
(``split_inv_queues``). With the
followed queue cut to 4 descriptors a stream, ``p1_cut_queue_fit`` failed at step 13, so the
queue of 16 is not a bound that the check takes on trust. The first fault also made
``tb_sim2_smoke_small`` fail on ``p1_cut_framed`` at the first read. The other two passed that
test, whose reads do not reach them, and were not run in the longer tests. A checker whose ready
drops on the last beat of a completion fails the induction step of the ``ready`` job on
``p3_cpl_ready_kept``.

Two more faults planted in copies of the RTL were caught by the release harness, with ABC's
``bmc3`` to depth 20. A list that keeps a read's beat count when part of it is granted fails
``p1_read_beats_once`` at step 6 (12 s), and a current stream that never yields its turn to a
ready candidate fails ``p5_head_grant_bound`` at step 16 (16 s). The second figure was measured
with the earlier bound of 12 cycles and without the zero-beat rule, and was not measured again.

The release order proof was checked against three more faults in copies of the RTL, by bounded
runs of smtbmc with Bitwuzla to depth 12 or 14. With the helper invariants left out, the list
fault above fails ``p1_read_beats_once`` at step 7 (44 s), and an output register that takes each
new grant even while the spare holds an older one fails ``p1_grant_queue_order`` at step 8 (96 s).
With the helpers in, the list fault fails ``release_list_window`` at step 7 (66 s), and a fetch
that follows the link of the read one place ahead of the new window place, instead of two, fails
``release_list_fetch`` at step 8 (101 s).

Three faults in copies of the egress were caught by bounded runs of the egress harness without its
helper invariants, with ABC's ``bmc3`` to depth 16. A grant intake that adds the lead-in host beat
of a descriptor to every grant of its first read, not only the first grant, fails
``p1_eg_beat_granted`` at step 11 (173 s). An egress that lets the second job go ahead of a job of
its own stream fails ``p1_eg_grant_framed`` at step 10 (77 s). A mask stage that leaves the final
bytes out of the TKEEP of a descriptor's last beat fails ``p1_eg_grant_framed`` at step 9 (68 s).

Three faults planted in copies of the RTL were caught by the unit proofs. A pool that keeps a
released entry in its in-use set fails ``p4_pool_owned_once``, and a bank that performs a queued
write only above its mark, instead of at it, fails ``p3_bank_no_overflow`` at step 3. A tag
manager whose function free also returns a tag that the checker quarantined two cycles earlier
fails the ``tags`` proof: its induction step fails on ``p4_pool_release_owned``, and a bounded run
of the same harness to depth 14 fails ``p2_live_tag_owned`` at step 9. A verdict stage that places
a completion 4 bytes past its offset fails ``p3_write_in_read`` at step 1. These faults were planted
before the pools and the tag manager registered their takes and were not run again since.

The concurrent forms were run in the second simulator with ``make tb_sim2_<test>_<build>``. A
copy of ``gfr_top_props`` with ``p3_cpl_ready_held`` inverted made ``tb_sim2_smoke_small`` fail at
the first cycle after initialization, with the property named in the message. A copy of
``gfr_tag_props`` whose release link check fails on any release of an owned tag made the same test
fail at its first release, so the bound ports of that module reach both units. A copy with
``p2_tags_slot_free_owner`` inverted made the same test fail at its first slot free. The table
gives the runs with the tag link rules and the zero-beat rule in place, except where it says
otherwise. The ``smoke`` tests of both builds and ``random_live`` of the small build were run again
after the registered allocation of the tag manager, the registered issue of the release list and
the slot free owner rule, and passed. The ``random`` tests were not run again since those
changes. With ``gfr_split_props`` bound into the splitter, ``tb_sim2_smoke_small``,
``tb_sim2_random_small`` (1,722 s of wall time on the loaded machine, 372 s of CPU),
``tb_sim2_random_live_small`` (207 s, 133 s of CPU) and ``tb_sim2_smoke_large`` passed. The
``random`` and ``random_live`` tests of the large build were not run with it. With
``gfr_writer_props`` bound into the top as well, ``tb_sim2_smoke_small``,
``tb_sim2_random_small`` (856 s of wall time, 441 s of CPU) and ``tb_sim2_random_live_small``
(414 s, 200 s of CPU) passed, and followed 1, 234 and 135 bytes to their banks. The large build
was not run with it. After the bank's busy and done became registers, ``tb_sim2_smoke_small``
(``COVERAGE=0``) passed again and followed 1 byte to its bank.

With ``gfr_egress_props`` bound into the egress and its grant tracker, ``tb_sim2_smoke_small``,
``tb_sim2_random_live_small`` (181 s, 135 s of CPU) and ``tb_sim2_random_small`` (795 s, 361 s
of CPU) passed. The simulation form was then changed to check every grant against a queue, and
``p1_grant_queue_order`` was added. With both, ``tb_sim2_smoke_small`` passed, and
``tb_sim2_random_live_small`` passed in 998 s (224 s of CPU) with its limit raised to 2,700 s. Its
first run under the usual limit of 900 s timed out at cycle 176,000, with 148 s of CPU, on a
machine with a load average of about 30. ``tb_sim2_random_small`` passed again in 326 s (322 s of
CPU). The large build was not run with either module. A copy of ``gfr_egress_props`` that
expects one byte less in a descriptor's full last beat made ``tb_sim2_smoke_small`` fail on ``p1_eg_grant_framed`` at the descriptor's
end.

With ``p3_reserve_kept`` added, ``tb_sim2_smoke_small`` and ``tb_sim2_random_live_small`` (1,043 s of
wall time, 235 s of CPU, run with a time limit of 3,600 s because the limit of 900 s was passed on
the loaded machine), ``tb_sim2_random_small`` (1,855 s, 436 s of CPU, 186 reissues) and
``tb_sim2_smoke_large`` passed.

.. list-table::
   :header-rows: 1

   * - Test
     - Small build
     - Large build
   * - ``smoke``
     - Pass
     - Pass
   * - ``random``
     - Pass (488 s), before the changes above
     - Pass (277 s), before the changes above
   * - ``random_live``
     - Pass (150 s)
     - Timed out after 900 s at cycle 155,000 before those rules were added, not run since

Limits
------

The top-level bounded run spends 11 cycles in initialization and needs AXI4-Lite writes to enable
a function and a stream before the first descriptor is taken, so the first read request is sent at
step 36. A run of the same harness that asserted that no buffer write occurs found none within 40
steps. The ``top`` job therefore sees the first requests and the completions that arrive for
them, but no completion that is written, no finished read and no freed tag or block.

The order proof follows two reads of one stream and one grant through the output queue. The
symbolic choice makes this cover every pair of reads and every grant, but each run of the proof
checks only the pair that it follows, so the order of three reads is shown by the pairs it
contains. ABC's PDR had not decided the same properties in 600 s, and ``bmc3`` reached depth 9 in
133 s. Induction with the shadow list proves them for every reachable state.

The egress proof follows the beats of every grant and the framing of each beat, but not the bytes in
a beat. The rotation, the residue, zero-filling and error marking are checked only by the
testbench's scoreboard against the reference model. Its harness never reissues the slot of a read
that a null beat dropped, because the release sequencer's free of such a slot waits for the
function reset, which the harness does not model. Bank read data, poison and the done outcome are
free, so they take any value. The grants follow the rules in `Assumptions`_, which the
``release_order`` job proves on the release sequencer alone, so the two proofs meet at the grant
port. No property checks that a granted beat leaves at all, which would be a progress bound.

The grant bound holds to depth 20 only, which is the depth of ``release_wait``, and is not proved. A
wait of 14 cycles can first be seen at about step 18, so the run covers little more than the first
turns after reset. PDR did not decide it within 600 s without the rule and was not run for long with
it, and k-induction would need invariants of the arbiter's turn and candidate state that have not
been written. It is not listed as a known failure, because its bounded check passes.

A read whose bytes complete no output beat is granted without taking credit or deficit, so the
current stream keeps its turn while such reads reach its head. Without the rule that such a read
never follows another one on its stream, the bound failed at step 16 with four of them in a row, and
the wait has no limit while they keep coming. The rule holds for the splitter because a descriptor
is cut at every multiple of the MRRS (Guardafui-ROB interface specification, Read requests), so
every read but the first and the last is at least 128 bytes long and completes a beat, and the last
read completes the descriptor's last beat. With the rule and the bound of 12 cycles that the check
used before, the run failed at step 16 again, with eight grants of one stream (four one-beat reads,
each behind a zero-beat read) while the other waited from step 4. That wait ends at 12 cycles, and
the bound of 14 leaves a margin of two.

The neighbour protocol that the release proofs assume was checked as concurrent assertions in the
second simulator's ``smoke``, ``random`` and ``random_live`` tests of the small build, which passed,
with the credit rule then also requiring a stream number below the build's stream count. The
protocol is also asserted in the ``top`` job, where it holds to depth 40, although only the first
appends at step 36 and later are seen there. The zero-beat rule was added later and has been run in
simulation only in the tests of the table above. A rule that a read carries its stream's function
failed in the ``top`` job at step 36, so it was dropped from the protocol and the release harness
builds that field itself. The trace of that failure could not be written, and its cause was not
found. The limits of the release harness on weights, beats and credits apply to the grant bound
only, are not asserted anywhere and restrict what that check covers.

The ``tags`` proof covers expiry, reissue, quarantine and its end, stream abort and function reset
as far as the tag table and the tag manager see them, because every input of both is free. It
rests on the link rules, which the top-level run checks only to depth 40. No read can expire within
the 4 cycles between the first request and the end of that run, because a timeout is at least 10
ticks, and no tag is released and no slot freed, so the link rules for release, quarantine, slot
free and function free are checked there only in their idle form, and otherwise in simulation.
The function free rule in particular states what the reset sequence must achieve before the free
(every read of the function that waits for bytes has been swept into quarantine), and no proof
covers the reset sequence.

The pool proof assumes that a release names only entries in use, which is the half of exclusive
ownership that says nothing is freed twice. The ``tags`` job proves this rule for the tag pool and
the slot pool under the link rules. The block pool's releases are checked only in simulation,
because no read finishes within the 40 steps of the top-level run.

The space proof covers the verdict stage only. The rule that the stored byte count stays within
the read length rests on the checker's progress store and its forwarding returning the last count
written for the same tag. That is checked in simulation and in the top-level run, whose 40 steps
end a few cycles after the first request, and is not proved. The splitter's reservation (enough
blocks for the read's start beat and host beats) is proved by ``p3_reserve_covers``, but the
writer's mapping of ``host_off`` to a beat of the block row is checked only by the simulated
tests. ``p3_cpl_ready_kept`` is proved, and the ``bank`` proof
shows that a bank's write queue never overflows.

The splitter's cut order is bounded, not proved. The comparison of the full request address
makes every step several times slower, so ``p1_cut_address`` is left out of ``make formal`` and
runs in ``make formal-full`` only. An induction would need invariants that tie every read between
the pick and the issue port (up to 15 of them) to its place in the queue of descriptors that
``gfr_split_props`` follows, and these have not been written. ABC's PDR on the same harness,
without ``p1_cut_address``, was stopped undecided after 35 minutes, with every output timing out
from frame 13 to frame 25. The bounded run reaches the end of a descriptor of two reads at step 18
and covers little more than the first descriptors of each stream.

The reservation, reissue and bound properties do not depend on that queue. The induction step holds
in five of the six jobs, which took 58 s (order), 145 s (cut), 242 s (reserve), 86 s (bounds) and
1,466 s (reissue) of wall time, each run alone on the loaded machine. The front job, which ties the
next read of every held descriptor to the descriptor store, was not decided. Yices ran for 25
minutes on the job as it stands without a verdict, at a load average of about 27 on 8 cores. A form
that read the store once for every held descriptor was stopped undecided after 25 minutes with
Yices, Boolector and ABC's PDR each, and forms that followed every stream or one whole stream after
10 to 20 minutes. The proof therefore runs in ``make formal-full``, where every property that rests
on the front group is reported as failed until that group passes, and ``make formal`` keeps the
bounded check of depth 19. ``p3_reissue_same`` rests only on the order group, so it is proved.

The harness never quiesces or frees a function, so the drop of a stream's descriptors in a function
reset is checked only in simulation. ``p1_cut_bounds`` checks the build's largest MRRS, not the
function's live one, because the code that a read was cut with is not seen at the splitter's ports.
The MRRS rule for a live code is the RTL's own concern, checked in the splitter's unit test.

The writer proof covers the formal build, whose beat holds one 32-byte lane, so the lane masks of
the larger builds' four lanes are checked only in simulation. It follows one read at a time, from
its issue until its blocks are freed or a reissue resets it, and a write still in flight at that
point is not followed into the bank. The assumption that no write to the followed read's blocks is
left over from their earlier owner is not asserted as such. It holds because the writer reports a
completion only after its writes are performed and a read's blocks are freed only after its egress
has ended it, and no proof covers that chain. The rule that at most one item covers the followed
lane is checked in simulation for the followed reads only.

``make formal`` has no check that follows a byte to the output. ``p1_byte_once`` runs in
``make formal-full`` only, and its line in the known failures gives the reason. From reset, the
byte first leaves at step 52, and ``byte_deep`` held to depth 53 in 50 minutes of wall time (429 s
of CPU) before its fault register was added. It has not been run since. From step 31 the reach job
ruled out steps 28 to 33 in 10.5 minutes of CPU and did not decide step 34 in another 19, and the
byte check was not run to a depth that reaches the output. The settings in ``reach_output.sby``
(steps 34 to 39) and ``byte.sby`` (depth 40) follow from that run and have not been run
themselves. Where the byte check passes, it covers the first output beats of the followed
descriptor only, with the completions, writes and grants that the depth allows, so it is no proof
of byte order, and simulation checks every byte with the testbench's scoreboard against the
reference model.
